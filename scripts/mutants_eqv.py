#!/usr/bin/env python3
"""Equivalence proofs of the mutants of dv/mutants/mutants.list that have a harness.

Each folder dv/mutants/eqy/<id>/ holds the harness of mutant <id>: <id>.sby (SymbiYosys) and
the miter it reads. The mutant is applied to a copy, never to rtl/: the file of the list's
line is copied to build/mutants_eqv/<id>/mut/, the old text (exactly once) is replaced by the
new one and the module is renamed <module>_mut, so that the product's module and the mutant
stand side by side in the miter. The .sby file's [files] line mut/<module>_mut.sv is pointed
at that copy. Every task of the .sby file runs; the proof holds only when each says PASS.
Then the control: the fault of <id>/control (the id of another mutant of the same file, one
the suite kills, or 'old: ' and 'new: ' lines of a fault in that file) is put in the copy in
place of the mutant's, and every task must find a counterexample (FAIL), which shows that
the miter tells a real difference. A failed,
undecided or timed-out proof, a control that is not told apart, a tool error or a missing
file fails. Prints one line per run; exits 1 on any failure.
"""
import argparse
import json
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TIMEOUT_S = 3600


def read_mutants(path):
    """Blank-line separated records of 'key: value' lines; # starts a comment line."""
    recs, cur = {}, {}
    for line in path.read_text().splitlines() + [""]:
        if line.startswith("#"):
            continue
        if not line.strip():
            if cur:
                recs[cur["id"]] = cur
            cur = {}
            continue
        key, _, val = line.partition(": ")
        cur[key.strip()] = val
    return recs


def write_copy(m, out):
    """The mutant's file with its fault, module renamed; (path, None) or (None, reason)."""
    fname = m["line"].rpartition(":")[0]
    src = ROOT / fname
    if not src.exists():
        return None, f"{fname} not found"
    text = src.read_text()
    if text.count(m["old"]) != 1:
        return None, f"old text of {m['id']} found {text.count(m['old'])} times in {fname}"
    mod = src.stem
    text = text.replace(m["old"], m["new"])
    head = re.compile(rf"^module {mod}\b", re.M)
    if len(head.findall(text)) != 1:
        return None, f"module {mod} not declared once in {fname}"
    text = head.sub(f"module {mod}_mut", text)
    dst = out / "mut" / f"{mod}_mut.sv"
    dst.parent.mkdir(parents=True, exist_ok=True)
    dst.write_text(text)
    return dst, None


def read_control(path, muts, m):
    """The control fault: the id of another mutant of the same file, or 'old: ' and 'new: '
    lines of a fault in the mutant's file. (record, name) or (None, reason)."""
    if not path.exists():
        return None, f"no {path.name} file"
    text = path.read_text()
    fname = m["line"].rpartition(":")[0]
    lines = dict(l.split(": ", 1) for l in text.splitlines() if l.startswith(("old: ", "new: ")))
    if "old" in lines and "new" in lines:
        return {"id": "control", "line": m["line"], "old": lines["old"], "new": lines["new"]}, \
            "the fault of " + path.name
    cid = text.split()[0] if text.split() else ""
    if cid in muts and muts[cid]["line"].rpartition(":")[0] == fname:
        return muts[cid], cid
    return None, f"{path.name} names no fault of {fname}"


def run_sby(template, copy, work, name):
    """{task: status word} of every task of the .sby file, run on the copy."""
    text = template.read_text()
    line = f"mut/{copy.name}"
    if not re.search(rf"^{re.escape(line)}$", text, re.M):
        return None, f"{template.name} has no [files] line {line}"
    sby = work / f"{name}.sby"
    sby.parent.mkdir(parents=True, exist_ok=True)
    sby.write_text(re.sub(rf"^{re.escape(line)}$", str(copy), text, flags=re.M))
    info = subprocess.run(["sby", "--dumptaskinfo", str(sby)], cwd=ROOT, capture_output=True,
                          text=True)
    if info.returncode != 0:
        return None, f"sby --dumptaskinfo failed on {sby.name}"
    tasks = list(json.loads(info.stdout).keys()) or [""]
    res = {}
    for task in tasks:
        tdir = work / (f"{name}_{task}" if task else name)
        cmd = ["sby", "-f", "-d", str(tdir), str(sby)] + ([task] if task else [])
        try:
            subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            res[task or name] = "TIMEOUT"
            continue
        status = tdir / "status"
        res[task or name] = status.read_text().split()[0] if status.exists() else "ERROR"
    return res, None


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--only", default="", help="comma-separated mutant ids")
    ap.add_argument("--out", default="build/mutants_eqv")
    ap.add_argument("--no-control", action="store_true", help="skip the control runs")
    opt = ap.parse_args()
    if shutil.which("sby") is None:
        print("mutants_eqv: sby not found on PATH")
        return 1
    muts = read_mutants(ROOT / "dv/mutants/mutants.list")
    dirs = sorted(p for p in (ROOT / "dv/mutants/eqy").iterdir() if p.is_dir())
    if opt.only:
        dirs = [d for d in dirs if d.name in opt.only.split(",")]
    if not dirs:
        print("mutants_eqv: no harness selected")
        return 1
    bad = 0
    for d in dirs:
        mid = d.name
        out = ROOT / opt.out / mid
        if out.exists():
            shutil.rmtree(out)
        template = d / f"{mid}.sby"
        if mid not in muts or not template.exists():
            print(f"{mid:22s} ERROR: no list record or no {template.name}")
            bad += 1
            continue
        copy, why = write_copy(muts[mid], out)
        res = None
        if copy is not None:
            res, why = run_sby(template, copy, out / "proof", mid)
        ok = res is not None and all(v == "PASS" for v in res.values())
        print(f"{mid:22s} proof {'PASS' if ok else 'FAIL'}: "
              + (", ".join(f"{t} {v}" for t, v in res.items()) if res else why), flush=True)
        bad += not ok
        if opt.no_control:
            print(f"{mid:22s} control NOT RUN (--no-control)")
            continue
        ctl, cid = read_control(d / "control", muts, muts[mid])
        if ctl is None:
            print(f"{mid:22s} control FAIL: {cid}")
            bad += 1
            continue
        ccopy, why = write_copy(ctl, out / "control")
        cres = None
        if ccopy is not None:
            cres, why = run_sby(template, ccopy, out / "control" / "proof", mid)
        cok = cres is not None and all(v == "FAIL" for v in cres.values())
        print(f"{mid:22s} control ({cid}) {'told apart' if cok else 'FAIL'}: "
              + (", ".join(f"{t} {v}" for t, v in cres.items()) if cres else why), flush=True)
        bad += not cok
    print(f"mutants_eqv: {len(dirs)} harnesses, {'all proved' if not bad else f'{bad} failures'}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
