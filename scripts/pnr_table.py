#!/usr/bin/env python3
"""Read the layout reports of the link-bringup units into the tables of the synthesis page.

For each unit named (default: every unit of SYN_LAYOUT in syn/syn.mk), from its run folder
build/syn/link-bringup-<unit>/ (make pnr UNIT=<unit>):
  reports/asap7/<unit>/base/syn_route.rpt   cells, area, slack at WC and BC (setup, hold,
                                            recovery and removal), the constraint checks,
                                            router DRC count, routed or not
  reports/asap7/<unit>/base/synth_stat.txt  cells after synthesis
  logs/asap7/<unit>/base/[2-6]_*.log        run time (floorplan to the end of the flow)
                                            and the peak memory of its largest step
  revision.txt                              the revision that make pnr recorded
Prints three RST tables (results, setup and hold slack, recovery and removal slack). A
missing file, a missing section of a report or an unparsed line makes it fail (exit 1),
after naming each one; a unit is never listed with a figure it does not have. A unit with a
negative slack, a DRC violation, an unrouted net or a failed constraint check is named as
having violations (exit 1).
"""
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
SCENES = [("WC", "setup"), ("BC", "setup"), ("WC", "hold"), ("BC", "hold")]
ASYNC = [("WC", "recovery"), ("BC", "recovery"), ("WC", "removal"), ("BC", "removal")]


def layout_units():
    text = (ROOT / "syn" / "syn.mk").read_text()
    m = re.search(r"^SYN_LAYOUT := (.*?)(?<!\\)\n", text, re.M | re.S)
    if not m:
        raise SystemExit("pnr_table: no SYN_LAYOUT in syn/syn.mk")
    words = m.group(1).replace("\\\n", " ").split()
    return [w.split(":")[0] for w in words]


def read_unit(build, unit, problems):
    run = build / f"link-bringup-{unit}"
    rpt = run / "reports" / "asap7" / unit / "base" / "syn_route.rpt"
    stat = run / "reports" / "asap7" / unit / "base" / "synth_stat.txt"
    logs = run / "logs" / "asap7" / unit / "base"
    rev = run / "revision.txt"
    row = {"unit": unit}
    for path in (rpt, stat, rev):
        if not path.is_file():
            problems.append(f"{unit}: missing {path}")
    if problems and any(p.startswith(f"{unit}:") for p in problems):
        return None

    text = rpt.read_text()
    m = re.search(r"^cells (\d+) \(standard cells (\d+), macros (\d+)\), area ([0-9.]+) um2",
                  text, re.M)
    if not m:
        problems.append(f"{unit}: no cells line in {rpt}")
        return None
    row["cells"], row["macros"], row["area"] = int(m.group(1)), int(m.group(3)), \
        float(m.group(4))
    for scene, kind in SCENES:
        m = re.search(rf"^{scene} {kind}: worst slack (-?[0-9.]+) ps, total negative slack "
                      rf"(-?[0-9.]+) ps, (\d+) failing endpoints", text, re.M)
        if not m:
            problems.append(f"{unit}: no '{scene} {kind}' line in {rpt}")
            return None
        row[(scene, kind)] = (float(m.group(1)), float(m.group(2)), int(m.group(3)))
    for scene, kind in ASYNC:
        m = re.search(rf"^{scene} {kind}: worst slack (-?[0-9.]+) ps, total negative slack "
                      rf"(-?[0-9.]+) ps, (\d+) failing endpoints, (\d+) timed endpoints",
                      text, re.M)
        if m:
            row[(scene, kind)] = (float(m.group(1)), float(m.group(2)), int(m.group(3)),
                                  int(m.group(4)))
        elif re.search(rf"^{scene} {kind}: no constrained path$", text, re.M):
            row[(scene, kind)] = None
        else:
            problems.append(f"{unit}: no '{scene} {kind}' line in {rpt}")
            return None
    checks = re.findall(r"^(pass|FAIL): ", text, re.M)
    if not checks:
        problems.append(f"{unit}: no constraint check line in {rpt}")
        return None
    row["checks_failed"] = checks.count("FAIL")
    m = re.search(r"^router DRC violations: (\d+)$", text, re.M)
    if not m:
        problems.append(f"{unit}: no router DRC count in {rpt}")
        return None
    row["drc"] = int(m.group(1))
    m = re.search(r"^all nets routed: (yes|no)$", text, re.M)
    if not m:
        problems.append(f"{unit}: no routed line in {rpt}")
        return None
    row["routed"] = m.group(1)

    m = re.search(r"^\s+(\d+)\s+\S+ cells$", stat.read_text(), re.M)
    if not m:
        problems.append(f"{unit}: no cell count in {stat}")
        return None
    row["synth_cells"] = int(m.group(1))

    seconds = 0
    peak_kb = 0
    steps = sorted(p for p in logs.glob("[2-6]_*.log"))
    if not steps:
        problems.append(f"{unit}: no layout step logs in {logs}")
        return None
    for log in steps:
        found = False
        for line in log.read_text(errors="replace").splitlines():
            m = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*"
                         r"Peak memory: (\d+)KB", line)
            if m:
                h, mi, s = int(m.group(1) or 0), int(m.group(2)), float(m.group(3))
                seconds += h * 3600 + mi * 60 + s
                peak_kb = max(peak_kb, int(m.group(4)))
                found = True
        if not found:
            problems.append(f"{unit}: no elapsed time in {log}")
            return None
    row["minutes"] = round(seconds / 60)
    row["peak_gb"] = peak_kb / 1024 / 1024
    row["revision"] = rev.read_text().strip()
    if not row["revision"]:
        problems.append(f"{unit}: empty {rev}")
        return None
    return row


