#!/usr/bin/env python3
"""Check a finished layout: routing, router DRC, macros, slack at both corners and their
libraries, untimed endpoints, port delays, clocks, their periods and uncertainties, and the
constraint commands in force."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
EQUIVALENCE = ("pass", "fail", "not-run")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
# Only the fastest WRCK divide is timed
WRCK_DIVIDE = 2
# Library of each corner: the slow process corner at WC, the fast one at BC
CORNER_PROCESS = {"WC": "_SS_", "BC": "_FF_"}
STDCELL_LIBRARY = re.compile(r"^asap7sc7p5t_")
# Commands that may stand in the constraints in force at the end of the flow.
# Anything else, a timing exception, derate, latency or case analysis among
# them, fails the layout.
CONSTRAINT_COMMANDS = {
    "current_design", "create_clock", "create_generated_clock", "set_clock_uncertainty",
    "set_propagated_clock", "set_input_delay", "set_output_delay", "set_driving_cell",
    "set_input_transition", "set_load",
}


def metric(metrics, name, faults):
    """A metric of the flow, as a finite number; a fault when it is absent or no number."""
    if name not in metrics:
        faults.append(f"metric {name} is missing")
        return None
    value = metrics[name]
    try:
        number = float(value)
    except (TypeError, ValueError):
        number = math.nan
    if isinstance(value, bool) or not math.isfinite(number):
        faults.append(f"metric {name} is no number ({value!r})")
        return None
    return number


def check_metrics(logs, faults, figures):
    try:
        finish = json.loads((logs / "6_report.json").read_text())
        route = json.loads((logs / "5_2_route.json").read_text())
    except (OSError, ValueError) as error:
        faults.append(f"no readable metrics: {error}")
        return

    # Slack over all corners
    for name in ("finish__timing__setup__ws", "finish__timing__hold__ws"):
        value = metric(finish, name, faults)
        if value is not None:
            print(f"{name} = {value} ps")
            if value < 0:
                faults.append(f"{name} is negative ({value} ps)")
    for name in ("finish__timing__setup__tns", "finish__timing__hold__tns",
                 "finish__timing__drv__setup_violation_count",
                 "finish__timing__drv__hold_violation_count"):
        value = metric(finish, name, faults)
        if value is not None and value != 0:
            faults.append(f"{name} is {value}")

    # Router DRC, counted and not counted
    value = metric(route, "detailedroute__route__drc_errors", faults)
    if value is not None:
        print(f"detailedroute__route__drc_errors = {value:.0f}")
        figures["drc"] = int(value)
        if value != 0:
            faults.append(f"{value:.0f} router DRC violations")
    value = metric(route, "detailedroute__route__drc_errors_not_counted", faults)
    if value is not None and value != 0:
        faults.append(f"{value:.0f} router DRC violations not counted in the total")

    # Size of the layout
    for key, name in (("cells", "finish__design__instance__count__stdcell"),
                      ("area", "finish__design__instance__area__stdcell"),
                      ("utilization", "finish__design__instance__utilization"),
                      ("macros", "finish__design__instance__count__macros"),
                      ("die", "finish__design__die__area")):
        value = metric(finish, name, faults)
        if value is not None:
            print(f"{name} = {value}")
            figures[key] = value


def check_drc_report(reports, faults):
    """The router's violation report is written at the end of detailed routing and
    stays empty when no violation is left."""
    path = reports / "5_route_drc.rpt"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    lines = [line for line in path.read_text(errors="replace").splitlines() if line.strip()]
    print(f"router violation report: {len(lines)} lines")
    if lines:
        faults.append(f"{path.name} is not empty ({len(lines)} lines), first {lines[0].strip()!r}")


def finish_sections(text):
    """Split the finish report into its sections, by title."""
    sections = {}
    parts = re.split(r"^=+\n(.*)\n-+\n", text, flags=re.M)
    for index in range(1, len(parts) - 1, 2):
        sections[parts[index].strip()] = parts[index + 1]
    return sections


def check_finish_paths(path, found, faults):
    """The report_checks sections of the finish report must hold paths of the
    known corners, and their worst slack must be that of the corner report."""
    sections = finish_sections(path.read_text(errors="replace"))
    for delay, check in (("max", "setup"), ("min", "hold")):
        title = f"finish report_checks -path_delay {delay}"
        if title not in sections:
            faults.append(f"no section '{title}' in {path.name}")
            continue
        body = sections[title]
        corners = re.findall(r"^Corner: (\S+)\s*$", body, re.M)
        slacks = re.findall(r"^\s*(\S+)\s+slack \((?:MET|VIOLATED)\)\s*$", body, re.M)
        if not corners or len(corners) != len(slacks):
            faults.append(f"'{title}' in {path.name} has {len(corners)} corner lines "
                          f"for {len(slacks)} slack lines")
            continue
        unknown = sorted(set(corners) - set(CORNERS))
        if unknown:
            faults.append(f"'{title}' in {path.name} names unknown corners {unknown}")
        try:
            worst = min(float(slack) for slack in slacks)
        except ValueError:
            faults.append(f"unparsed slack in '{title}' of {path.name}: {slacks}")
            continue
        expected = [found[(corner, check)] for corner in CORNERS if (corner, check) in found]
        print(f"report_checks -path_delay {delay}: {len(slacks)} paths at corners "
              f"{' '.join(sorted(set(corners)))}, worst slack {worst:.2f} ps")
        if len(expected) == len(CORNERS) and abs(worst - min(expected)) > 0.015:
            faults.append(f"worst {check} slack of {path.name} ({worst:.2f} ps) is not the "
                          f"worst of the corners ({min(expected):.2f} ps)")


def check_corners(reports, faults, figures):
    # Worst slack of each corner, from syn/report_final.tcl
    path = reports / "6_corner_slack.rpt"
    found = {}
    if not path.exists():
        faults.append(f"{path} is missing")
    else:
        for line in path.read_text(errors="replace").splitlines():
            match = re.match(rf"^(\w+) (setup|hold): (?:.*\s)?({NUMBER})\s*$", line)
            if match:
                key = (match.group(1), match.group(2))
                if key in found:
                    faults.append(f"{path.name} gives the {key[1]} slack of {key[0]} twice")
                found[key] = min(float(match.group(3)), found.get(key, math.inf))
            elif line.strip():
                faults.append(f"unparsed line in {path.name}: {line.strip()}")
        unknown = sorted({corner for corner, _ in found} - set(CORNERS))
        if unknown:
            faults.append(f"{path.name} gives slacks of unknown corners {unknown}")
        for corner in CORNERS:
            for check in ("setup", "hold"):
                if (corner, check) not in found:
                    faults.append(f"no worst {check} slack for corner {corner}")
                    continue
                value = found[(corner, check)]
                print(f"worst {check} slack {corner} = {value:.1f} ps")
                if value < 0:
                    faults.append(f"worst {check} slack at {corner} is negative ({value:.1f} ps)")
        figures["setup_wc"] = found.get(("WC", "setup"))
        figures["hold_bc"] = found.get(("BC", "hold"))

    # Timing paths of the finish report
    path = reports / "6_finish.rpt"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    text = path.read_text(errors="replace")
    for corner in CORNERS:
        if f"Corner: {corner}" not in text:
            faults.append(f"no timing report for corner {corner} in {path.name}")
    violated = len(re.findall(r"slack \(VIOLATED\)", text))
    if violated:
        faults.append(f"{violated} violated paths in {path.name}")
    check_finish_paths(path, found, faults)


def check_corner_libraries(reports, faults):
    """Each corner must be timed with the cell libraries of its own process corner,
    as syn/report_final.tcl writes them from the flow's corner settings."""
    path = reports / "6_corner_libs.rpt"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    corners = None
    libraries = {}
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^(\w+): ?(.*)$", line)
        if not match:
            if line.strip():
                faults.append(f"unparsed line in {path.name}: {line.strip()}")
            continue
        if match.group(1) == "corners":
            corners = match.group(2).split()
        elif match.group(1) in libraries:
            faults.append(f"{path.name} gives the libraries of {match.group(1)} twice")
        else:
            libraries[match.group(1)] = match.group(2).split()
    if corners != list(CORNERS):
        faults.append(f"the layout is timed at the corners {corners}, not at {' '.join(CORNERS)}")
    if set(libraries) != set(CORNERS):
        faults.append(f"{path.name} gives libraries for {sorted(libraries)}, "
                      f"not for {' '.join(CORNERS)}")
        return
    kinds = {}
    for corner in CORNERS:
        cells = [name for name in libraries[corner] if STDCELL_LIBRARY.match(name)]
        wrong = [name for name in cells if CORNER_PROCESS[corner] not in name]
        print(f"corner {corner}: {len(cells)} cell libraries, "
              f"{len(libraries[corner]) - len(cells)} others")
        if not cells:
            faults.append(f"no cell library at corner {corner}")
        if wrong:
            faults.append(f"corner {corner} reads cell libraries of another process corner: {wrong}")
        kinds[corner] = sorted(
            re.sub(r"_(SS|FF|TT)_|_\d{6}", "_", name) for name in cells) + sorted(
            name for name in libraries[corner] if not STDCELL_LIBRARY.match(name))
    if len({tuple(kind) for kind in kinds.values()}) != 1:
        faults.append(f"the corners read different sets of libraries: {kinds}")


