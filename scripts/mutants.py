#!/usr/bin/env python3
"""Mutation testing of the RTL: the one-line faults of dv/mutants/mutants.list.

Each mutant is a deliberate test bug applied to a copy, never to rtl/ or dv/: the two folders
(of the work tree, or of --rev) are copied to build/mutants/<id>/, the old text of the list
(exactly once in its file) is replaced there, tb_top is built in the mutant's configuration
with the Verilator options of scripts/run_tests.py and the mutant's first test is run, then,
while it survives, the other tests of dv/tests/tests.list of that configuration in list
order, then the unit benches of dv/unit/unit.list that instantiate the mutant's unit, until
one kills it. Runs follow scripts/run_tests.py (plusargs, 900 s wall-clock limit, one
'RESULT: PASS <name>' line and exit 0 to pass). A run counts only where the unmodified copy
(build/mutants/ref/) passes it. Killed: a RESULT: FAIL line (a check or the cycle watchdog)
or an assertion. A build error or an old text not found once is invalid; a wall-clock
time-out is no kill. --candidates prints the lines the faults were drawn from.
--first-only runs only each mutant's first test; a mutant that passes it is reported as
surviving that test alone.
A survivor may carry 'equivalent: <proof>' or 'waive: <reason>' (at most two waivers) in the
list. Prints one line per mutant and a summary; exits 1 if a mutant survives without either,
or is invalid.
"""
import argparse
import concurrent.futures as cf
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading

ROOT = pathlib.Path(__file__).resolve().parent.parent
UNITS = ["regs", "ctl", "fetch", "sched", "seq", "rd", "lbuf", "pack", "wr", "stream", "cpl"]
VFLAGS = ["--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial",
          "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--error-limit", "20"]
RUN_TIMEOUT_S = 900
STRUCT = re.compile(r"\b(begin|end|else|endcase|unique|priority|generate|endgenerate)\b|:\s*\w+")
DECL = re.compile(r"^(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|"
                  r"import|export|module|endmodule|function|endfunction|task|endtask|"
                  r"always_ff|always_comb|always_latch|initial)\b|^\w+_[te](\s*\[[^]]*\])*\s+"
                  r"\w+(\s*\[[^]]*\])*\s*[;,]$|^\w+_[te]\s*$")
INST = re.compile(r"^\.\w+\s*\(|^\)\s*\w+\s*\($|^\w+\s+#\s*\($|^\w+\s+\w+\s*\($|^\)?\s*\)?;?$")


def candidates(src):
    """Logic lines of the units: no comment, declaration, port list or generate structure."""
    out = []
    for unit in UNITS:
        for path in sorted((src / "rtl" / unit).glob("*.sv")):
            if path.name.endswith(("_chk.sv", "_pkg.sv")):
                continue
            in_header = False
            for n, raw in enumerate(path.read_text().splitlines(), 1):
                text = raw.split("//", 1)[0].strip()
                if text.startswith("module "):
                    in_header = True
                if in_header:
                    in_header = not text.startswith(");")
                    continue
                if (not text or DECL.search(text) or INST.search(text) or "$fatal" in text
                        or text.startswith("for (genvar") or not STRUCT.sub("", text).strip()
                        or re.search(r"\bbegin\s*:\s*g_", text) and text.startswith("if")):
                    continue
                out.append(f"{path.relative_to(src)}:{n}: {raw.strip()}")
    return out


def read_mutants(path):
    """Blank-line separated records of 'key: value' lines; # starts a comment line."""
    recs, cur = [], {}
    for line in path.read_text().splitlines() + [""]:
        if line.startswith("#"):
            continue
        if not line.strip():
            if cur:
                recs.append(cur)
            cur = {}
            continue
        key, _, val = line.partition(": ")
        cur[key.strip()] = val
    for r in recs:
        miss = {"id", "kind", "line", "cfg", "test", "old", "new"} - r.keys()
        if miss:
            sys.exit(f"{path}: record {r.get('id', '?')} lacks {sorted(miss)}")
    return recs


