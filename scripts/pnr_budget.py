#!/usr/bin/env python3
"""Write the port budget table of the unit layouts (syn/link-bringup/port_budgets.tcl).

Reads the boundary times that syn/budget.tcl wrote (OpenSTA on the synthesized and sized
link-bringup top level with the layout units kept as hierarchy, slow corner, ideal clocks,
a reserve on every arc between units, recovery and removal checks on) and applies the rule
of the synthesis page. For each pin bit on a net between two units (or between a unit and
the top level's own logic, such as a reset synchronizer), A is its latest arrival and R its
earliest required time on its own side of the boundary (an output: at its driver, against
the loads outside the unit less the reserve; an input: at the unit's loads, the reserve in
the arrival; at a reset flop the required time is that of its recovery check), and
D = A + T - R the longest path through it (T the period of its clock: pclk for the APB
names of the SDC, clk for the others). The pin's time is

  t = A * T / D + L

so that every segment of the worst path through the pin (a unit's flop to its output, an
input to an output, an input to a flop, the reserve between units) is stretched by the
same factor T / D, and L (--latency) is the clock insertion delay that a unit's flops have
behind its clock pin, the same in every unit (a unit output is launched L after the clock
edge at its pin, a unit input captured L after it). A unit's input has the input delay t,
its output the output delay T - t: the two sides of a boundary add up to one period less
the reserve. A pin on a path longer than the period (D > T) gets the same formula, which
then shrinks its segments; those pins are listed. A pin on a top-level port takes the top
level's port delay (io_fraction of the SDC, the block's environment); a pin with no load or
no driver across the boundary, or one the timer leaves without a time (no timed path across
the boundary) takes it too and is counted as such. A unit's reset input (rst_n, presetn) is
budgeted like any other input, from the reset synchronizer of ut_dma_top that drives it.

Fails (exit 1) on a missing or unparsed input, a unit with no pin, or a unit reset input on
a net from another block that the timer leaves without a time (no recovery check reached
it). --comb-out writes the unit outputs on paths between units that are not driven straight
from a flop (class comb or thru, see syn/budget.tcl) and the unit ports on paths longer than
the period.
"""
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent


def fail(msg):
    print(f"pnr_budget: {msg}", file=sys.stderr)
    sys.exit(1)


