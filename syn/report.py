#!/usr/bin/env python3
"""Summary of the synthesis statistics and the slow-corner timing of cbp_top."""

import re
import sys
from pathlib import Path

TOP = "cbp_top"
MACRO_PREFIX = "fake"
PATHS_SHOWN = 10


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def synth_figures(text):
    section = re.search(rf"^=== {TOP} ===$(.*?)(?=^=== |\Z)", text, re.M | re.S)
    if not section:
        raise ReportError(f"no statistics section for {TOP}")
    body = section.group(1)

    cells = re.search(r"^\s*(\d+)\s+(?:[\d.]+\s+)?cells$", body, re.M)
    if not cells:
        raise ReportError("no cell count in the statistics")

    area = re.search(rf"^\s*Chip area for module '\\?{TOP}': ([\d.]+)$", body, re.M)
    if not area:
        raise ReportError("no chip area in the statistics")

    cell_types = {}
    for match in re.finditer(r"^\s*(\d+)\s+(?:[\d.]+|-)\s+(\S+)$", body[cells.end():], re.M):
        cell_types[match.group(2)] = int(match.group(1))
    if not cell_types:
        raise ReportError("no cell types in the statistics")
    unmapped = [name for name in cell_types if name.startswith("$")]
    if unmapped:
        raise ReportError(f"unmapped cells in the netlist: {', '.join(unmapped)}")

    macros = {name: count for name, count in cell_types.items() if name.startswith(MACRO_PREFIX)}
    return int(cells.group(1)), float(area.group(1)), macros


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
    if len(sys.argv) != 2:
        print("usage: report.py <reports folder>", file=sys.stderr)
        return 2
    reports = Path(sys.argv[1])
    try:
        cells, area, macros = synth_figures(read(reports / "synth_stat.txt"))
        figures, paths = timing_figures(read(reports / "cbp_sta_summary.txt"))
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    worst = float(figures["worst_slack"])
    print(f"cells                 {cells}")
    print(f"area (um^2)           {area:.1f}")
    print(f"macros                {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"  {name:<19} {count}")
    print(f"corner                {figures['corner']}")
    print(f"worst slack (ps)      {worst:.1f}")
    print(f"total neg. slack (ps) {float(figures['total_negative_slack']):.1f}")
    print()
    print(f"{'slack (ps)':>10}  start -> end")
    for slack, start, end in paths:
        print(f"{slack:>10.1f}  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
