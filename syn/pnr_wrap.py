#!/usr/bin/env python3
"""Write a flat-port wrapper around one unit so the flow can take it as its top level."""

import argparse
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def interface_signals(name):
    """Return ({signal: type text}, {modport: [(direction, signal)]}) of rtl/if/<name>.sv."""
    text = (ROOT / "rtl" / "if" / f"{name}.sv").read_text()
    text = re.sub(r"//[^\n]*", "", text)
    body = text.split(";", 1)[1].rsplit("endinterface", 1)[0]
    signals = {}
    modports = {}
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        if not statement or statement.startswith("import "):
            continue
        match = re.fullmatch(r"modport (\w+)\s*\((.*)\)", statement)
        if match:
            entries = [e.strip().split() for e in match.group(2).split(",")]
            modports[match.group(1)] = [(d, s) for d, s in entries]
            continue
        match = re.fullmatch(r"(.+?)\s*(\w+)", statement)
        if not match:
            raise SystemExit(f"{name}: cannot parse '{statement}'")
        signals[match.group(2)] = match.group(1)
    return signals, modports


def unit_header(unit):
    """Return (parameter names, plain port lines, [(interface, modport, port)]) of a unit."""
    paths = list((ROOT / "rtl").glob(f"*/{unit}.sv"))
    if len(paths) != 1:
        raise SystemExit(f"no single source file for {unit}")
    text = re.sub(r"//[^\n]*", "", paths[0].read_text())
    header = re.search(rf"module {unit}\b(.*?)\);", text, re.S)
    if not header:
        raise SystemExit(f"{unit}: module header not found")
    head = header.group(1)
    params = re.findall(r"parameter\s+bit\s+(\w+)", head)
    ports_text = head.rsplit("(", 1)[1] if params else head.split("(", 1)[1]
    plain = []
    buses = []
    for item in ports_text.split(","):
        item = " ".join(item.split())
        if not item:
            continue
        match = re.fullmatch(r"(cbp_\w+_if)\.(\w+) (\w+)", item)
        if match:
            buses.append(match.groups())
        elif re.match(r"(input|output) ", item):
            plain.append(item)
        else:
            raise SystemExit(f"{unit}: cannot parse port '{item}'")
    return params, plain, buses


def wrapper(name, units):
    """Flat-port module cbp_<name>_flat holding the units side by side, with clk and rst_n shared.

    With more than one unit every other port takes the unit name without cbp_ as a prefix.
    """
    ports = ["input logic clk", "input logic rst_n"]
    body = []
    for unit in units:
        prefix = f"{unit.removeprefix('cbp_')}_" if len(units) > 1 else ""
        params, plain, buses = unit_header(unit)
        connections = ["      .clk(clk)", "      .rst_n(rst_n)"]
        for port in plain:
            port_name = port.split()[-1]
            if port_name in ("clk", "rst_n"):
                continue
            ports.append(" ".join(port.split()[:-1] + [prefix + port_name]))
            connections.append(f"      .{port_name}({prefix}{port_name})")
        for interface, modport, port in buses:
            signals, modports = interface_signals(interface)
            bus = f"{prefix}{port}_bus"
            body.append(f"  {interface} {bus} ();")
            for direction, signal in modports[modport]:
                flat = f"{prefix}{port}_{signal}"
                ports.append(f"{direction} {signals[signal]} {flat}")
                if direction == "input":
                    body.append(f"  assign {bus}.{signal} = {flat};")
                else:
                    body.append(f"  assign {flat} = {bus}.{signal};")
            connections.append(f"      .{port}({bus}.{modport})")
        body.append("")
        overrides = ", ".join(f".{p}({p})" for p in params)
        instance = f"u_{unit.removeprefix('cbp_')}"
        body.append(f"  {unit} #({overrides}) {instance} (" if params else f"  {unit} {instance} (")
        body.append(",\n".join(connections))
        body.append("  );")
        body.append("")
    lines = [f"// Flat-port wrapper of {', '.join(units)} for layout, written by syn/pnr_wrap.py",
             f"module cbp_{name}_flat",
             "  import cbp_pkg::*;",
             "#(",
             "    parameter bit RELAY = 1'b1,",
             "    parameter bit POSTERIOR_EXPORT = 1'b1",
             ") (",
             ",\n".join(f"    {p}" for p in ports),
             ");",
             ""]
    lines += body
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="run name, the wrapper is cbp_<name>_flat")
    parser.add_argument("out")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    out = Path(args.out)
    text = wrapper(args.name, args.units)
    # an unchanged wrapper keeps its time stamp, so the flow does not synthesize again
    if out.is_file() and out.read_text() == text:
        return
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(text)


if __name__ == "__main__":
    main()
