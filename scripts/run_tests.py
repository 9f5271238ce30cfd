#!/usr/bin/env python3
"""Build and run the self-checking tests of dv/ with Verilator.

Reads dv/unit/unit.list (unit benches dv/unit/<name>/tb_<name>.sv) and dv/tests/tests.list
with dv/tests/tests_*.list (top-level bench tb_top with +UT_TEST=<name>).
Each line: <name> <cfg> <seed> [plusargs].
A run passes only when it exits 0 and prints exactly one 'RESULT: PASS <name>' line.
Runs listed in dv/known_issues.list (<name> <cfg> <seed> <reason>) are reported as known
failures and do not fail the suite, unless they could not run: a build failure or a
wall-clock time-out always fails. Prints 'test: N passed, N failed' last.
"""
import argparse
import concurrent.futures as cf
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
VFLAGS = ["--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial",
          "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--error-limit", "20"]
RUN_TIMEOUT_S = 900
NOT_RUN = "did not run"  # a build failure or time-out: never a known failure


def read_list(path):
    runs = []
    if not path.exists():
        return runs
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            f = line.split()
            if len(f) < 3:
                sys.exit(f"{path}: malformed line: {line}")
            runs.append((f[0], f[1], f[2], f[3:]))
    return runs


def filelist(cfg):
    return ["-f", f"rtl/{cfg}.f", "-f", "rtl/ut_dma_chk.f"]


def build(kind, name, cfg, build_dir, jobs):
    obj = build_dir / f"{kind}_{name}_{cfg}"
    if kind == "top":
        top, extra = "tb_top", ["-f", "dv/dv.f"]
    else:
        top = f"tb_{name}"
        extra = []
        ffile = ROOT / "dv" / "unit" / name / "files.f"
        if ffile.exists():
            extra += ["-f", str(ffile.relative_to(ROOT))]
        extra.append(f"dv/unit/{name}/tb_{name}.sv")
    cmd = [os.environ.get("VERILATOR", "verilator")] + VFLAGS + [
        "--top-module", top, "-Mdir", str(obj), "-o", "sim", "--build", "-j", str(jobs),
        "-CFLAGS", "-O1"] + filelist(cfg) + extra
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "build.log"
    with open(log, "w") as fh:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    return (kind, name, cfg), rc, obj / "sim", log


def run(key, sim, seed, plusargs, log):
    kind, name, cfg = key
    args = [str(sim), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
            f"+UT_SEED={seed}"] + plusargs
    if kind == "top":
        args.append(f"+UT_TEST={name}")
    try:
        with open(log, "w") as fh:
            rc = subprocess.call(args, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                                 timeout=RUN_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return False, f"{NOT_RUN}: wall-clock time-out after {RUN_TIMEOUT_S} s"
    lines = log.read_text(errors="replace").splitlines()
    passes = [l for l in lines if l.startswith(f"RESULT: PASS {name}")]
    fails = [l for l in lines if l.startswith("RESULT: FAIL")]
    if rc == 0 and len(passes) == 1 and not fails:
        return True, ""
    why = fails[0] if fails else (f"exit code {rc}, {len(passes)} PASS lines")
    return False, why


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=os.cpu_count())
    ap.add_argument("--build", default="build/test")
    ap.add_argument("--only", default="", help="run only names containing this text")
    opt = ap.parse_args()
    build_dir = (ROOT / opt.build).resolve()
    (build_dir / "logs").mkdir(parents=True, exist_ok=True)
    runs = [("unit",) + r for r in read_list(ROOT / "dv/unit/unit.list")]
    for lst in ["tests.list"] + sorted(f.name for f in (ROOT / "dv/tests").glob("tests_*.list")):
        runs += [("top",) + r for r in read_list(ROOT / "dv/tests" / lst)]
    runs = [r for r in runs if opt.only in r[1]]
    known = {}
    for name, cfg, seed, why in read_list(ROOT / "dv/known_issues.list"):
        known[(name, cfg, seed)] = " ".join(why)
    if not runs:
        print("test: no test listed")
        print("0 passed, 1 failed")
        return 1
    targets = sorted({(k, n if k == "unit" else "tb_top", c) for k, n, c, _, _ in runs})
    per_build = max(1, opt.jobs // max(1, min(len(targets), opt.jobs)))
    sims = {}
    with cf.ThreadPoolExecutor(max_workers=opt.jobs) as pool:
        futs = [pool.submit(build, k, n, c, build_dir, per_build) for k, n, c in targets]
        for fut in cf.as_completed(futs):
            key, rc, sim, log = fut.result()
            sims[key] = sim if rc == 0 else None
            print(f"build {'ok  ' if rc == 0 else 'FAIL'} {key[0]} {key[1]} {key[2]}"
                  + ("" if rc == 0 else f" (see {log.relative_to(ROOT)})"), flush=True)
    passed = failed = known_failed = 0
    results = []
    with cf.ThreadPoolExecutor(max_workers=opt.jobs) as pool:
        futs = {}
        for kind, name, cfg, seed, plus in runs:
            sim = sims[(kind, name if kind == "unit" else "tb_top", cfg)]
            log = build_dir / "logs" / f"{kind}_{name}_{cfg}_{seed}.log"
            if sim is None:
                results.append(((name, cfg, seed), False, f"{NOT_RUN}: build failed", log))
                continue
            futs[pool.submit(run, (kind, name, cfg), sim, seed, plus, log)] = \
                ((name, cfg, seed), log)
        for fut in cf.as_completed(futs):
            key, log = futs[fut]
            ok, why = fut.result()
            results.append((key, ok, why, log))
    for key, ok, why, log in sorted(results):
        name, cfg, seed = key
        if ok:
            passed += 1
            tag = "XPASS (listed as known issue)" if key in known else "PASS"
        elif key in known and not why.startswith(NOT_RUN):
            known_failed += 1
            tag = f"KNOWN FAIL ({known[key]}): {why}"
        else:
            failed += 1
            tag = f"FAIL: {why} (log {log.relative_to(ROOT)})"
        print(f"{name:32s} {cfg:13s} seed {seed:>6s}  {tag}")
    if known_failed:
        print(f"test: {known_failed} known failures listed in dv/known_issues.list")
    print(f"test: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