def check_untimed(reports, faults, figures):
    """Every endpoint but those tied to a constant must have a setup and a hold check."""
    path = reports / "6_untimed.rpt"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    counts = {}
    names = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^(tied|untimed): (\d+)\s*$", line)
        if match:
            counts[match.group(1)] = int(match.group(2))
        elif line.startswith("  ") and line.strip():
            names.append(line.strip())
        elif line.strip():
            faults.append(f"unparsed line in {path.name}: {line.strip()}")
    if set(counts) != {"tied", "untimed"}:
        faults.append(f"{path.name} lacks the tied or the untimed count")
        return
    print(f"untimed endpoints: {counts['untimed']}, tied to a constant: {counts['tied']}")
    figures["untimed"] = counts["untimed"]
    if counts["untimed"]:
        faults.append(f"{counts['untimed']} endpoints without a setup or hold check, first {names[:5]}")


def check_port_delays(reports, faults):
    """Every port but the clocks must have a min and a max delay. Returns the outputs."""
    path = reports / "6_port_delays.rpt"
    if not path.exists():
        faults.append(f"{path} is missing")
        return None
    counts = {}
    ports = {"input": [], "output": []}
    lacking = []
    for line in path.read_text(errors="replace").splitlines():
        header = re.match(r"^(inputs|outputs): (\d+)\s*$", line)
        port = re.match(r"^(input|output) (\S+) (min|-) (max|-)\s*$", line)
        if header:
            counts[header.group(1)[:-1]] = int(header.group(2))
        elif port:
            ports[port.group(1)].append(port.group(2))
            if "-" in (port.group(3), port.group(4)):
                lacking.append(line)
        elif re.match(r"^clock \S+\s*$", line):
            continue
        elif line.startswith("unparsed: "):
            faults.append(f"port delay not understood in {path.name}: {line[10:]}")
        elif line.strip():
            faults.append(f"unparsed line in {path.name}: {line.strip()}")
    if set(counts) != {"input", "output"}:
        faults.append(f"{path.name} lacks the input or the output count")
        return None
    for direction in ("input", "output"):
        if counts[direction] != len(ports[direction]):
            faults.append(f"{path.name} counts {counts[direction]} {direction}s "
                          f"but lists {len(ports[direction])}")
    if not ports["input"] and not ports["output"]:
        faults.append(f"no ports in {path.name}")
    print(f"port delays: {len(ports['input'])} inputs, {len(ports['output'])} outputs, "
          f"{len(lacking)} without a min or a max delay")
    if lacking:
        faults.append(f"{len(lacking)} ports without a min or a max delay, first {lacking[:5]}")
    return ports["output"]


