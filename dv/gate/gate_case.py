#!/usr/bin/env python3
"""Write the gate-level case: model case files recoded as plain hex lines for tb_gate."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import cases, codes  # noqa: E402

CODE = "gb_z2"
DEFINITION = {
    "seed": 7,
    "slots": [{"slot": 0, "code": CODE, "prior": {"low": 4, "high": 20}}],
    "traffic": {"check_bound": 1},
    "syndromes": [
        {"type": "zero", "slot": 0, "count": 1},
        {"type": "random", "slot": 0, "p": 0.04, "count": 3},
    ],
}

OPCODES = {"write": 1, "read": 2, "load": 3, "wait_load": 4, "start": 5, "wait_done": 6}
COLUMNS = 24
EXPORT_BEATS = 216
STATUS_USER = 1 << 16


def host_lines(folder, lanes):
    lines = []
    for text in (folder / "host.txt").read_text().splitlines():
        words = text.split()
        op = OPCODES.get(words[0])
        if op is None:
            sys.exit(f"gate_case: host command '{words[0]}' is not supported by tb_gate")
        if words[0] == "load":
            slot = int(words[1].removeprefix("slot").removesuffix(".txt"))
            beats = len((folder / words[1]).read_text().split())
            lines.append(f"{op} {slot:x} {beats:x} 0")
            continue
        fields = [int(w, 16) for w in words[1:]] + [0, 0, 0]
        addr, value, mask = fields[:3]
        # CAPABILITY carries the lane count in bits 15:8
        if words[0] == "read" and addr == cases.REG["CAPABILITY"]:
            value = (value & ~0xFF00) | lanes << 8
        lines.append(f"{op} {addr:x} {value:x} {mask:x}")
    return lines


def syndrome_lines(folder):
    lines = []
    for text in (folder / "syndromes.txt").read_text().splitlines():
        words = text.split()
        if words == ["batch"]:
            sys.exit("gate_case: tb_gate runs a single batch")
        # sequence number and slot in hex, gap, beat count and tuser change in decimal
        seq, slot = int(words[0], 16), int(words[1], 16)
        gap, beats, change = (int(w) for w in words[2:5])
        if change >= 0:
            sys.exit("gate_case: tuser changes are not supported by tb_gate")
        rows = [int(w, 16) for w in words[5:]]
        for beat in range(beats):
            data = rows[beat] if beat < len(rows) else 0
            lines.append(f"{gap if beat == 0 else 0:x} {data:x} {slot << 16 | seq:x} "
                         f"{int(beat == beats - 1)}")
    return lines


def expected_lines(folder):
    lines = []
    for text in (folder / "expected.txt").read_text().splitlines():
        words = [int(w, 16) for w in text.split()]
        seq, status, mask, columns = words[0], words[1], words[2], words[3:]
        if len(columns) != COLUMNS:
            sys.exit(f"gate_case: expected.txt line for {seq:x} has {len(columns)} columns")
        for column in columns:
            lines.append(f"{column:x} {seq:x} 0 {(1 << 64) - 1:x}")
        lines.append(f"{status:x} {STATUS_USER | seq:x} 1 {mask:x}")
    return lines


def export_lines(folder):
    lines = []
    for text in (folder / "export.txt").read_text().splitlines():
        words = [int(w, 16) for w in text.split()]
        seq, beats = words[0], words[1:]
        if len(beats) != EXPORT_BEATS:
            sys.exit(f"gate_case: export.txt line for {seq:x} has {len(beats)} beats")
        for index, beat in enumerate(beats):
            lines.append(f"{beat:x} {seq:x} {int(index == EXPORT_BEATS - 1)}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    code_z = codes.get_code(CODE)[0].z
    if code_z > args.lanes:
        sys.exit(f"gate_case: {CODE} needs {code_z} lanes, the build has {args.lanes}")
    folder = Path(args.out)
    summary = cases.write_case(folder, DEFINITION, "default")
    (folder / "gate_host.txt").write_text("\n".join(host_lines(folder, args.lanes)) + "\n")
    (folder / "gate_syndromes.txt").write_text("\n".join(syndrome_lines(folder)) + "\n")
    expected = expected_lines(folder)
    (folder / "gate_expected.txt").write_text("\n".join(expected) + "\n")
    (folder / "gate_export.txt").write_text("".join(f"{line}\n" for line in export_lines(folder)))
    print(summary, end="")


if __name__ == "__main__":
    main()
