#!/usr/bin/env python3
"""Apply one deliberate test bug to a copy of rtl/ and dv/, build tb_top and run one test.

The repository is never changed: rtl/ and dv/ are copied to build/faults/<id>/, the one line
holding --old (exactly one match in --file, or the match on --line) is edited there, and the
copy is built and run as scripts/run_tests.py does (same Verilator flags and plusargs).
Without --old the copy is left unmodified (the reference run). --no-rtl-chk builds without
the checkers bound to the units, to see whether the bench's own checks find the fault.
Prints one line: <id> <outcome>: <message>. The outcome is KILLED (a RESULT: FAIL line, an
assertion or the cycle watchdog), SURVIVED (the test passed), BUILD-ERROR or TIME-OUT
(neither is a kill). The log is build/faults/<id>/run.log.
"""
import argparse
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
VFLAGS = ["--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial",
          "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--error-limit", "20"]
RUN_TIMEOUT_S = 900


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--id", required=True)
    ap.add_argument("--file", help="file inside the copy, e.g. rtl/pack/ut_pack_issue.sv")
    ap.add_argument("--old", help="text of the line to change (one match in the file)")
    ap.add_argument("--new", default="")
    ap.add_argument("--line", type=int, default=0, help="line of --old where it is not unique")
    ap.add_argument("--cfg", default="link_bringup")
    ap.add_argument("--test", required=True)
    ap.add_argument("--seed", default="1")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--src", default=".", help="tree whose rtl/ and dv/ are copied")
    ap.add_argument("--no-rtl-chk", action="store_true",
                    help="leave the checkers bound to the units (rtl/ut_dma_chk.f) out")
    opt = ap.parse_args()
    src = (ROOT / opt.src).resolve()
    work = ROOT / "build" / "faults" / opt.id
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for d in ("rtl", "dv"):
        shutil.copytree(src / d, work / d)
    if opt.old:
        path = work / opt.file
        lines = path.read_text().split("\n")
        hits = [i for i, l in enumerate(lines) if opt.old in l]
        if opt.line:
            hits = [i for i in hits if i == opt.line - 1]
        if len(hits) != 1 or lines[hits[0]].count(opt.old) != 1 or "\n" in opt.new:
            sys.exit(f"{opt.id}: --old must match one place on one line of {opt.file} "
                     f"({len(hits)} lines match)")
        lines[hits[0]] = lines[hits[0]].replace(opt.old, opt.new)
        path.write_text("\n".join(lines))
    obj = work / f"obj_{opt.cfg}"
    cmd = ["verilator"] + VFLAGS + [
        "--top-module", "tb_top", "-Mdir", str(obj), "-o", "sim", "--build", "-j",
        str(opt.jobs), "-CFLAGS", "-O1", "-f", f"rtl/{opt.cfg}.f"]
    cmd += ([] if opt.no_rtl_chk else ["-f", "rtl/ut_dma_chk.f"]) + ["-f", "dv/dv.f"]
    with open(work / "build.log", "w") as fh:
        rc = subprocess.call(cmd, cwd=work, stdout=fh, stderr=subprocess.STDOUT)
    if rc != 0:
        print(f"{opt.id} BUILD-ERROR: see build/faults/{opt.id}/build.log")
        return 2
    args = [str(obj / "sim"), f"+verilator+seed+{opt.seed}", "+verilator+rand+reset+2",
            f"+UT_SEED={opt.seed}", f"+UT_TEST={opt.test}"]
    log = work / "run.log"
    try:
        with open(log, "w") as fh:
            rc = subprocess.call(args, cwd=work, stdout=fh, stderr=subprocess.STDOUT,
                                 timeout=RUN_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        print(f"{opt.id} TIME-OUT: wall clock {RUN_TIMEOUT_S} s")
        return 3
    lines = log.read_text(errors="replace").splitlines()
    passes = [l for l in lines if l.startswith(f"RESULT: PASS {opt.test}")]
    fails = [l for l in lines if l.startswith("RESULT: FAIL")]
    asserts = [l for l in lines if re.search(r"Assertion failed|%Error", l)]
    if rc == 0 and len(passes) == 1 and not fails and not asserts:
        print(f"{opt.id} SURVIVED: {passes[0]}")
        return 1
    if fails:
        why = fails[0]
    elif asserts:
        why = asserts[0]
    else:
        why = f"exit code {rc}, {len(passes)} PASS lines"
    print(f"{opt.id} KILLED: {why}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
