#!/usr/bin/env python3
"""Split an equivalence check at the output of the reset synchronizer."""

import argparse
import re
import sys
from pathlib import Path

CUT_PORT = "rst_cut_ni"
OUTPUT_PINS = {"Y", "QN", "Q", "H", "L", "CON", "SN"}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")


def add_port(text, top):
    """Add the cut port as an input of the top module."""
    header = re.search(rf"module\s+{re.escape(top)}\s*\(", text)
    if not header:
        sys.exit(f"eq_cut: no module {top}")
    end = text.index(");", header.end()) + 2
    return (text[:header.end()] + f"{CUT_PORT}, " + text[header.end():end] +
            f"\n  input {CUT_PORT};" + text[end:])


def cut_reference(text, top, register):
    """Drive the last stage of the reference synchronizer from the cut port."""
    target = f".Q(\\{register} )"
    cells = [m for m in re.finditer(r"  \\\$adff\s+#\(.*?\n  \);\n", text, re.S)
             if target in m.group(0)]
    if len(cells) != 1:
        sys.exit(f"eq_cut: {len(cells)} reference registers named {register}")
    cell = cells[0]
    width = int(re.search(r"\.WIDTH\(32'd(\d+)\)", cell.group(0)).group(1))

    # Keep the earlier stages as registers, so that a netlist that reads them
    # in place of the last stage still differs
    kept = cell.group(0).replace(target, ".Q(eq_cut_q)")
    drive = f"{{ {CUT_PORT}, eq_cut_q[{width - 2}:0] }}" if width > 1 else CUT_PORT
    text = (text[:cell.start()] + f"  wire [{width - 1}:0] eq_cut_q;\n" + kept +
            f"  assign \\{register}  = {drive};\n" + text[cell.end():])
    return add_port(text, top)


def parse(text):
    cells = []
    for match in INSTANCE.finditer(text):
        if match.group(1) in ("module", "input", "output", "wire", "assign"):
            continue
        pins = dict(PIN.findall(match.group(3)))
        cells.append((match.group(1), match.group(2), pins, match.span()))
    return cells


def sync_flops(cells, register):
    prefix = "\\" + register + "["
    flops = sorted((c for c in cells if c[1].startswith(prefix)
                    and "QN" in c[2] and "CLK" in c[2]), key=lambda c: c[1])
    if not flops:
        sys.exit(f"eq_cut: no netlist flop of {register}")
    return flops


def cut_netlist(text, top, register):
    """Replace the last synchronizer flop by an inverter from the cut port."""
    _, name, pins, _ = sync_flops(parse(text), register)[-1]
    start = text.index(f"{name} ")
    start = text.rindex("\n", 0, start) + 1
    end = text.index(");", start) + 2
    text = (text[:start] + f" INVx1_ASAP7_75t_R eq_cut (.A({CUT_PORT}), .Y({pins['QN']}));" +
            text[end:])
    return add_port(text, top)


def extract_sync(text, register, module, ports):
    """Write the synchronizer flops and their input cones as a module of their own."""
    cells = parse(text)
    driver = {}
    for cell in cells:
        for pin, net in cell[2].items():
            if pin in OUTPUT_PINS and net:
                driver[net] = cell
    flops = sync_flops(cells, register)
    keep = {flop[1]: flop for flop in flops}
    work = [net for flop in flops for pin, net in flop[2].items() if pin not in OUTPUT_PINS]
    while work:
        net = work.pop()
        if net in ports or net not in driver:
            continue
        cell = driver[net]
        if cell[1] in keep:
            continue
        keep[cell[1]] = cell
        work.extend(n for p, n in cell[2].items() if p not in OUTPUT_PINS)
    missing = {net for cell in keep.values() for pin, net in cell[2].items()
               if pin not in OUTPUT_PINS and net not in ports and net not in driver}
    if missing:
        sys.exit(f"eq_cut: synchronizer inputs with no driver: {sorted(missing)}")

    clock, reset, out = ports
    nets = sorted({net for cell in keep.values() for net in cell[2].values()} - set(ports))
    lines = [f"module {module} ({clock}, {reset}, {out});",
             f"  input {clock};", f"  input {reset};", f"  output {out};"]
    lines += [f"  wire {net}{' ' if net.startswith(chr(92)) else ''};" for net in nets]
    for cell_type, name, pins, _ in keep.values():
        connections = ", ".join(f".{pin}({net})" for pin, net in pins.items())
        lines.append(f"  {cell_type} {name} ({connections});")
    lines.append(f"  INVx1_ASAP7_75t_R eq_cut_out (.A({flops[-1][2]['QN']}), .Y({out}));")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--register", required=True, help="synchronizer register, as u_sync.q")
    parser.add_argument("--reference", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True, help="folder for the cut files")
    parser.add_argument("--sync-module", required=True)
    parser.add_argument("--sync-ports", nargs=3, required=True, metavar=("CLOCK", "RESET", "OUT"))
    args = parser.parse_args()

    # eqcheck finds no partner of its own for the synchronizer's last flop under
    # its control rule, so prove the design with the synchronizer output as an
    # input, and the synchronizer apart from the same netlist.
    out = Path(args.out)
    reference = Path(args.reference).read_text()
    netlist = Path(args.netlist).read_text()
    (out / "reference_cut.v").write_text(cut_reference(reference, args.top, args.register))
    (out / "routed_cut.v").write_text(cut_netlist(netlist, args.top, args.register))
    (out / "routed_sync.v").write_text(
        extract_sync(netlist, args.register, args.sync_module, args.sync_ports))
    print(f"eq_cut: {args.register} cut out of {args.top}, synchronizer written apart")
    return 0


if __name__ == "__main__":
    sys.exit(main())
