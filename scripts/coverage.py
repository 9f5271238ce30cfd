#!/usr/bin/env python3
"""Line, branch and covergroup coverage of the RTL with Verilator.

Builds tb_top for each configuration (both at once, each with half the jobs) with
--coverage-line --coverage-user and the bench's coverage modules (dv/coverage/*.sv, bound into
the design), runs every line of dv/tests/tests.list and dv/tests/tests_*.list with its seed
(--jobs runs at once, default the cores this process may use), merges the coverage data files
per configuration with verilator_coverage and reports, for rtl/ only, lines (the lcov DA
records that verilator_coverage writes) and branches (the points of type 'branch': if/else
arms and ?: operands, one set per module copy that Verilator makes for each parameter set)
per unit folder and in total, and the covergroup bins of the bench hit and missed.
Exclusions come only from dv/coverage/exclusions.list (format: read_exclusions).
Fails when a build or run fails (runs in dv/known_issues.list are reported, not counted and
not merged), when a file is missing or a line cannot be parsed, when an exclusion matches
nothing, when a covergroup of the bench has no bin in the data, and, unless --report-only,
when a total is under 90% or a bin that is not excluded was never hit.
"""
import argparse
import collections
import concurrent.futures as cf
import fnmatch
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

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
# key=value of an exclusion: "double" or 'single' quoted, or up to the next blank
KEY_RE = re.compile(r"""\s*(text|span|inst|cfg)=("([^"]*)"|'([^']*)'|([^\s'"]+))(?=\s|$)""")


def die(msg):
    print(f"coverage: ERROR: {msg}", flush=True)
    sys.exit(2)


def sh(cmd, log):
    with open(log, "w") as fh:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    if rc != 0:
        die(f"'{' '.join(map(str, cmd[:3]))} ...' exited {rc} (see {log})")


