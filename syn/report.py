#!/usr/bin/env python3
"""Summary of the synthesis statistics and the slow-corner timing of a synthesized top."""

import re
import sys
from pathlib import Path

MACRO_PREFIX = "fake"
PATHS_SHOWN = 10

NUMBER = r"[\d.]+(?:[eE][+-]?\d+)?"
COUNT_LINE = re.compile(rf"^\s*(\d+)\s+({NUMBER}|-)\s+(\S+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def sections(text):
    found = {}
    for match in re.finditer(r"^=== (.+?) ===$(.*?)(?=^=== |\Z)", text, re.M | re.S):
        found[match.group(1)] = match.group(2)
    return found


def cell_types(body):
    """Cell types listed under the cells line of a statistics block, up to the submodules."""
    cells = re.search(rf"^\s*(\d+)\s+(?:{NUMBER}\s+)?cells$", body, re.M)
    if not cells:
        raise ReportError("no cell count in the statistics")
    types = {}
    for line in body[cells.end():].splitlines():
        match = COUNT_LINE.match(line)
        if not match:
            if line.strip() and not line.strip().startswith(("Chip area", "of which")):
                break
            continue
        if match.group(3) in ("submodules", "memories", "processes"):
            break
        types[match.group(3)] = int(match.group(1))
    if not types:
        raise ReportError("no cell types in the statistics")
    return int(cells.group(1)), types


def submodule_counts(body):
    counts = {}
    listing = re.search(rf"^\s*\d+\s+(?:{NUMBER}|-)\s+submodules$(.*?)(?=^\s*$|^\s*Chip area|\Z)",
                        body, re.M | re.S)
    if listing:
        for line in listing.group(1).splitlines():
            match = COUNT_LINE.match(line)
            if match:
                counts[match.group(3)] = int(match.group(1))
    return counts


def synth_figures(text, top):
    found = sections(text)
    if top not in found:
        raise ReportError(f"no statistics section for {top}")
    hierarchy = found.get("design hierarchy")

    modules = []
    if hierarchy is None:
        body = found[top]
        area = re.search(rf"^\s*Chip area for module '\\?{top}': ([\d.]+)$", body, re.M)
    else:
        # Totals follow the second count header, module sizes come before it
        parts = re.split(r"^\s*\+-+Count including submodules\.$", hierarchy, flags=re.M)
        if len(parts) < 3:
            raise ReportError("design hierarchy section is cut short")
        body = parts[2]
        area = re.search(rf"^\s*Chip area for top module '\\?{top}': ([\d.]+)$", body, re.M)

        # Each module's own cells and area, without its submodules
        sizes = {}
        for name, module_body in found.items():
            if name == "design hierarchy":
                continue
            own_cells, _ = cell_types(module_body)
            own_area = re.search(rf"^\s*Chip area for module '\\?{re.escape(name)}': ([\d.]+)$",
                                 module_body, re.M)
            if not own_area:
                raise ReportError(f"no chip area for module {name}")
            sizes[name] = (own_cells, float(own_area.group(1)))

        # Instances of every module below the top, walking down from it
        children = {name: submodule_counts(found[name]) for name in sizes}
        instances = {top: 1}
        pending = [top]
        while pending:
            parent = pending.pop()
            for child, count in children.get(parent, {}).items():
                if child not in sizes:
                    raise ReportError(f"no statistics section for submodule {child}")
                instances[child] = instances.get(child, 0) + count * instances[parent]
                pending.append(child)
        for name, (own_cells, own_area) in sizes.items():
            modules.append((name, instances.get(name, 0), own_cells, own_area))
        modules.sort(key=lambda module: -module[2] * module[1])

    if not area:
        raise ReportError("no chip area in the statistics")
    cells, types = cell_types(body)
    unmapped = [name for name in types if name.startswith("$")]
    if unmapped:
        raise ReportError(f"unmapped cells in the netlist: {', '.join(unmapped)}")

    macros = {name: count for name, count in types.items() if name.startswith(MACRO_PREFIX)}
    return cells, float(area.group(1)), macros, modules


def timing_figures(text):
    figures = {}
    paths = []
    ended = False
    for line in text.splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("corner", "worst_slack", "total_negative_slack") and len(fields) == 2:
            figures[fields[0]] = fields[1]
        elif fields[0] == "path" and len(fields) == 4:
            paths.append((float(fields[1]), fields[2], fields[3]))
        elif fields == ["end"]:
            ended = True
        else:
            raise ReportError(f"unparsed timing line: {line}")
    for key in ("corner", "worst_slack", "total_negative_slack"):
        if key not in figures:
            raise ReportError(f"no {key} in the timing summary")
    if not ended:
        raise ReportError("timing summary is cut short")
    if not paths:
        raise ReportError("no timing paths in the timing summary")
    paths.sort(key=lambda path: path[0])
    return figures, paths[:PATHS_SHOWN]


def main():
    if len(sys.argv) != 3:
        print("usage: report.py <reports folder> <top module>", file=sys.stderr)
        return 2
    reports = Path(sys.argv[1])
    top = sys.argv[2]
    try:
        cells, area, macros, modules = synth_figures(read(reports / "synth_stat.txt"), top)
        figures, paths = timing_figures(read(reports / "cbp_sta_summary.txt"))
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    worst = float(figures["worst_slack"])
    print(f"top                   {top}")
    print(f"cells                 {cells}")
    print(f"area (um^2)           {area:.1f}")
    print(f"macros                {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name:<19} {count}")
    print(f"corner                {figures['corner']}")
    print(f"worst slack (ps)      {worst:.1f}")
    print(f"total neg. slack (ps) {float(figures['total_negative_slack']):.1f}")
    if modules:
        print()
        print("cells of each kept module, without its submodules")
        print(f"{'module':<48} {'instances':>9} {'cells each':>10} {'area each':>10}")
        for name, count, module_cells, module_area in modules:
            print(f"{name[:48]:<48} {count:>9} {module_cells:>10} {module_area:>10.1f}")
    print()
    print(f"{'slack (ps)':>10}  start -> end")
    for slack, start, end in paths:
        print(f"{slack:>10.1f}  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