def clock_name(text):
    """A clock name as write_sdc gives it: bare, in braces or in get_clocks."""
    match = re.match(r"^\[get_clocks (.+)\]$", text)
    if match:
        text = match.group(1)
    return text[1:-1] if text.startswith("{") and text.endswith("}") else text


def check_clock_constraints(reports, period, uncertainty, faults):
    """The constraints in force: only the commands of CONSTRAINT_COMMANDS; clk_i
    at the given period on its port; every generated clock divided from the
    clk_i port by the fastest WRCK divide; and each clock with the given setup
    and hold uncertainty."""
    path = reports / "6_constraints.sdc"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    primary = []
    generated = 0
    clocks = []
    uncertainties = {}
    for line in path.read_text(errors="replace").splitlines():
        command = line.split()[0] if line.strip() and not line.lstrip().startswith("#") else None
        if command is not None and command not in CONSTRAINT_COMMANDS:
            faults.append(f"constraint command {command} in {path.name}: {line.strip()}")
        if line.startswith("set_clock_uncertainty "):
            match = re.match(rf"^set_clock_uncertainty -(setup|hold) ({NUMBER}) "
                             r"(\[get_clocks \{[^}]*\}\]|\[get_clocks \S+\]|\S+)\s*$", line)
            if not match:
                faults.append(f"clock uncertainty not understood in {path.name}: {line}")
                continue
            key = (clock_name(match.group(3)), match.group(1))
            if key in uncertainties:
                faults.append(f"{path.name} sets the {key[1]} uncertainty of {key[0]} twice")
            uncertainties[key] = float(match.group(2))
        elif line.startswith("create_clock "):
            match = re.match(rf"^create_clock -name (\S+) -period ({NUMBER}) "
                             r"\[get_ports \{?clk_i\}?\]\s*$", line)
            if not match:
                faults.append(f"clock not understood in {path.name}: {line}")
                continue
            primary.append(match.group(1))
            clocks.append(clock_name(match.group(1)))
            print(f"clock {match.group(1)}: period {float(match.group(2)):.1f} ps")
            if match.group(1) != "clk_i" or abs(float(match.group(2)) - period) > 1e-6:
                faults.append(f"clock {match.group(1)} has a period of {match.group(2)} ps, "
                              f"the clock is clk_i at {period} ps")
        elif line.startswith("create_generated_clock "):
            generated += 1
            match = re.match(r"^create_generated_clock -name (\S+) -source \[get_ports \{?clk_i\}?\] "
                             r"-divide_by (\d+) \[get_pins \S+\]\s*$", line)
            if not match:
                faults.append(f"generated clock not understood in {path.name}: {line}")
                continue
            clocks.append(clock_name(match.group(1)))
            if int(match.group(2)) != WRCK_DIVIDE:
                faults.append(f"generated clock divides clk_i by {match.group(2)}, "
                              f"not by {WRCK_DIVIDE}: {line}")
    print(f"clock constraints: {len(primary)} primary, {generated} generated")
    if primary != ["clk_i"]:
        faults.append(f"{path.name} creates the primary clocks {primary}, not clk_i alone")
    for name in sorted(set(uncertainties) - {(clock, check) for clock in clocks
                                             for check in uncertainty}):
        faults.append(f"{path.name} sets an uncertainty of {name[0]}, which it creates no clock for")
    for clock in clocks:
        for check, expected in uncertainty.items():
            value = uncertainties.get((clock, check))
            if value is None:
                faults.append(f"clock {clock} has no {check} uncertainty")
            elif abs(value - expected) > 1e-6:
                faults.append(f"clock {clock} has a {check} uncertainty of {value} ps, "
                              f"not {expected} ps")
    print(f"clock uncertainties: {len(uncertainties)} for {len(clocks)} clocks")