def read_exclusions():
    """Entries of dv/coverage/exclusions.list: '<pattern> [key=value ...] <reason>'.

    pattern: 'bin:<glob>' over covergroup bin names, or a source glob with an optional line
    range ('rtl/x/y.sv:10-20'). Keys: text='<substring>' (the lines of the file holding it,
    and span=N lines from each), inst=<glob> (branch points of module copies whose
    hierarchy matches; lines are not instance-scoped, so such an entry excludes no line),
    cfg=<configuration> (that configuration only). A value with blanks is quoted ("..." or '...').
    """
    if not EXCL.exists():
        die(f"missing {EXCL.relative_to(ROOT)}")
    excl = []
    for n, line in enumerate(EXCL.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        where = f"{EXCL.relative_to(ROOT)}:{n}"
        pat, rest = (line.split(None, 1) + [""])[:2]
        keys = {}
        while True:
            m = KEY_RE.match(rest)
            if not m:
                break
            k, v = m.group(1), next(g for g in m.group(3, 4, 5) if g is not None)
            if k in keys:
                die(f"{where}: {k}= given twice")
            keys[k] = v
            rest = rest[m.end():]
        if re.match(r"\s*(text|span|inst|cfg)=", rest):
            die(f"{where}: unparsed line (a key's quotes do not close)")
        if not rest.strip():
            die(f"{where}: exclusion without a reason")
        e = {"pat": pat, "lo": 1, "hi": 1 << 30, "text": line.strip(), "used": set(),
             "lines": None, "inst": keys.get("inst"), "cfg": keys.get("cfg")}
        if e["cfg"] is not None and e["cfg"] not in CONFIGS:
            die(f"{where}: unknown configuration '{e['cfg']}'")
        if pat.startswith("bin:"):
            if set(keys) - {"cfg"}:
                die(f"{where}: a bin exclusion takes cfg= only")
        else:
            if ":" in pat:
                pat, rng = pat.split(":", 1)
                try:
                    lo, hi = (int(x) for x in (rng.split("-") + [rng])[:2])
                except ValueError:
                    die(f"{where}: bad line range '{rng}'")
                e.update(pat=pat, lo=lo, hi=hi)
            if "span" in keys and "text" not in keys:
                die(f"{where}: span= without text=")
            if "text" in keys:
                try:
                    span = int(keys.get("span", "1"))
                except ValueError:
                    die(f"{where}: bad span '{keys['span']}'")
                files = sorted(ROOT.glob(pat))
                if not files:
                    die(f"{where}: no file matches '{pat}'")
                e["lines"] = set()
                for f in files:
                    src = f.read_text(errors="replace").splitlines()
                    for ln, txt in enumerate(src, 1):
                        if keys["text"] in txt and e["lo"] <= ln <= e["hi"]:
                            e["lines"] |= {(str(f.relative_to(ROOT)), ln + k) for k in range(span)}
                if not e["lines"]:
                    die(f"{where}: text '{keys['text']}' is in no line of '{pat}' (moved or changed?)")
        excl.append(e)
    return excl


def excluded(excl, cfg, path, line=None, bin_name=None, inst=None):
    """Whether a line (inst None), a branch point (inst its hierarchy) or a bin is excluded."""
    for e in excl:
        if e["cfg"] is not None and e["cfg"] != cfg:
            continue
        if bin_name is not None:
            pat = e["pat"][4:]
            hit = e["pat"].startswith("bin:") and (bin_name == pat or
                                                    fnmatch.fnmatchcase(bin_name, pat))
        elif e["pat"].startswith("bin:"):
            hit = False
        else:
            if e["inst"] is not None and (inst is None or not fnmatch.fnmatchcase(inst, e["inst"])):
                continue
            if e["lines"] is not None:
                hit = (path, line) in e["lines"]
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
            if excluded(excl, cfg, src, int(k["l"]), inst=k.get("h", "")):
                continue
            u = units[src.split("/")[1]]
            u[2] += cnt > 0
            u[3] += 1
            by_src[(src, int(k["l"]), int(k["n"]), k["o"])].append((cnt, k.get("h", "")))
        elif k.get("t") == "covergroup":
            name = k["h"].replace("__vlAnonCG_", "")
            bins.append((name, cnt, excluded(excl, cfg, "", bin_name=name)))
    if not units or not bins:
        die(f"{cfg}: no RTL lines or no covergroup bins in {cdir / 'merged.dat'}")
    have = {name.split(".", 1)[0] for name, _, _ in bins}
    for cg in covergroups():
        if cg not in have:
            die(f"{cfg}: covergroup {cg} has no bin in {cdir / 'merged.dat'}")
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
    src_hit = sum(1 for c in by_src.values() if max(n for n, _ in c))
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
    missed_br = [(k, c) for k, c in sorted(by_src.items()) if min(n for n, _ in c) == 0]
    print("branches never taken (source point: module copies that missed it, and the first"
          " of them):", file=out)
    for (src, ln, col, o), c in missed_br:
        miss = sorted(h for n, h in c if n == 0)
        print(f"  {src}:{ln}:{col} {o}: {len(miss)} of {len(c)} ({miss[0]})", file=out)
    found = {src for src in info if src.startswith("rtl/")}
    print("RTL files without a coverage point (nothing measured in them):", file=out)
    for src in sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/*/*.sv")):
        if src not in found and not excluded(excl, cfg, src, 1):
            print(f"  no coverage point in {src}", file=out)
    ok = lp >= TARGET and bp >= TARGET and hit == need
    print(f"{cfg}: lines {lp:.1f}%, branches {bp:.1f}%, bins {hit}/{need}: "
          f"{'meets' if ok else 'MISSES'} the target", file=out)
    return ok


def test_lists():
    """Every top-level list the test runner reads: tests.list, then tests_*.list."""
    names = ["tests.list"] + sorted(f.name for f in (ROOT / "dv/tests").glob("tests_*.list"))
    runs = []
    for lst in names:
        path = ROOT / "dv/tests" / lst
        if not path.exists():
            die(f"missing dv/tests/{lst}")
        runs += [(lst,) + r for r in read_list(path)]
    return names, runs


def covergroups():
    """Names of the covergroups declared in dv/coverage (each must show bins in the data)."""
    names = set()
    for f in sorted((ROOT / "dv/coverage").glob("*.sv*")):
        names |= set(re.findall(r"^\s*covergroup\s+(\w+)", f.read_text(), re.M))
    if not names:
        die("no covergroup in dv/coverage")
    return sorted(names)


def cov_modules():
    """The bench's coverage modules bound into the design (dv/coverage/*.sv), built here only."""
    mods = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "dv/coverage").glob("*.sv"))
    if not mods:
        die("no coverage module in dv/coverage/*.sv")
    return mods


def build_cfg(cfg, cdir, jobs):
    (cdir / "logs").mkdir(parents=True, exist_ok=True)
    (cdir / "dat").mkdir(exist_ok=True)
    for old in (cdir / "dat").glob("*.dat"):
        old.unlink()
    t0 = time.time()
    sh([VERILATOR] + VFLAGS + COV + ["--top-module", "tb_top", "-Mdir", str(cdir / "obj"),
                                     "-o", "sim", "--build", "-j", str(jobs)] + OPT
       + filelist(cfg) + ["-f", "dv/dv.f"] + cov_modules(), cdir / "build.log")
    return time.time() - t0


def timed_run(key, sim, seed, plus, log):
    t0 = time.time()
    ok, why = run(key, sim, seed, plus, log)
    return ok, why, time.time() - t0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build/cov")
    ap.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                    help="builds and runs at once (default: the number of cores)")
    ap.add_argument("--report-only", action="store_true", help="do not fail on the target")
    opt = ap.parse_args()
    jobs = max(1, opt.jobs)
    t_start = time.time()
    bdir = (ROOT / opt.build).resolve()
    excl = read_exclusions()
    lists, tests = test_lists()
    known = {(n, c, s): " ".join(w) for n, c, s, w in read_list(ROOT / "dv/known_issues.list")}
    if not tests:
        die("the test lists list no test")
    for lst, name, cfg, seed, _ in tests:
        if cfg not in CONFIGS:
            die(f"dv/tests/{lst}: {name} seed {seed}: unknown configuration {cfg}")
    print(f"coverage: {len(tests)} runs of {', '.join(lists)}; {jobs} jobs", flush=True)
    dats = collections.defaultdict(list)
    failed, ok_all = 0, True
    # Tokens of the jobs: a build takes its -j, a run one. The two configurations build at
    # once (chiplet-io, the larger, with two thirds of the jobs); the runs of a configuration
    # start when its build is done, while the other may still build.
    tokens, grab = threading.Semaphore(jobs), threading.Lock()

    def take(n):
        with grab:
            for _ in range(n):
                tokens.acquire()

    def give(n):
        for _ in range(n):
            tokens.release()

    share = {"chiplet_io": max(1, (2 * jobs) // 3)}
    share["link_bringup"] = max(1, jobs - share["chiplet_io"])
    times, built, run_futs = [], {}, {}
    t_built = [t_start]
    lock = threading.Lock()

    def one_run(name, cfg, seed, plus, dat, log):
        take(1)
        try:
            return timed_run(("top", name, cfg), bdir / cfg / "obj" / "sim", seed,
                             plus + [f"+verilator+coverage+file+{dat}"], log)
        finally:
            give(1)

    with cf.ThreadPoolExecutor(max_workers=jobs) as runs, \
            cf.ThreadPoolExecutor(max_workers=len(CONFIGS)) as builds:

        def build_then_queue(cfg):
            k = min(share[cfg], jobs)
            take(k)
            try:
                secs = build_cfg(cfg, bdir / cfg, k)
            finally:
                give(k)
            with lock:
                built[cfg] = secs
                t_built[0] = max(t_built[0], time.time())
                for lst, name, c, seed, plus in tests:
                    if c != cfg:
                        continue
                    dat = bdir / cfg / "dat" / f"{name}_{seed}.dat"
                    log = bdir / cfg / "logs" / f"{name}_{seed}.log"
                    run_futs[runs.submit(one_run, name, cfg, seed, plus, dat, log)] = \
                        (name, cfg, seed, dat, log)
            return secs

        bfuts = {builds.submit(build_then_queue, cfg): cfg for cfg in CONFIGS}
        for fut in cf.as_completed(bfuts):
            try:
                secs = fut.result()
            except BaseException:
                for f in list(run_futs):
                    f.cancel()
                raise
            print(f"coverage: built tb_top {bfuts[fut]} in {secs:.0f} s "
                  f"(-j {min(share[bfuts[fut]], jobs)})", flush=True)
        for fut in cf.as_completed(list(run_futs)):
            name, cfg, seed, dat, log = run_futs[fut]
            ok, why, secs = fut.result()
            times.append((secs, name, cfg, seed))
            key = (name, cfg, seed)
            if ok and not dat.exists():
                ok, why = False, f"no coverage data file {dat}"
            if ok:
                dats[cfg].append(dat)
                print(f"run  PASS {name} {cfg} seed {seed} ({secs:.0f} s)", flush=True)
            elif key in known:
                print(f"run  KNOWN FAIL ({known[key]}) {name} {cfg} seed {seed}: {why}")
            else:
                failed += 1
                print(f"run  FAIL {name} {cfg} seed {seed}: {why} (log {log})", flush=True)
    t_built = t_built[0]
    t_run = time.time()
    for cfg in CONFIGS:
        cdir = bdir / cfg
        if not dats[cfg]:
            die(f"{cfg}: no coverage data")
        sh([VERILATOR_COV, "--write", str(cdir / "merged.dat")] + sorted(map(str, dats[cfg])),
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
    print("coverage: longest runs:")
    for secs, name, cfg, seed in sorted(times, reverse=True)[:10]:
        print(f"  {secs:6.0f} s {name} {cfg} seed {seed}")
    print(f"coverage: wall time {time.time() - t_start:.0f} s (builds done after "
          f"{t_built - t_start:.0f} s, runs done after {t_run - t_start:.0f} s, merge and report "
          f"{time.time() - t_run:.0f} s), "
          f"{jobs} jobs")
    print(f"coverage: {failed} failed runs or stale exclusions; target "
          f"{'met' if ok_all else 'missed'}{' (report only)' if opt.report_only else ''}")
    return 1 if failed or (not ok_all and not opt.report_only) else 0


VERILATOR = "verilator"
VERILATOR_COV = "verilator_coverage"

if __name__ == "__main__":
    sys.exit(main())