def sdc_value(sdc_text, name):
    m = re.search(rf"^set {name}\s+([0-9.]+)\s*$", sdc_text, re.M)
    if not m:
        fail(f"no 'set {name}' in the SDC")
    return float(m.group(1))


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("times", help="boundary times written by syn/budget.tcl")
    ap.add_argument("--sdc", default=str(ROOT / "syn" / "ut_dma_top.sdc"))
    ap.add_argument("--block", action="append", default=[], metavar="PATH=UNIT",
                    help="instance path (with /) and the unit name of its layout")
    ap.add_argument("--revision", default="unknown", help="revision named in the header")
    ap.add_argument("--latency", type=float, required=True,
                    help="clock insertion delay of a unit's flops (ps), L of the rule")
    ap.add_argument("--out", required=True)
    ap.add_argument("--comb-out", help="list of combinational unit outputs between units")
    args = ap.parse_args()

    sdc = pathlib.Path(args.sdc).read_text()
    clk_period = sdc_value(sdc, "clk_period")
    apb_period = sdc_value(sdc, "apb_period")
    io_fraction = sdc_value(sdc, "io_fraction")
    apb_names = re.search(r"^set apb_names \{([^}]*)\}", sdc, re.M)
    if not apb_names:
        fail("no 'set apb_names' in the SDC")
    apb_names = set(apb_names.group(1).split())

    units = {}
    for b in args.block:
        if "=" not in b:
            fail(f"--block {b}: not PATH=UNIT")
        path, unit = b.split("=", 1)
        units[path] = unit
    if not units:
        fail("no --block given")

    # Reset inputs of the units: each is driven by a reset synchronizer of ut_dma_top and
    # must carry a time (its recovery check) like a data input.
    reset_names = {"rst_n", "presetn"}
    lines = pathlib.Path(args.times).read_text().splitlines()
    if not lines:
        fail(f"{args.times} is empty")
    parsed = []
    for n, line in enumerate(lines, 1):
        f = line.split()
        if len(f) != 8 or f[2] not in ("in", "out"):
            fail(f"{args.times}:{n}: unparsed line: {line!r}")
        path, port, d, kind, arr, req, drv, cls = f
        if kind not in ("net", "top_in", "top_out", "const", "open", "feed"):
            fail(f"{args.times}:{n}: unknown kind {kind}")
        if path not in units:
            continue
        base = re.sub(r"\[.*", "", port)
        if kind == "net" and (arr == "-" or req == "-"):
            kind = "untimed"
            if base in reset_names:
                fail(f"{args.times}:{n}: reset input {port} of {path} without a time "
                     f"(arrival {arr}, required {req}): no recovery check reached it")
        if kind == "feed":
            fail(f"{args.times}:{n}: pass-through pin {port} of {path}: not handled")
        parsed.append((path, port, d, kind, arr, req, cls))
    seen = {p for p, *_ in parsed}
    for path, unit in units.items():
        if path not in seen:
            fail(f"unit {unit} ({path}): no pin in {args.times}")

    def period_of(port):
        return apb_period if re.sub(r"\[.*", "", port) in apb_names else clk_period

    latency = args.latency
    longest = max((float(a) + period_of(port) - float(r), path, port) for path, port, d,
                  kind, a, r, _ in parsed if kind == "net" and period_of(port) == clk_period)
    over = sorted({(units[path], re.sub(r"\[.*", "", port), d) for path, port, d, kind, a, r, _
                   in parsed if kind == "net" and float(a) - float(r) > 0})
    if over:
        print(f"pnr_budget: longest path between units {longest[0]:.1f} ps (through "
              f"{units[longest[1]]} {longest[2]}) is over the period; {len(over)} unit ports "
              f"on such paths", file=sys.stderr)

    rows = {u: [] for u in units.values()}
    comb_out = []
    for path, port, d, kind, arr, req, cls in parsed:
        base = re.sub(r"\[.*", "", port)
        T = period_of(port)
        unit = units[path]
        if kind == "net":
            a, r = float(arr), float(req)
            t = (a * T / (a + T - r) + latency) / T
            if d == "out" and cls in ("comb", "thru"):
                comb_out.append((unit, base, cls))
        elif kind == "top_in":
            t = io_fraction
        elif kind == "top_out":
            t = 1.0 - io_fraction
        else:
            t = io_fraction if d == "in" else 1.0 - io_fraction
        rows[unit].append([port, d, kind, t])

    # A unit of several instances gets, per port bit, the tighter budget over them: the
    # latest input time (largest t) and the earliest output time (smallest t); a bit that
    # is a net between units in one instance keeps that budget over a constant or open pin.
    for unit, unit_rows in rows.items():
        merged = {}
        for port, d, kind, t in unit_rows:
            key = (port, d)
            if key not in merged:
                merged[key] = [port, d, kind, t]
                continue
            m = merged[key]
            if (kind == "net") != (m[2] == "net"):
                if kind == "net":
                    merged[key] = [port, d, kind, t]
                continue
            m[3] = max(m[3], t) if d == "in" else min(m[3], t)
        rows[unit] = list(merged.values())
    shared = sorted({u for u in units.values() if list(units.values()).count(u) > 1})
    for unit in shared:
        paths = sorted(p for p, u in units.items() if u == unit)
        print(f"pnr_budget: {unit}: budgets of {', '.join(paths)} merged (tighter of each)")

    out = []
    out.append("# Generated by scripts/pnr_budget.py (make pnr-budgets): do not edit.")
    out.append(f"# Port budgets of the link-bringup unit layouts, from the synthesized and sized top")
    out.append(f"# level of revision {args.revision} (syn/budget.tcl). Each entry: port bit, then its")
    out.append("# time t as a fraction of its clock's period (input delay t, output delay 1 - t).")
    out.append(f"# Longest path between units after sizing, reserves included: {longest[0]:.1f} ps")
    out.append(f"# (through {longest[1]} {longest[2]}); clock latency allowance {latency:.0f} ps.")
    out.append("set port_budgets [dict create]")
    for unit, unit_rows in sorted(rows.items()):
        if not unit_rows:
            fail(f"unit {unit}: no pin in {args.times}")
        out.append(f"dict set port_budgets {unit} [dict create \\")
        for port, d, kind, t in sorted(unit_rows, key=lambda r: r[0]):
            out.append(f"  {{{port}}} {t:.4f} \\")
        out.append("]")
        kinds = {}
        for r in unit_rows:
            kinds[r[2]] = kinds.get(r[2], 0) + 1
        summary = ", ".join(f"{k} {v}" for k, v in sorted(kinds.items()))
        print(f"pnr_budget: {unit}: {len(unit_rows)} pin bits ({summary})")
    pathlib.Path(args.out).write_text("\n".join(out) + "\n")
    print(f"pnr_budget: longest path between units {longest[0]:.1f} ps, {len(over)} unit "
          f"ports on paths over the period")
    print(f"pnr_budget: wrote {args.out}")
    if args.comb_out:
        bits = {}
        for key in comb_out:
            bits[key] = bits.get(key, 0) + 1
        text = ["# unit port class bits: unit outputs on paths between units that are not",
                "# driven straight from a flop (comb: logic after the unit's flops; thru: a",
                "# path from a unit input), from scripts/pnr_budget.py"]
        text += [f"{u} {p} {c} {n}" for (u, p, c), n in sorted(bits.items())]
        text += ["# unit port direction: on a path between units over the period"]
        text += [f"over {u} {p} {d}" for u, p, d in over]
        pathlib.Path(args.comb_out).write_text("\n".join(text) + "\n")


if __name__ == "__main__":
    main()