def table(header, rows):
    widths = [max(len(h), *(len(r[i]) for r in rows)) for i, h in enumerate(header)]
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for r in rows:
        out.append("  ".join(c.ljust(w) for c, w in zip(r, widths)).rstrip())
    out.append(rule)
    return "\n".join(out)


def slack(v):
    worst, tns = v[0], v[1]
    return f"{worst:+,.1f} / {tns:,.1f}"


def async_slack(v):
    if v is None:
        return "none"
    return f"{v[0]:+,.1f} / {v[1]:,.1f} ({v[3]:,})"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("units", nargs="*", help="units (default: all of SYN_LAYOUT)")
    ap.add_argument("--build", default=str(ROOT / "build" / "syn"))
    args = ap.parse_args()
    units = args.units or layout_units()
    problems = []
    rows = [r for r in (read_unit(pathlib.Path(args.build), u, problems) for u in units) if r]

    res = [[f"``{r['unit']}``", f"{r['synth_cells']:,}", f"{r['cells']:,}",
            f"{r['area']:,.1f}", str(r["drc"]), r["routed"], f"{r['minutes']} min",
            f"{r['peak_gb']:.1f} GB", f"``{r['revision']}``"] for r in rows]
    sl = [[f"``{r['unit']}``"] + [slack(r[s]) for s in SCENES] for r in rows]
    asl = [[f"``{r['unit']}``"] + [async_slack(r[s]) for s in ASYNC] for r in rows]
    if rows:
        print(table(["Unit", "Cells (synth)", "Cells (layout)", "Area (um2)", "DRC",
                     "Routed", "Run time", "Memory", "Revision"], res))
        print()
        print(table(["Unit", "WC setup", "BC setup", "WC hold", "BC hold"], sl))
        print()
        print(table(["Unit", "WC recovery", "BC recovery", "WC removal", "BC removal"], asl))
    failing = [r["unit"] for r in rows if r["drc"] or r["routed"] != "yes" or
               r["checks_failed"] or any(r[s][0] < 0 for s in SCENES) or
               any(r[s] is not None and r[s][0] < 0 for s in ASYNC)]
    for p in problems:
        print(f"pnr_table: {p}", file=sys.stderr)
    for u in failing:
        print(f"pnr_table: {u}: layout has violations", file=sys.stderr)
    sys.exit(1 if problems or failing else 0)


if __name__ == "__main__":
    main()