def check_clocks(reports, outputs, faults):
    """One generated WRCK clock for each wrck_o port."""
    path = reports / "6_clocks.rpt"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    clocks = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^clock (\S+) (primary|generated)(?: .*)?$", line)
        if match:
            clocks.append((match.group(1), match.group(2)))
        elif line.strip():
            faults.append(f"unparsed line in {path.name}: {line.strip()}")
    if ("clk_i", "primary") not in clocks:
        faults.append(f"no clock clk_i in {path.name}")
    wrck_clocks = [name for name, kind in clocks
                   if kind == "generated" and re.match(r"^wrck(\[\d+\])?$", name)]
    if outputs is None:
        faults.append("no port list to count the wrck_o ports")
        return
    wrck_ports = [name for name in outputs if re.match(r"^wrck_o(\[\d+\])?$", name)]
    print(f"clocks: {len(clocks)}, WRCK clocks {len(wrck_clocks)} for {len(wrck_ports)} wrck_o ports")
    if len(wrck_clocks) != len(wrck_ports):
        faults.append(f"{len(wrck_clocks)} generated WRCK clocks for {len(wrck_ports)} wrck_o ports")


def check_routed(results, faults, figures):
    path = results / "6_final.def"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    text = path.read_text(errors="replace")
    match = re.search(r"^NETS (\d+) ;(.*?)^END NETS", text, re.S | re.M)
    if not match:
        faults.append(f"no NETS section in {path.name}")
        return
    unrouted = []
    nets = match.group(2).split(";")
    for net in nets:
        words = net.split()
        if len(words) < 2 or words[0] != "-":
            continue
        pins = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net))
        if pins >= 2 and not re.search(r"\+\s*ROUTED\b", net):
            unrouted.append(words[1])
    print(f"nets: {match.group(1)}, unrouted with two or more pins: {len(unrouted)}")
    figures["unrouted"] = len(unrouted)
    if unrouted:
        faults.append(f"{len(unrouted)} nets not routed, first {unrouted[:5]}")


