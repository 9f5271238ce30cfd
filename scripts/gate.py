#!/usr/bin/env python3
"""Gate-level checks of the synthesized link-bringup netlist of ut_dma_top.

  gate.py sim    --netlist N --build DIR [--test T --seed S --jobs J --cflags F]
      Verilator build of the top-level bench (dv/tb/tb_top.sv and the bound port checkers
      of dv/dv.f, define UT_GATE_NETLIST) on the netlist, its top module renamed
      ut_dma_top_netlist in a copy and dv/gate/ut_dma_top.sv in its place, then one run of
      each test of T (one name or several, separated by spaces or commas; default
      mixed3_random; lat_class_both and perf_copy_stall run too: they take their figures
      from the ports) on seed S (default 1), one build for all. Cells: the flow's
      combinational models, and dv/gate/cells for the sequential cells (Verilator mis-orders
      the flow's UDP flops). Passes only when every run exits 0 and prints exactly one
      'RESULT: PASS <test>' line and no 'RESULT: FAIL'; every test is run even after one
      fails.
  gate.py xstart --netlist N --build DIR
      Icarus Verilog run of dv/gate/tb_xstart.sv on the netlist with every cell model of the
      flow, every flop starting at X. Passes only on exactly one 'RESULT: PASS xstart' line.

Cell models: $FLOW_HOME/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v (FLOW_HOME default
/opt/orfs/flow). A missing tool, model file or netlist, a sequential cell without a model in
dv/gate/cells, a build error, a crash, a time-out or an output without the PASS line fails.
Prints the netlist's revision (netlist.rev beside it, written by the make target when it
synthesized), its cell count, and the times taken.
"""
import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_tests import ROOT, VFLAGS  # noqa: E402

FLOW_HOME = pathlib.Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELL_DIR = FLOW_HOME / "platforms/asap7/verilog/stdcell"
CELL_FILES = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
              "asap7sc7p5t_SIMPLE_RVT_TT_201020.v"]
SEQ_FILE = "asap7sc7p5t_SEQ_RVT_TT_220101.v"
# The RTL packages whose types the benches use (the netlist is flattened and has none):
# tb_xstart those of the top-level ports, tb_top also those of its ECC tests (Icarus, which
# compiles tb_xstart, does not read the ECC package's packed array parameters).
PKG_FILES = ["rtl/pkg/ut_cfg_pkg.sv", "rtl/pkg/ut_pkg.sv", "rtl/pkg/ut_reg_pkg.sv"]
SIM_PKG_FILES = PKG_FILES + ["rtl/common/ut_ecc_pkg.sv", "rtl/lbuf/ut_lbuf_pkg.sv",
                             "rtl/wr/ut_wr_pkg.sv"]
DEFINE = "UT_CFG_LINK_BRINGUP"
BUILD_TIMEOUT_S = 4 * 3600  # each of the two build steps
RUN_TIMEOUT_S = 1800
# Defined in the gate build: the tests do not read the RTL's status nets by name (the
# netlist has none of those names; dv/tests/ut_test_perf_copy_base.svh).
GATE_DEFINE = "UT_GATE_NETLIST"
# The cell models carry specify blocks and timing checks, which Verilator ignores.
GATE_VFLAGS = ["-Wno-SPECIFYIGN", "--timescale", "1ps/1ps"]


def fail(tag, msg):
    print(f"{tag}: FAIL: {msg}", flush=True)
    sys.exit(1)


def need(tag, paths, tools):
    for p in paths:
        if not pathlib.Path(p).is_file():
            fail(tag, f"missing file {p}")
    for t in tools:
        if shutil.which(t) is None:
            fail(tag, f"missing tool {t} on PATH")


