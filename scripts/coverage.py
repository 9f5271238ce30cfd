#!/usr/bin/env python3
"""Line, branch and covergroup coverage of the RTL with Verilator.

Builds tb_top for each configuration with --coverage-line --coverage-user, runs every line of
dv/tests/tests.list with its seed, merges the coverage data files with verilator_coverage and
reports, for rtl/ only, lines (the lcov DA records that verilator_coverage writes) and branches
(the points of type 'branch': if/else arms and ?: operands, one set per module copy that
Verilator makes for each parameter set) per unit folder and in total, and the covergroup bins
of the bench hit and missed. Exclusions come only from
dv/coverage/exclusions.list, one '<pattern> <reason>' a line: a pattern is a source glob with
an optional line range (rtl/x/y.sv:10-20) or 'bin:' and a glob over covergroup bin names.
Fails when a build or run fails (runs in dv/known_issues.list are reported, not counted),
when a file is missing or a line cannot be parsed, when an exclusion matches nothing, and,
unless --report-only, when a total is under 90% or a bin that is not excluded was never hit.
"""
import argparse
import collections
import concurrent.futures as cf
import fnmatch
import pathlib
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_tests import ROOT, VFLAGS, filelist, read_list, run  # noqa: E402

CONFIGS = ["chiplet_io", "link_bringup"]
TARGET = 90.0
COV = ["--coverage-line", "--coverage-user"]
# -O1 for the per-cycle code as in the test build; the run-once code (constructors and the
# registration of some 24,000 coverage points in one function) keeps make's default -O0, as
# gcc takes far too long on it at -O1.
OPT = ["-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
EXCL = ROOT / "dv/coverage/exclusions.list"


def die(msg):
    print(f"coverage: ERROR: {msg}", flush=True)
    sys.exit(2)


def sh(cmd, log):
    with open(log, "w") as fh:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    if rc != 0:
        die(f"'{' '.join(map(str, cmd[:3]))} ...' exited {rc} (see {log})")


def read_exclusions():
    if not EXCL.exists():
        die(f"missing {EXCL.relative_to(ROOT)}")
    excl = []
    for n, line in enumerate(EXCL.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        f = line.split(None, 1)
        if len(f) < 2:
            die(f"{EXCL.relative_to(ROOT)}:{n}: exclusion without a reason")
        pat, lo, hi = f[0], 1, 1 << 30
        if not pat.startswith("bin:") and ":" in pat:
            pat, rng = pat.split(":", 1)
            try:
                lo, hi = (int(x) for x in (rng.split("-") + [rng])[:2])
            except ValueError:
                die(f"{EXCL.relative_to(ROOT)}:{n}: bad line range '{rng}'")
        excl.append({"pat": pat, "lo": lo, "hi": hi, "text": line, "used": set()})
    return excl


def excluded(excl, cfg, path, line=None, bin_name=None):
    for e in excl:
        if bin_name is not None:
            pat = e["pat"][4:]
            hit = e["pat"].startswith("bin:") and (bin_name == pat or
                                                    fnmatch.fnmatchcase(bin_name, pat))
        else:
            hit = fnmatch.fnmatchcase(path, e["pat"]) and e["lo"] <= line <= e["hi"]
        if hit:
            e["used"].add(cfg)
            return True
    return False


def parse_dat(path):
    """Points of a verilator_coverage data file: (dict of keys, count)."""
    points = []
    for n, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        if not line.startswith("C '") or "' " not in line:
            die(f"{path}:{n}: unparsed line")
        body, cnt = line[3:].rsplit("' ", 1)
        try:
            keys = dict(p.split("\x02", 1) for p in body.split("\x01") if p)
            points.append((keys, int(cnt)))
        except ValueError:
            die(f"{path}:{n}: unparsed line")
    return points


def parse_info(path):
    """Line counts of an lcov file: {source: {line: count}}."""
    lines, cur = {}, None
    for n, rec in enumerate(path.read_text().splitlines(), 1):
        try:
            if rec.startswith("SF:"):
                cur = lines.setdefault(rec[3:], {})
            elif rec.startswith("DA:"):
                ln, cnt = rec[3:].split(",")[:2]
                cur[int(ln)] = max(cur.get(int(ln), 0), int(cnt))
            elif not (rec.startswith(("BRDA:", "TN:", "BRF:", "BRH:", "LF:", "LH:"))
                      or rec == "end_of_record"):
                raise ValueError
        except (ValueError, TypeError):
            die(f"{path}:{n}: unparsed line")
    return lines


def pct(h, t):
    return 100.0 * h / t if t else 0.0


def regions(da):
    """Runs of uncovered lines (a covered line ends a run): (count, first, last)."""
    out, run_ = [], []
    for ln in sorted(da):
        if da[ln] == 0:
            run_.append(ln)
        elif run_:
            out.append((len(run_), run_[0], run_[-1]))
            run_ = []
    if run_:
        out.append((len(run_), run_[0], run_[-1]))
    return out


def report(cfg, cdir, excl, out):
    info = parse_info(cdir / "merged.info")
    points = parse_dat(cdir / "merged.dat")
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    holes = []
    for src, da in sorted(info.items()):
        if not src.startswith("rtl/"):
            continue
        da = {ln: c for ln, c in da.items() if not excluded(excl, cfg, src, ln)}
        u = units[src.split("/")[1]]
        u[0] += sum(1 for c in da.values() if c)
        u[1] += len(da)
        holes += [(n, src, a, b) for n, a, b in regions(da)]
    bins, by_src = [], collections.defaultdict(list)
    for k, cnt in points:
        src = k.get("f", "")
        if k.get("t") == "branch" and src.startswith("rtl/"):
            if excluded(excl, cfg, src, int(k["l"])):
                continue
            u = units[src.split("/")[1]]
            u[2] += cnt > 0
            u[3] += 1
            by_src[(src, int(k["l"]), int(k["n"]), k["o"])].append(cnt)
        elif k.get("t") == "covergroup":
            name = k["h"].replace("__vlAnonCG_", "")
            bins.append((name, cnt, excluded(excl, cfg, "", bin_name=name)))
    if not units or not bins:
        die(f"{cfg}: no RTL lines or no covergroup bins in {cdir / 'merged.dat'}")
    print(f"\n== {cfg}: coverage of rtl/ (target {TARGET:.0f}%)", file=out)
    print(f"{'unit':10s} {'lines':>16s} {'branches':>16s}", file=out)
    tot = [0, 0, 0, 0]
    for name, u in sorted(units.items()):
        tot = [a + b for a, b in zip(tot, u)]
        print(f"{name:10s} {u[0]:5d}/{u[1]:<5d}{pct(u[0], u[1]):5.1f}% "
              f"{u[2]:5d}/{u[3]:<5d}{pct(u[2], u[3]):5.1f}%", file=out)
    lp, bp = pct(tot[0], tot[1]), pct(tot[2], tot[3])
    print(f"{'total':10s} {tot[0]:5d}/{tot[1]:<5d}{lp:5.1f}% {tot[2]:5d}/{tot[3]:<5d}{bp:5.1f}%",
          file=out)
    src_hit = sum(1 for c in by_src.values() if max(c))
    print(f"branches per source point (taken in any module copy): {src_hit}/{len(by_src)} "
          f"{pct(src_hit, len(by_src)):.1f}%", file=out)
    hit = sum(1 for _, c, x in bins if c and not x)
    need = sum(1 for _, c, x in bins if not x)
    print(f"covergroup bins: {hit}/{need} hit, {len(bins) - need} excluded", file=out)
    for name, c, x in sorted(bins):
        if not c and not x:
            print(f"  bin never hit: {name}", file=out)
    print("largest uncovered regions (uncovered lines, file:first-last):", file=out)
    for n, src, a, b in sorted(holes, key=lambda h: (-h[0], h[1], h[2]))[:20]:
        print(f"  {n:4d} {src}:{a}-{b}", file=out)
    missed_br = [(k, c) for k, c in sorted(by_src.items()) if min(c) == 0]
    print("branches never taken (source point: module copies that missed it):", file=out)
    for (src, ln, col, o), c in missed_br:
        print(f"  {src}:{ln}:{col} {o}: {c.count(0)} of {len(c)}", file=out)
    found = {src for src in info if src.startswith("rtl/")}
    print("RTL files without a coverage point (nothing measured in them):", file=out)
    for src in sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/*/*.sv")):
        if src not in found and not excluded(excl, cfg, src, 1):
            print(f"  no coverage point in {src}", file=out)
    ok = lp >= TARGET and bp >= TARGET and hit == need
    print(f"{cfg}: lines {lp:.1f}%, branches {bp:.1f}%, bins {hit}/{need}: "
          f"{'meets' if ok else 'MISSES'} the target", file=out)
    return ok


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build/cov")
    ap.add_argument("--runs", type=int, default=3, help="runs at once (at most 3)")
    ap.add_argument("--report-only", action="store_true", help="do not fail on the target")
    opt = ap.parse_args()
    bdir = (ROOT / opt.build).resolve()
    excl = read_exclusions()
    tests = read_list(ROOT / "dv/tests/tests.list")
    known = {(n, c, s): " ".join(w) for n, c, s, w in read_list(ROOT / "dv/known_issues.list")}
    if not tests:
        die("dv/tests/tests.list lists no test")
    for name, cfg, seed, _ in tests:
        if cfg not in CONFIGS:
            die(f"dv/tests/tests.list: {name} seed {seed}: unknown configuration {cfg}")
    failed, ok_all = 0, True
    for cfg in CONFIGS:
        cdir = bdir / cfg
        (cdir / "logs").mkdir(parents=True, exist_ok=True)
        (cdir / "dat").mkdir(exist_ok=True)
        for old in (cdir / "dat").glob("*.dat"):
            old.unlink()
        print(f"coverage: building tb_top {cfg}", flush=True)
        sh([VERILATOR] + VFLAGS + COV + ["--top-module", "tb_top", "-Mdir", str(cdir / "obj"),
                                         "-o", "sim", "--build", "-j", "2"] + OPT
           + filelist(cfg) + ["-f", "dv/dv.f"], cdir / "build.log")
        mine = [t for t in tests if t[1] == cfg]
        dats = []
        with cf.ThreadPoolExecutor(max_workers=max(1, min(3, opt.runs))) as pool:
            futs = {}
            for name, _, seed, plus in mine:
                dat = cdir / "dat" / f"{name}_{seed}.dat"
                log = cdir / "logs" / f"{name}_{seed}.log"
                futs[pool.submit(run, ("top", name, cfg), cdir / "obj" / "sim", seed,
                                 plus + [f"+verilator+coverage+file+{dat}"], log)] = \
                    (name, seed, dat, log)
            for fut in cf.as_completed(futs):
                name, seed, dat, log = futs[fut]
                ok, why = fut.result()
                key = (name, cfg, seed)
                if ok and not dat.exists():
                    ok, why = False, f"no coverage data file {dat}"
                if ok:
                    dats.append(dat)
                    print(f"run  PASS {name} {cfg} seed {seed}", flush=True)
                elif key in known:
                    print(f"run  KNOWN FAIL ({known[key]}) {name} {cfg} seed {seed}: {why}")
                else:
                    failed += 1
                    print(f"run  FAIL {name} {cfg} seed {seed}: {why} (log {log})", flush=True)
        if not dats:
            die(f"{cfg}: no coverage data")
        sh([VERILATOR_COV, "--write", str(cdir / "merged.dat")] + sorted(map(str, dats)),
           cdir / "merge.log")
        sh([VERILATOR_COV, "--write-info", str(cdir / "merged.info"), str(cdir / "merged.dat")],
           cdir / "info.log")
        sh([VERILATOR_COV, "--annotate", str(cdir / "annotate"), str(cdir / "merged.dat")],
           cdir / "annotate.log")
        with open(cdir / "report.txt", "w") as out:
            ok_all &= report(cfg, cdir, excl, out)
        print((cdir / "report.txt").read_text(), flush=True)
    for e in excl:
        if not e["used"]:
            print(f"coverage: ERROR: exclusion matches nothing: {e['text']}")
            failed += 1
    print(f"coverage: {failed} failed runs or stale exclusions; target "
          f"{'met' if ok_all else 'missed'}{' (report only)' if opt.report_only else ''}")
    return 1 if failed or (not ok_all and not opt.report_only) else 0


VERILATOR = "verilator"
VERILATOR_COV = "verilator_coverage"

if __name__ == "__main__":
    sys.exit(main())