def check_macros(reports, results, expected, faults):
    """Count the placed RAM macros, and the cells inside their halos."""
    path = results / "6_final.def"
    if not path.exists():
        return
    text = path.read_text(errors="replace")
    placed = re.findall(r"^\s*-\s+\S+\s+fakeram\w*\s+\+\s+(?:FIXED|PLACED)\b", text, re.M)
    print(f"macros placed: {len(placed)}")
    if len(placed) != expected:
        faults.append(f"{len(placed)} RAM macros placed, expected {expected}")

    # Halos, from syn/report_final.tcl
    path = reports / "6_macro_halo.rpt"
    if not path.exists():
        faults.append(f"{path} is missing")
        return
    report = dict(line.split(":", 1) for line in path.read_text().splitlines() if ":" in line)
    try:
        macros = int(report["macros"])
        inside = int(report["cells in halos"])
    except (KeyError, ValueError) as error:
        faults.append(f"unreadable {path.name}: {error}")
        return
    print(f"halo {report.get('halo', '?').strip()} um around {macros} macros, "
          f"cells inside: {inside}")
    if macros != len(placed):
        faults.append(f"{path.name} counts {macros} macros, the DEF {len(placed)}")
    if inside:
        faults.append(f"{inside} cells inside the macro halos")


def summary(block, faults, figures, equivalence):
    """One line per block with its main figures."""
    def number(key, form):
        value = figures.get(key)
        return "?" if value is None else form.format(value)

    verdict = "pass" if not faults else "FAIL"
    line = (f"pnr: {block}: {verdict}, {number('cells', '{:,.0f}')} cells, "
            f"{number('area', '{:,.0f}')} um2, utilization {number('utilization', '{:.1%}')}, "
            f"{number('macros', '{:.0f}')} macros, setup {number('setup_wc', '{:+.1f}')} ps (WC), "
            f"hold {number('hold_bc', '{:+.1f}')} ps (BC), "
            f"DRC {number('drc', '{}')}, unrouted {number('unrouted', '{}')}, "
            f"equivalence {equivalence}")
    return line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--flow-status", type=int, required=True,
                        help="exit status of the flow")
    parser.add_argument("--equivalence", choices=EQUIVALENCE, required=True)
    parser.add_argument("--macros", type=int, required=True,
                        help="RAM macros that the block must place")
    parser.add_argument("--period", type=float, required=True,
                        help="period of clk_i that the layout must meet, in ps")
    parser.add_argument("--setup-uncertainty", type=float, required=True,
                        help="setup uncertainty that every clock must have, in ps")
    parser.add_argument("--hold-uncertainty", type=float, required=True,
                        help="hold uncertainty that every clock must have, in ps")
    parser.add_argument("--summary", help="file for the one-line result")
    args = parser.parse_args()

    faults = []
    figures = {}
    if args.flow_status != 0:
        faults.append(f"the flow ended with status {args.flow_status}")
    check_metrics(Path(args.logs), faults, figures)
    check_drc_report(Path(args.reports), faults)
    check_corners(Path(args.reports), faults, figures)
    check_corner_libraries(Path(args.reports), faults)
    check_untimed(Path(args.reports), faults, figures)
    outputs = check_port_delays(Path(args.reports), faults)
    check_clocks(Path(args.reports), outputs, faults)
    check_clock_constraints(Path(args.reports), args.period,
                            {"setup": args.setup_uncertainty, "hold": args.hold_uncertainty},
                            faults)
    check_routed(Path(args.results), faults, figures)
    check_macros(Path(args.reports), Path(args.results), args.macros, faults)
    if args.equivalence != "pass":
        faults.append(f"equivalence of the routed netlist: {args.equivalence}")

    line = summary(args.block, faults, figures, args.equivalence)
    if args.summary:
        Path(args.summary).write_text(line + "\n")
    if faults:
        print(f"layout {args.block}: FAIL")
        for fault in faults:
            print(f"  {fault}")
        print(line)
        return 1
    print(f"layout {args.block}: pass")
    print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
