#!/usr/bin/env python3
# ============================================================================
# signoff_table.py : layout figures of each routed netlist
# ============================================================================
"""Print the layout figures of each run and check them against sign-off.

usage: signoff_table.py WORK_DIR TOP:VARIANT...

Exit 1 if a report, section or figure is missing or unparsed, and 2 if
every figure was read but one misses sign-off.
"""

import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    return path.read_text(errors="replace")


# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

def signoff_figures(reports):
    text = read_text(reports / "6_signoff.rpt")
    figures = {}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("setup_wns", "setup_tns", "hold_wns", "hold_tns"):
            if len(words) != 3:
                raise Missing(f"unparsed line '{line}' in 6_signoff.rpt")
            figures[(words[0], words[1])] = float(words[2])
        elif words[0] == "die_um":
            figures["die_um"] = (float(words[1]), float(words[2]))
        elif len(words) == 2:
            figures[words[0]] = float(words[1])
        else:
            raise Missing(f"unparsed line '{line}' in 6_signoff.rpt")
    needed = ["cells", "macros", "cell_area_um2", "macro_area_um2",
              "core_area_um2", "die_um", "utilization_pct", "signal_nets",
              "routed_nets"]
    needed += [(kind, corner) for corner in CORNERS
               for kind in ("setup_wns", "setup_tns", "hold_wns", "hold_tns")]
    for key in needed:
        if key not in figures:
            raise Missing(f"no figure {key} in 6_signoff.rpt")
    return figures


def router_violations(reports):
    # The router lists one violation per 'violation type' entry.
    text = read_text(reports / "5_route_drc.rpt")
    return len(re.findall(r"^\s*violation type", text, re.MULTILINE))


def stage_times(logs):
    times = {}
    for log in sorted(logs.glob("[0-9]_*.log")):
        match = re.search(r"Elapsed time: ([0-9:.]+)", log.read_text(errors="replace"))
        if not match:
            continue
        seconds = 0.0
        for part in match.group(1).split(":"):
            seconds = seconds * 60 + float(part)
        times[log.stem] = seconds
    if not times:
        raise Missing(f"no stage times in {logs}")
    wall = read_text(logs / "wall.txt").split()
    if len(wall) < 4 or wall[0] != "wall_s" or wall[2] != "status":
        raise Missing(f"unparsed {logs / 'wall.txt'}")
    return times, int(wall[1]), int(wall[3])


# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

def port_bits(netlist, top):
    """Bit names of the ports of the top module of a netlist."""
    text = read_text(netlist)
    match = re.search(r"module\s+" + re.escape(top) + r"\b(.*?)endmodule", text, re.S)
    if not match:
        raise Missing(f"no module {top} in {netlist}")
    bits = {"input": set(), "output": set()}
    for kind, low_high, names in re.findall(
            r"^\s*(input|output)\s*(\[[0-9]+:[0-9]+\])?\s*([^;]+);", match.group(1), re.M):
        for name in names.split(","):
            name = name.strip().lstrip("\\")
            if low_high:
                high, low = (int(v) for v in low_high[1:-1].split(":"))
                for index in range(min(low, high), max(low, high) + 1):
                    bits[kind].add(f"{name}[{index}]")
            else:
                bits[kind].add(name)
    if not bits["input"] or not bits["output"]:
        raise Missing(f"no ports read from {netlist}")
    return bits


def sdc_ports(text):
    return set(re.findall(r"get_ports \{([^}]+)\}", text))


def port_delay_gaps(sdc, netlist, top):
    """Ports without both a minimum and a maximum delay."""
    text = read_text(sdc)
    bits = port_bits(netlist, top)
    joined = re.sub(r"\\\n", " ", text)
    delays = {}
    excluded = set()
    for line in joined.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("set_input_delay", "set_output_delay"):
            for bound in ("-min", "-max"):
                if bound in words:
                    for port in sdc_ports(line):
                        delays.setdefault((words[0], port), set()).add(bound)
        elif words[0] == "create_clock":
            excluded |= sdc_ports(line)
        elif words[0] == "set_false_path" and "-from" in words and "-to" not in words:
            excluded |= sdc_ports(line)
    gaps = []
    for kind, command in (("input", "set_input_delay"), ("output", "set_output_delay")):
        for port in sorted(bits[kind] - excluded):
            if delays.get((command, port), set()) != {"-min", "-max"}:
                gaps.append(port)
    return gaps, len(bits["input"] | bits["output"]), len(excluded)


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

def run(work, top, variant):
    reports = work / "reports" / PLATFORM / top / variant
    results = work / "results" / PLATFORM / top / variant
    logs = work / "logs" / PLATFORM / top / variant

    times, wall, status = stage_times(logs)
    if status != 0:
        raise Missing(f"flow of {top}:{variant} ended with status {status}")
    figures = signoff_figures(reports)
    violations = router_violations(reports)
    gaps, ports, untimed = port_delay_gaps(results / "6_final.sdc", results / "6_final.v", top)

    misses = []
    print(f"{top} ({variant})")
    print(f"  {'cells':<28}{int(figures['cells']):>12}")
    print(f"  {'macros':<28}{int(figures['macros']):>12}")
    print(f"  {'cell area (um2)':<28}{figures['cell_area_um2']:>12.1f}")
    print(f"  {'macro area (um2)':<28}{figures['macro_area_um2']:>12.1f}")
    print(f"  {'core area (um2)':<28}{figures['core_area_um2']:>12.1f}")
    print(f"  {'die (um)':<28}{figures['die_um'][0]:>7.2f} x {figures['die_um'][1]:.2f}")
    print(f"  {'utilization (%)':<28}{figures['utilization_pct']:>12.1f}")
    routed = f"{int(figures['routed_nets'])} of {int(figures['signal_nets'])}"
    print(f"  {'routed signal nets':<28}{routed:>12}")
    print(f"  {'router DRC violations':<28}{violations:>12}")
    print(f"  {'ports with min and max':<28}{ports - untimed - len(gaps):>12} of {ports - untimed}"
          f" ({untimed} clock or false-path inputs)")
    for corner in CORNERS:
        print(f"  {corner + ' setup WNS / TNS (ps)':<28}{figures[('setup_wns', corner)]:>12.1f}"
              f" / {figures[('setup_tns', corner)]:.1f}")
        print(f"  {corner + ' hold WNS / TNS (ps)':<28}{figures[('hold_wns', corner)]:>12.1f}"
              f" / {figures[('hold_tns', corner)]:.1f}")
        if figures[("setup_wns", corner)] < 0:
            misses.append(f"setup at {corner}")
        if figures[("hold_wns", corner)] < 0:
            misses.append(f"hold at {corner}")
    print(f"  {'flow wall time (s)':<28}{wall:>12}")
    for stage, seconds in times.items():
        print(f"    {stage:<26}{seconds:>12.0f}")

    if figures["routed_nets"] != figures["signal_nets"]:
        misses.append("unrouted nets")
    if violations:
        misses.append("router DRC violations")
    if gaps:
        misses.append(f"{len(gaps)} ports without min and max delay, such as {gaps[0]}")
    return misses


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 1
    work = Path(argv[1])
    missing = False
    failed = False
    for job in argv[2:]:
        top, _, variant = job.partition(":")
        try:
            misses = run(work, top, variant or "base")
        except (Missing, ValueError) as error:
            print(f"{job}: FAIL, {error}")
            missing = True
            continue
        if misses:
            print(f"  result: FAIL ({', '.join(misses)})")
            failed = True
        else:
            print("  result: PASS")
    return 1 if missing else 2 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
