#!/usr/bin/env python3
# ============================================================================
# synth_table.py : summary table of gatesyn and hold runs
# ============================================================================

import re
import sys
from pathlib import Path


def read(path):
    return path.read_text() if path.exists() else ""


def first_path(text):
    """Start, end, slack and logic levels of the first path of a report."""
    match = re.search(r"^Endpoint (\S+), slack (\S+)\nStartpoint (\S+)", text, re.M)
    if not match:
        return None
    end, slack, start = match.group(1), float(match.group(2)), match.group(3)
    body = text[match.end():].split("slack (", 1)[0]
    levels = sum(1 for line in body.splitlines() if " -> " in line)
    return start, end, slack, levels


def sta_slacks(text):
    """Slacks of an OpenSTA report in full format."""
    return [float(value) for value in
            re.findall(r"^\s*(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)", text, re.M)]


def figure(text, key):
    match = re.search(rf"^{key}\s+(\S+)", text, re.M)
    return match.group(1) if match else "-"


def main():
    root = Path(sys.argv[1])
    rows = []
    worst = []
    for top in sys.argv[2:]:
        run = root / top
        results = read(run / "results.rpt")
        if not results:
            rows.append((top, "failed") + ("-",) * 8)
            continue

        # The note times the clock less the synthesis margin, which is
        # added back so that the column compares with the others.
        log = read(run / "synth.log")
        note = re.search(r"\[FLOW-040\] (.*)", log)
        margin = re.search(r"^synth: setup margin (\d+) ps", log, re.M)
        extra = int(margin.group(1)) if margin else 0
        estimate = "-"
        if note:
            spare = re.search(r"met with (\d+) ps", note.group(1))
            miss = re.search(r"(?:missed|short) by (\d+) ps", note.group(1))
            if spare:
                estimate = str(int(spare.group(1)) + extra)
            elif miss:
                estimate = str(extra - int(miss.group(1)))

        slacks = {}
        internal = {}
        for kind, table in (("setup", slacks), ("internal", internal)):
            for report in sorted(run.glob(f"{kind}_*.rpt")):
                if report.name == "setup_ends.rpt":
                    continue
                clock = report.stem[len(kind) + 1:]
                path = first_path(read(report))
                if path:
                    table[clock] = path[2]
                    worst.append((top, f"{clock} {kind}") + path)

        # paths between clocks, timed only where an exception bounds them
        crossing = []
        for report in sorted(run.glob("crossing_*.rpt")):
            path = first_path(read(report))
            if path:
                crossing.append(path[2])
                worst.append((top, f"{report.stem[len('crossing_'):]} crossing") + path)
        crossing_hold = []
        for report in sorted(run.glob("hold_crossing_*.rpt")):
            crossing_hold.extend(sta_slacks(read(report)))

        core = slacks.get("clk")
        lane = [value for clock, value in slacks.items() if clock.startswith("lane_clk")]
        hold = figure(read(run / "hold.txt"), "whs")
        if hold not in ("-",):
            hold = f"{float(hold):.0f}"
        rows.append((
            top,
            figure(results, "cells"),
            figure(results, "area"),
            f"{core:.0f}" if core is not None else "-",
            f"{min(lane):.0f}" if lane else "-",
            f"{min(internal.values()):.0f}" if internal else "-",
            estimate,
            hold,
            f"{min(crossing):.0f}" if crossing else "-",
            f"{min(crossing_hold):.0f}" if crossing_hold else "-",
        ))

    head = ("unit", "cells", "area um2", "setup clk", "setup lane", "reg-reg",
            "estimate", "hold FF", "cross SS", "cross FF")
    widths = [max(len(str(row[i])) for row in rows + [head]) for i in range(len(head))]
    for row in [head] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    print("slacks in ps: setup at SS with ideal clocks (all paths, core and lane clocks,")
    print("register to register), setup by the layout estimate, hold at FF, and setup")
    print("and hold of the paths between clocks (cross, '-' where none is timed)")

    with open(root / "worst_paths.txt", "w") as out:
        for top, clock, start, end, slack, levels in worst:
            out.write(f"{top} {clock} slack {slack:.1f} levels {levels} from {start} to {end}\n")


if __name__ == "__main__":
    main()