def read_tests(src, cfg, unit):
    """(bench, name, seed, plusargs): tb_top tests of the configuration in list order
    (dv/tests/tests.list, then tests_*.list by name), then
    the runs of the unit benches (dv/unit/<bench>/) that instantiate the mutant's unit."""
    runs = []
    tdir = src / "dv" / "tests"
    for lst in [tdir / "tests.list"] + sorted(tdir.glob("tests_*.list")):
        for line in lst.read_text().splitlines():
            f = line.split("#", 1)[0].split()
            if len(f) >= 3 and f[1] == cfg:
                runs.append(("top", f[0], f[2], f[3:]))
    for line in (src / "dv" / "unit" / "unit.list").read_text().splitlines():
        f = line.split("#", 1)[0].split()
        tb = src / "dv" / "unit" / f[0] / f"tb_{f[0]}.sv" if f else None
        if len(f) >= 3 and f[1] == cfg and tb.exists():
            mods = re.findall(r"^\s*(ut_\w+)\s+(?:#\s*\(|u_)", tb.read_text(), re.M)
            if any((src / "rtl" / unit / f"{m}.sv").exists() for m in mods):
                runs.append((f[0], f[0], f[2], f[3:]))
    return runs


def build(work, cfg, bench, sem, ref_obj=None, keep=False, jobs=2):
    """Verilate and compile; with ref_obj (the unmodified copy's object folder), the generated
    files that equal the reference's take its time stamps and objects, so make compiles only
    the files that the fault changed. Returns the simulator, or None on a build error."""
    obj = work / f"obj_{bench}_{cfg}"
    if bench == "top":
        top, extra = "tb_top", ["-f", "dv/dv.f"]
    else:
        top, extra = f"tb_{bench}", [f"dv/unit/{bench}/tb_{bench}.sv"]
        if (work / "dv" / "unit" / bench / "files.f").exists():
            extra = ["-f", f"dv/unit/{bench}/files.f"] + extra
    # --binary without its --build: make runs after the reuse of the reference's objects.
    flags = [f for f in VFLAGS if f != "--binary"] + ["--main", "--exe"]
    cmd = ["verilator"] + flags + ["--top-module", top, "-Mdir", str(obj), "-o", "sim",
                                   "-CFLAGS", "-O1", "-f", f"rtl/{cfg}.f", "-f",
                                   "rtl/ut_dma_chk.f"] + extra
    with sem, open(work / f"build_{bench}_{cfg}.log", "w") as fh:
        rc = subprocess.call(cmd, cwd=work, stdout=fh, stderr=subprocess.STDOUT)
        if rc == 0 and ref_obj is not None:
            reuse(obj, ref_obj)
        if rc == 0:
            fh.flush()
            rc = subprocess.call(["make", "-C", str(obj), "-f", f"V{top}.mk", "-j", str(jobs)],
                                 cwd=work, stdout=fh, stderr=subprocess.STDOUT)
    if rc != 0:
        return None
    if not keep:
        for f in obj.iterdir():
            if f.name != "sim":
                shutil.rmtree(f) if f.is_dir() else f.unlink()
    return obj / "sim"


def reuse(obj, ref_obj):
    """Give every generated file that equals the reference's the reference's time stamp, and
    copy the reference's compiled files (objects, dependency lists, precompiled headers)."""
    for f in obj.iterdir():
        r = ref_obj / f.name
        if f.is_file() and r.is_file() and f.read_bytes() == r.read_bytes():
            shutil.copystat(r, f)
    for r in ref_obj.iterdir():
        if r.is_file() and r.suffix in (".o", ".d", ".gch", ".a") and not (obj / r.name).exists():
            shutil.copy2(r, obj / r.name)