def describe(tag, netlist):
    rev = netlist.parent / "netlist.rev"
    text = netlist.read_text(errors="replace")
    cells = re.findall(r"^\s*(\w+_ASAP7_75t_R)\s+\S+\s*\(", text, re.M)
    seq = [c for c in cells if c.startswith(("DFF", "DHL", "DLL", "SDF", "ICG", "ASYNC"))]
    revision = rev.read_text().strip() if rev.is_file() else "unknown (no netlist.rev)"
    print(f"{tag}: netlist {netlist}", flush=True)
    print(f"{tag}: netlist revision {revision}", flush=True)
    print(f"{tag}: {len(cells)} cells, {len(seq)} sequential "
          f"({', '.join(sorted(set(seq)))})", flush=True)
    if not cells:
        fail(tag, "no asap7 cell instance found in the netlist")
    return set(cells)


def call(tag, cmd, log, timeout, fatal=True):
    """Run cmd; a wall-clock time-out fails at once, or (fatal False) returns rc None."""
    t0 = time.monotonic()
    try:
        with open(log, "w") as fh:
            rc = subprocess.call(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                                 timeout=timeout)
    except subprocess.TimeoutExpired:
        if fatal:
            fail(tag, f"wall-clock time-out after {timeout} s (see {log})")
        rc = None
    return rc, time.monotonic() - t0


def verdict(tag, name, rc, log, fatal=True):
    """'' when the run passed, else the reason (fatal: fail at once)."""
    lines = log.read_text(errors="replace").splitlines()
    passes = [l for l in lines if l.startswith(f"RESULT: PASS {name}")]
    fails = [l for l in lines if l.startswith("RESULT: FAIL")]
    for l in lines:
        if l.startswith(("INFO:", "ERROR:", "xstart:", "RESULT:")):
            print(f"  {l}")
    if rc is None:
        why = "wall-clock time-out"
    elif rc != 0 or len(passes) != 1 or fails:
        why = fails[0] if fails else f"exit code {rc}, {len(passes)} PASS lines"
    else:
        return ""
    if fatal:
        fail(tag, f"{name}: {why} (see {log})")
    return f"{why} (see {log})"


