#!/usr/bin/env python3
"""Checks every black box of the top netlist against its own block and writes the netlist for OpenSTA."""

import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
RTLIL_PORT = re.compile(r"^\s*wire\s+(?:width\s+(\d+)\s+)?(?:upto\s+)?(?:offset\s+-?\d+\s+)?"
                        r"(input|output|inout)\s+\d+\s+\\(\S+)$")
RTLIL_PARAMETER = re.compile(r"^\s*parameter\s+(?:signed\s+|real\s+)*\\(\S+)\s+(.+)$")


class CheckError(Exception):
    pass


def name_of(token):
    return token[1:] if token.startswith("\\") else token


def rtlil_value(text):
    """Integer value of an RTLIL constant, decimal or sized binary."""
    text = text.strip()
    sized = re.fullmatch(r"\d+'([01xz]+)(?:\s+signed)?", text)
    if sized:
        if re.search(r"[xz]", sized.group(1)):
            raise CheckError(f"parameter value {text} is not a number")
        return int(sized.group(1), 2)
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    return text


def rtlil_black_box(text, name):
    """Ports of the black-box declaration and the parameters of every instance."""
    ports = None
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line == f"module \\{name}":
            attributes = []
            back = index - 1
            while back >= 0 and lines[back].startswith("attribute "):
                attributes.append(lines[back])
                back -= 1
            if "attribute \\blackbox 1" not in attributes:
                raise CheckError(f"{name} is a module of the top run, not a black box")
            ports = {}
            for body_line in lines[index + 1:]:
                if body_line == "end":
                    break
                match = RTLIL_PORT.match(body_line)
                if match:
                    ports[match.group(3)] = (match.group(2), int(match.group(1) or 1))
            break
    if ports is None:
        raise CheckError(f"no black box {name} in the top run")

    instances = []
    current = None
    for line in lines:
        cell = re.match(rf"^\s*cell\s+\\{re.escape(name)}\s+(\S+)$", line)
        if cell:
            current = {}
            instances.append((cell.group(1), current))
            continue
        if current is not None:
            match = RTLIL_PARAMETER.match(line)
            if match:
                current[match.group(1)] = rtlil_value(match.group(2))
            else:
                current = None
    return ports, instances


def netlist_modules(text):
    """Ports of every module of a netlist written by Yosys."""
    modules = {}
    starts = list(MODULE_LINE.finditer(text))
    for number, start in enumerate(starts):
        end = text.find("\nendmodule", start.end())
        if end < 0:
            raise CheckError(f"module {start.group(1)} is cut short")
        ports = {}
        for line in text[start.end():end].splitlines():
            match = PORT_LINE.match(line)
            if match:
                width = 1
                if match.group(2) is not None:
                    width = abs(int(match.group(2)) - int(match.group(3))) + 1
                ports[name_of(match.group(4))] = (match.group(1), width)
        modules[name_of(start.group(1))] = ports
    return modules


def instance_count(text, name):
    return len(re.findall(rf"^\s*\\?{re.escape(name)}\s+(?:#\(|\\?\S+\s*\()", text, re.M))


def check_block(name, params, netlist, top_rtlil, top_netlist, log_text):
    stub_ports, instances = rtlil_black_box(top_rtlil, name)
    if not instances:
        raise CheckError(f"no instance of {name} in the top run")

    # One parameter set, equal to the one the block was synthesized with
    first = instances[0][1]
    for instance, values in instances[1:]:
        if values != first:
            raise CheckError(f"{name} instance {instance} has other parameters than {instances[0][0]}")
    tokens = params.split()
    if len(tokens) % 2:
        raise CheckError(f"parameters of {name} are not name and value pairs: {params}")
    for key, value in zip(tokens[0::2], tokens[1::2]):
        if key not in first:
            raise CheckError(f"{name} has no parameter {key} in the top run")
        if first[key] != rtlil_value(value):
            raise CheckError(f"{name} parameter {key} is {first[key]} in the top run, {value} in its own run")

    # Module name and every port width
    modules = netlist_modules(netlist.read_text())
    if name not in modules:
        raise CheckError(f"no module {name} in {netlist}")
    block_ports = modules[name]
    if block_ports != stub_ports:
        missing = sorted(set(stub_ports) ^ set(block_ports))
        differing = sorted(port for port in set(stub_ports) & set(block_ports)
                           if stub_ports[port] != block_ports[port])
        raise CheckError(f"{name} ports differ between the top run and its own run "
                         f"(missing: {', '.join(missing) or 'none'}, "
                         f"direction or width: {', '.join(differing) or 'none'})")

    mapped = instance_count(top_netlist, name)
    if mapped != len(instances):
        raise CheckError(f"{name} has {len(instances)} instances after elaboration, {mapped} in the netlist")
    if re.search(rf"Resizing cell port .*{re.escape(name)}", log_text):
        raise CheckError(f"Yosys resized a port of {name} in the top run")
    return len(instances), len(block_ports), modules


def strip_parameters(text, name, count):
    """Top netlist for OpenSTA, whose reader takes no parameter list on an instance."""
    pattern = re.compile(rf"^(\s*\\?{re.escape(name)}) #\(\n(?:[^\n]*\n)*?\s*\) ", re.M)
    stripped, replaced = pattern.subn(r"\1 ", text)
    if replaced != count:
        raise CheckError(f"{replaced} of the {count} instances of {name} lost their parameter list")
    return stripped


def main():
    if len(sys.argv) < 6 or (len(sys.argv) - 3) % 3:
        print("usage: block_check.py <top results> <top reports> (<module> <parameters> <netlist>)...",
              file=sys.stderr)
        return 2
    results = Path(sys.argv[1])
    reports = Path(sys.argv[2])
    blocks = [sys.argv[i:i + 3] for i in range(3, len(sys.argv), 3)]
    lines = []
    try:
        top_rtlil = (results / "1_1_yosys_canonicalize.rtlil").read_text()
        top_netlist_text = (results / "1_2_yosys.v").read_text()
        log_text = ""
        logs = results.parents[3] / "logs" / results.relative_to(results.parents[3] / "results")
        for log in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
            log_text += (logs / log).read_text()

        # A module defined in two netlists would be read twice by the timer
        owners = {name: "top" for name in netlist_modules(top_netlist_text)}
        for name, params, netlist in blocks:
            count, port_count, modules = check_block(name, params, Path(netlist), top_rtlil,
                                                     top_netlist_text, log_text)
            for module in modules:
                if module in owners:
                    raise CheckError(f"module {module} is defined by {owners[module]} and {name}")
                owners[module] = name
            lines.append(f"block {name} instances {count} ports {port_count} parameters {params or '-'}")
            top_netlist_text = strip_parameters(top_netlist_text, name, count)
    except (OSError, CheckError) as error:
        print(f"block check: {error}", file=sys.stderr)
        return 1
    (results / "cbp_top_sta.v").write_text(top_netlist_text)
    (reports / "cbp_block_check.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