def run(work, sim, bench, name, seed, plus, sem):
    """('pass' | 'kill' | 'timeout', message) of one run, judged as run_tests.py."""
    log = work / "logs" / f"{bench}_{name}_{seed}.log"
    log.parent.mkdir(exist_ok=True)
    args = [str(sim), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
            f"+UT_SEED={seed}"] + plus + ([f"+UT_TEST={name}"] if bench == "top" else [])
    try:
        with sem, open(log, "w") as fh:
            rc = subprocess.call(args, cwd=work, stdout=fh, stderr=subprocess.STDOUT,
                                 timeout=RUN_TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "timeout", f"wall-clock time-out after {RUN_TIMEOUT_S} s"
    lines = log.read_text(errors="replace").splitlines()
    passes = [l for l in lines if l.startswith(f"RESULT: PASS {name}")]
    # The first failure event in time: a RESULT: FAIL line or an assertion of the design's
    # checkers (the bench's own $fatal after RESULT: FAIL and $stop are not events).
    events = [l.strip() for l in lines if l.startswith("RESULT: FAIL") or (
        re.search(r"Assertion failed|%Error", l) and "ut_dv_report" not in l)]
    if rc == 0 and len(passes) == 1 and not events:
        return "pass", ""
    if not events:
        return "kill", f"exit code {rc}, {len(passes)} PASS lines"
    first = re.sub(r"^\[\d+\]\s*", "", events[0])
    if first.startswith("RESULT: FAIL"):
        return "kill", ("watchdog: " if "watchdog" in first else "") + first
    return "kill", "assertion: " + first


class Reference:
    """The unmodified copy: one build per configuration, each test run once, on demand."""

    def __init__(self, src, out, bsem, ssem, jobs):
        self.src, self.work, self.bsem, self.ssem = src, out / "ref", bsem, ssem
        self.prev = out / "ref_prev"
        self.jobs = jobs  # the reference builds come first: make takes --ref-jobs
        self.lock, self.sims, self.runs = threading.Lock(), {}, {}

    def _memo(self, table, key, fn):
        with self.lock:
            if key not in table:
                table[key] = [threading.Lock(), None, False]
            ent = table[key]
        with ent[0]:
            if not ent[2]:
                ent[1], ent[2] = fn(), True
        return ent[1]

    def sim(self, cfg, bench):
        # The objects of an earlier reference build in the same folder are reused likewise.
        prev = self.prev / f"obj_{bench}_{cfg}"
        return self._memo(self.sims, (cfg, bench), lambda: build(
            self.work, cfg, bench, self.bsem, prev if prev.is_dir() else None, keep=True,
            jobs=self.jobs))

    def obj(self, cfg, bench):
        """The reference's object folder, built first (kept for the mutants' builds)."""
        if self.sim(cfg, bench) is None:
            sys.exit(f"reference build of {bench} {cfg} failed: see {self.work}")
        return self.work / f"obj_{bench}_{cfg}"

    def passes(self, cfg, bench, name, seed, plus):
        sim = self.sim(cfg, bench)
        if sim is None:
            sys.exit(f"reference build of {bench} {cfg} failed: see {self.work}")
        res = self._memo(self.runs, (cfg, bench, name, seed),
                         lambda: run(self.work, sim, bench, name, seed, plus, self.ssem))
        return res[0] == "pass"


def copy_tree(src, dst):
    if dst.exists():
        shutil.rmtree(dst)
    dst.mkdir(parents=True)
    for d in ("rtl", "dv"):
        shutil.copytree(src / d, dst / d)


def apply(work, m):
    fname, _, lno = m["line"].rpartition(":")
    path = work / fname
    text = path.read_text()
    if text.count(m["old"]) != 1:
        return f"old text found {text.count(m['old'])} times in {fname}, not once"
    at = text[:text.index(m["old"])].count("\n") + 1
    path.write_text(text.replace(m["old"], m["new"]))
    return "" if str(at) == lno else f"old text now on line {at}"


def do_mutant(m, src, out, ref, bsem, ssem, first_only=False):
    work = out / m["id"]
    copy_tree(src, work)
    note = apply(work, m)
    if note.startswith("old text found"):
        return "invalid", note, []
    notes = [note] if note else []
    unit = pathlib.Path(m["line"]).parts[1]
    tests = read_tests(src, m["cfg"], unit)
    first = [t for t in tests if t[0] == "top" and t[1] in m["test"].split()]
    if not first:
        return "invalid", f"test {m['test']} not in the list for {m['cfg']}", notes
    sims, ran = {}, 0
    rest = [] if first_only else [t for t in tests if t not in first]
    for bench, name, seed, plus in first + rest:
        if bench not in sims:
            sims[bench] = build(work, m["cfg"], bench, bsem,
                                ref.obj(m["cfg"], bench) if ref.reuse else None)
        if sims[bench] is None:
            return "invalid", f"build error (see {work.relative_to(ROOT)}/build_{bench}_" \
                f"{m['cfg']}.log)", notes
        if not ref.passes(m["cfg"], bench, name, seed, plus):
            notes.append(f"{name}/{seed} skipped (fails unmodified)")
            continue
        res, why = run(work, sims[bench], bench, name, seed, plus, ssem)
        ran += 1
        if res == "kill":
            return "killed", f"{name} seed {seed}: {why}", notes
        if res == "timeout":
            notes.append(f"{name}/{seed} {why}")
    benches = sorted(b for b in sims if b != "top")
    if first_only:
        return "survived", f"passed its first test ({ran} runs of {m['cfg']}); the other " \
            "tests were not run (--first-only)", notes
    return "survived", f"passed all {ran} runs of {m['cfg']} (tb_top" + \
        "".join(f", tb_{b}" for b in benches) + ")", notes


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--candidates", action="store_true", help="print the drawable lines")
    ap.add_argument("--list", default="dv/mutants/mutants.list")
    ap.add_argument("--only", default="", help="comma-separated mutant ids")
    ap.add_argument("--rev", default="", help="take rtl/ and dv/ from this git revision")
    ap.add_argument("--out", default="build/mutants", help="folder of the copies and logs")
    cores = len(os.sched_getaffinity(0))  # as nproc
    ap.add_argument("--builds", type=int, default=max(1, cores // 4),
                    help="builds at once (each -j 2); default: a quarter of the cores")
    ap.add_argument("--sims", type=int, default=max(1, cores // 2),
                    help="simulations at once; default: half of the cores")
    ap.add_argument("--ref-jobs", type=int, default=max(2, cores // 2),
                    help="make jobs of the reference builds (before the mutants' builds)")
    ap.add_argument("--first-only", action="store_true",
                    help="run only each mutant's first test (its test field), not the rest")
    ap.add_argument("--no-reuse", action="store_true",
                    help="build the mutants beside the reference, without reusing its objects")
    opt = ap.parse_args()
    out = ROOT / opt.out
    src = out / "src"
    if src.exists():
        shutil.rmtree(src)
    src.mkdir(parents=True)
    if opt.rev:
        arch = subprocess.run(["git", "archive", opt.rev, "rtl", "dv"], cwd=ROOT,
                              check=True, capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", str(src)], input=arch, check=True)
    else:
        for d in ("rtl", "dv"):
            shutil.copytree(ROOT / d, src / d)
    if opt.candidates:
        print("\n".join(candidates(src)))
        return 0
    muts = read_mutants(ROOT / opt.list)
    if opt.only:
        muts = [m for m in muts if m["id"] in opt.only.split(",")]
    bsem, ssem = threading.BoundedSemaphore(opt.builds), threading.BoundedSemaphore(opt.sims)
    ref = Reference(src, out, bsem, ssem, opt.ref_jobs)
    ref.reuse = not opt.no_reuse
    if ref.prev.exists():
        shutil.rmtree(ref.prev)
    if ref.work.exists():
        ref.work.rename(ref.prev)
    ref.work.mkdir(parents=True)
    copy_tree(src, ref.work)
    count = {"killed": 0, "survived": 0, "equivalent": 0, "waived": 0, "invalid": 0}
    bad = 0
    with cf.ThreadPoolExecutor(max_workers=opt.builds + opt.sims + 1) as pool:
        for cfg in sorted({m["cfg"] for m in muts}):  # reference builds first
            pool.submit(ref.sim, cfg, "top")
        futs = {pool.submit(do_mutant, m, src, out, ref, bsem, ssem, opt.first_only): m
                for m in muts}
        for fut in cf.as_completed(futs):
            m = futs[fut]
            res, why, notes = fut.result()
            if res == "survived" and m.get("equivalent"):
                res, why = "equivalent", f"{why}; equivalent: {m['equivalent']}"
            elif res == "survived" and m.get("waive"):
                res, why = "waived", f"{why}; waived: {m['waive']}"
            count[res] += 1
            bad += res in ("survived", "invalid")
            extra = f" [{'; '.join(notes)}]" if notes else ""
            print(f"{m['id']:22s} {m['kind']:9s} {m['cfg']:13s} {res.upper()}: {why}{extra}",
                  flush=True)
    waived = sum(1 for m in muts if m.get("waive"))
    if waived > 2:
        print(f"mutants: {waived} waivers in the list, at most 2 allowed")
        bad += 1
    print(f"mutants: {len(muts)} run, {count['killed']} killed, {count['survived']} survived, "
          f"{count['equivalent']} equivalent, {count['waived']} waived, "
          f"{count['invalid']} invalid")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