def sim(opt, netlist, build):
    tag = "gate"
    # the flow's combinational cell models, and for Verilator the sequential cells of
    # dv/gate/cells (the flow's UDP flops are mis-ordered there)
    cells = [CELL_DIR / f for f in CELL_FILES if f != SEQ_FILE]
    need(tag, [netlist, CELL_DIR / SEQ_FILE] + cells, [os.environ.get("VERILATOR", "verilator")])
    used = describe(tag, netlist)
    seq_models = set(re.findall(r"^module (\w+)", (CELL_DIR / SEQ_FILE).read_text(), re.M))
    ours = {p.stem: p for p in (ROOT / "dv/gate/cells").glob("*.sv")}
    missing = sorted((used & seq_models) - set(ours))
    if missing:
        fail(tag, f"no Verilator model in dv/gate/cells for {', '.join(missing)}")
    cells += [ours[c] for c in sorted(used & seq_models)]
    tests = [t for t in re.split(r"[\s,]+", opt.test) if t]
    if not tests:
        fail(tag, "no test named")
    obj = build / "sim"
    obj.mkdir(parents=True, exist_ok=True)
    # The netlist's top module under another name; dv/gate/ut_dma_top.sv takes the name.
    text, n = re.subn(r"^module ut_dma_top\(", "module ut_dma_top_netlist(",
                      netlist.read_text(errors="replace"), flags=re.M)
    if n != 1:
        fail(tag, f"{n} 'module ut_dma_top(' lines in the netlist, expected 1")
    renamed = obj / "ut_dma_top_netlist.v"
    renamed.write_text(text)
    # Verilation and the C++ build as two steps, so that Verilator's memory is free before
    # the compiler runs.
    vflags = [f for f in VFLAGS if f != "--binary"] + ["--cc", "--exe", "--main"]
    cmd = [os.environ.get("VERILATOR", "verilator")] + vflags + GATE_VFLAGS + [
        "--top-module", "tb_top", "-Mdir", str(obj), "-o", "sim", "-j", str(opt.jobs),
        "-CFLAGS", opt.cflags,
        f"+define+{DEFINE}", f"+define+{GATE_DEFINE}"] + SIM_PKG_FILES + [
        "-f", "dv/dv.f", "dv/gate/ut_dma_top.sv", str(renamed)] + [str(c) for c in cells]
    rc, t_vl = call(tag, cmd, obj / "verilate.log", BUILD_TIMEOUT_S)
    if rc != 0:
        fail(tag, f"Verilator exited {rc} (see {obj / 'verilate.log'})")
    print(f"{tag}: Verilator {t_vl:.0f} s", flush=True)
    cmd = ["make", "-C", str(obj), "-f", "Vtb_top.mk", "-j", str(opt.jobs)]
    rc, t_cc = call(tag, cmd, obj / "build.log", BUILD_TIMEOUT_S)
    if rc != 0 or not (obj / "sim").is_file():
        fail(tag, f"C++ build exited {rc} (see {obj / 'build.log'})")
    t_build = t_vl + t_cc
    print(f"{tag}: C++ build {t_cc:.0f} s", flush=True)
    failed = []
    for test in tests:
        log = build / f"{test}_{opt.seed}.log"
        args = [str(obj / "sim"), f"+verilator+seed+{opt.seed}", "+verilator+rand+reset+2",
                f"+UT_SEED={opt.seed}", f"+UT_TEST={test}"]
        rc, t_run = call(tag, args, log, RUN_TIMEOUT_S, fatal=False)
        why = verdict(tag, test, rc, log, fatal=False)
        if why:
            print(f"{tag}: FAIL {test} link-bringup seed {opt.seed} on the netlist: {why}",
                  flush=True)
            failed.append(test)
        else:
            print(f"{tag}: PASS {test} link-bringup seed {opt.seed} on the netlist "
                  f"(run {t_run:.0f} s, build {t_build:.0f} s)", flush=True)
    if failed:
        fail(tag, f"{len(failed)} of {len(tests)} runs failed: {', '.join(failed)}")


def xstart(opt, netlist, build):
    tag = "xstart"
    cells = [CELL_DIR / f for f in CELL_FILES]
    need(tag, [netlist] + cells, ["iverilog", "vvp"])
    describe(tag, netlist)
    build.mkdir(parents=True, exist_ok=True)
    vvp = build / "xstart.vvp"
    cmd = ["iverilog", "-g2012", f"-D{DEFINE}", "-s", "tb_xstart", "-o", str(vvp)] + \
        PKG_FILES + ["dv/gate/tb_xstart.sv", str(netlist)] + [str(c) for c in cells]
    rc, t_build = call(tag, cmd, build / "xstart_build.log", BUILD_TIMEOUT_S)
    if rc != 0:
        fail(tag, f"iverilog exited {rc} (see {build / 'xstart_build.log'})")
    print(f"{tag}: Icarus compile {t_build:.0f} s", flush=True)
    log = build / "xstart.log"
    rc, t_run = call(tag, ["vvp", "-n", str(vvp)], log, RUN_TIMEOUT_S)
    verdict(tag, "xstart", rc, log)
    print(f"{tag}: PASS (run {t_run:.0f} s, compile {t_build:.0f} s)", flush=True)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("mode", choices=["sim", "xstart"])
    ap.add_argument("--netlist", required=True)
    ap.add_argument("--build", required=True)
    ap.add_argument("--test", default="mixed3_random",
                    help="one test or several (spaces or commas), one build for all")
    ap.add_argument("--seed", default="1")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--cflags", default="-O0", help="C++ optimization of the gate build")
    opt = ap.parse_args()
    netlist = (ROOT / opt.netlist).resolve()
    build = (ROOT / opt.build).resolve()
    if opt.mode == "sim":
        sim(opt, netlist, build)
    else:
        xstart(opt, netlist, build)
    return 0


if __name__ == "__main__":
    sys.exit(main())
