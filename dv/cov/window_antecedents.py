"""Antecedent covers of the front end's checkers, for dv/cov/report.py."""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CHECKERS = "rtl/window/chk/"
WAIVERS = ROOT / "dv" / "cov" / "window_antecedent_waivers.txt"
SUFFIX = "_antecedent"
ASSERTION_RE = re.compile(r"(\w+)\s*:\s*assert\s+property\s*\(")


def assertions(folder=ROOT / CHECKERS):
    """(file, label, implication) of every concurrent assertion in the checker sources."""
    found = []
    for path in sorted(folder.glob("*_chk.sv")):
        text = re.sub(r"//[^\n]*", "", path.read_text())
        for match in ASSERTION_RE.finditer(text):
            depth = 1
            end = match.end()
            while depth and end < len(text):
                depth += {"(": 1, ")": -1}.get(text[end], 0)
                end += 1
            body = text[match.end():end]
            found.append((path.relative_to(ROOT).as_posix(), match.group(1),
                          "|->" in body or "|=>" in body))
    return found


def read_waivers():
    """Antecedents that cannot be hit, one line each: <file> <cover name> <reason>."""
    if not WAIVERS.exists():
        raise FileNotFoundError(f"missing {WAIVERS.relative_to(ROOT)}")
    waivers = {}
    for number, line in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or not fields[1].endswith(SUFFIX) or len(fields[2]) < 10:
            raise ValueError(f"{WAIVERS.name} line {number}: expected <file> <name> <reason>")
        waivers[(fields[0], fields[1])] = fields[2]
    return waivers


def report(points, say):
    """Prints every antecedent cover and returns (failures, unhit names, summary)."""
    failures = []
    say()
    say(f"Assertion antecedents ({CHECKERS})")
    try:
        waivers = read_waivers()
    except (OSError, ValueError) as error:
        say(f"error: {error}")
        return [str(error)], [], None
    covers = {}
    for point in points:
        key = (point.file, point.name)
        covers[key] = covers.get(key, 0) + point.count

    listed = assertions()
    labels = {(file, label) for file, label, _ in listed}
    implications = [(file, label) for file, label, implication in listed if implication]
    for file, label in implications:
        # A written-out cover (a_error_set_timeout_antecedent) counts for its loop assertion,
        # but not the own cover of another assertion whose label starts the same way
        if not any(name == label + SUFFIX or (name.startswith(label + "_") and
                                               name.endswith(SUFFIX) and
                                               (file, name[:-len(SUFFIX)]) not in labels)
                   for cover_file, name in covers if cover_file == file):
            failures.append(f"assertion {label} in {file} has no antecedent cover in the data")

    unhit = []
    for key in sorted(covers):
        count = covers[key]
        where = f"{Path(key[0]).stem}.{key[1]}"
        if key in waivers:
            state = "WAIVED" if count == 0 else "HIT   "
            if count:
                failures.append(f"antecedent {where} is waived but was hit")
        else:
            state = "HIT   " if count else "UNHIT "
            if not count:
                unhit.append(where)
        say(f"  {state} {count:>9} {where}")
    for key in sorted(set(waivers) - set(covers)):
        failures.append(f"waiver of {key[0]} {key[1]} matches no antecedent cover")
    for key, reason in sorted(waivers.items()):
        if key in covers:
            say(f"  waived {Path(key[0]).stem}.{key[1]}: {reason}")
    hit = sum(1 for count in covers.values() if count)
    say(f"{len(listed)} assertions, {len(implications)} with an antecedent; {hit} of "
        f"{len(covers)} antecedent covers hit, {len(unhit)} never hit, "
        f"{sum(1 for key in waivers if key in covers)} waived")
    return failures, unhit, f"{hit}/{len(covers)} antecedents"
