"""Antecedent covers of the decoder's checkers, for dv/cov/report.py."""

import re
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CHECKERS = "rtl/chk/"
PLAN = ROOT / "doc" / "testplan.rst"
DATA = ROOT / "build" / "cov" / "dat"
RUNS = ROOT / "build" / "cov" / "antecedent_runs.txt"
SUFFIX = "_armed"
SECTION = "Antecedents never hit"
ASSERTION_RE = re.compile(r"(\w+)\s*:\s*assert\s+property\s*\(")
COVER_RE = re.compile(r"(\w+)\s*:\s*cover\s+property\s*\(")
PROPERTY_RE = re.compile(r"\bproperty\s+(\w+)\s*(?:\(([^;]*)\))?\s*;(.*?)\bendproperty", re.S)
CLOCK_RE = re.compile(r"^\s*(@\s*\([^)]*\))?\s*(disable\s+iff\s*\()?")
LISTED_RE = re.compile(r"``(cbp_\w+_chk)\.(\w+)``")
LISTED_ROW_RE = re.compile(r"\* - ``(cbp_\w+_chk)\.(\w+)``[ \t]*\n[ \t]+- (\S[^\n]*)")
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")


def closing(text, start):
    """Index just past the parenthesis that closes the one open before start."""
    depth = 1
    end = start
    while depth and end < len(text):
        depth += {"(": 1, ")": -1}.get(text[end], 0)
        end += 1
    return end


def split_clocking(body):
    """(clock, disable condition, rest) of a property body, without whitespace."""
    match = CLOCK_RE.match(body)
    clock = re.sub(r"\s+", "", match.group(1) or "")
    rest = body[match.end():]
    disable = ""
    if match.group(2):
        end = closing(rest, 0)
        disable = re.sub(r"\s+", "", rest[:end - 1])
        rest = rest[end:]
    return clock, disable, rest


def expand(body, properties):
    """Body of a named property with its formal arguments replaced by the actual ones."""
    call = re.fullmatch(r"\s*(\w+)\s*(?:\((.*)\))?\s*", body, re.S)
    if not call or call.group(1) not in properties:
        return body
    formals, text = properties[call.group(1)]
    actuals = [a.strip() for a in (call.group(2) or "").split(",") if a.strip()]
    for formal, actual in zip(formals, actuals):
        text = re.sub(rf"(?<![.\w]){formal}\b", actual, text)
    return text


def statements(pattern, text):
    return {m.group(1): text[m.end():closing(text, m.end()) - 1] for m in pattern.finditer(text)}


def assertions(folder=ROOT / CHECKERS):
    """{(file, label): implication} of every concurrent assertion in the checker sources, and
    the problems of their antecedent covers in the sources. A cover must sit in the same file,
    have the assertion's clock and disable condition and, unless the assertion names a
    property, exactly its antecedent."""
    found = {}
    problems = []
    for path in sorted(folder.glob("*_chk.sv")):
        file = path.relative_to(ROOT).as_posix()
        text = re.sub(r"//[^\n]*", "", path.read_text())
        properties = {}
        for match in PROPERTY_RE.finditer(text):
            formals = [re.findall(r"\w+", arg)[-1] for arg in (match.group(2) or "").split(",")
                       if arg.strip()]
            properties[match.group(1)] = (formals, match.group(3))
        covers = statements(COVER_RE, text)
        for label, body in statements(ASSERTION_RE, text).items():
            clock, disable, rest = split_clocking(expand(body, properties))
            parts = re.split(r"\|->|\|=>", rest, maxsplit=1)
            found[(file, label)] = len(parts) == 2
            if len(parts) < 2:
                continue
            cover = covers.get(label + SUFFIX)
            if cover is None:
                problems.append(f"assertion {label} in {file} has no cover {label + SUFFIX}")
                continue
            cover_clock, cover_disable, cover_rest = split_clocking(cover)
            if (cover_clock, cover_disable) != (clock, disable):
                problems.append(f"cover {label + SUFFIX} in {file} differs from its assertion in "
                                "clock or disable iff")
            elif re.sub(r"\s+", "", cover_rest) != re.sub(r"\s+", "", parts[0]):
                problems.append(f"cover {label + SUFFIX} in {file} is not the antecedent of "
                                "its assertion")
    return found, problems


def read_listed():
    """Assertions whose antecedent the test plan lists as never hit, as {stem: {label}}. Each
    one is a row of a table in the section, with its reason in the second column."""
    text = PLAN.read_text()
    start = text.find(f"\n{SECTION}\n")
    if start < 0:
        raise ValueError(f"{PLAN.relative_to(ROOT)} has no section {SECTION!r}")
    end = re.search(r"\n\S[^\n]*\n[-=~^]{3,}\n", text[start + len(SECTION) + 2:])
    body = text[start:start + len(SECTION) + 2 + (end.start() if end else len(text))]
    listed = defaultdict(set)
    for stem, label, reason in LISTED_ROW_RE.findall(body):
        listed[stem].add(label)
    for stem, label in LISTED_RE.findall(body):
        if label not in listed[stem]:
            raise ValueError(f"{PLAN.relative_to(ROOT)} names {stem}.{label} in {SECTION!r} "
                             "without a table row and reason")
    return listed


def write_runs(covers):
    """Runs that hit each antecedent, for choosing a case that reaches it."""
    hits = defaultdict(set)
    for dat in sorted(DATA.rglob("*.dat")):
        run = dat.relative_to(DATA).with_suffix("").as_posix()
        with open(dat, encoding="latin-1") as data:
            for raw in data:
                if "\x02user\x01" not in raw or CHECKERS not in raw:
                    continue
                match = POINT_RE.match(raw.rstrip("\n"))
                if not match or int(match.group(2)) == 0:
                    continue
                fields = dict(item.partition("\x02")[::2]
                              for item in match.group(1).split("\x01")[1:])
                hits[(fields.get("f"), fields.get("o"))].add(run)
    with open(RUNS, "w") as out:
        for key in sorted(covers):
            out.write(f"{Path(key[0]).stem}.{key[1]}: {' '.join(sorted(hits[key])) or '-'}\n")


def report(points, say):
    """Prints every antecedent cover and returns (failures, unhit names, summary)."""
    failures = []
    say()
    say(f"Assertion antecedents ({CHECKERS})")
    try:
        listed = read_listed()
    except (OSError, ValueError) as error:
        say(f"error: {error}")
        return [str(error)], [], None
    covers = {}
    for point in points:
        key = (point.file, point.name)
        covers[key] = covers.get(key, 0) + point.count

    found, problems = assertions()
    failures += problems
    for (file, label), implication in sorted(found.items()):
        if implication and (file, label + SUFFIX) not in covers:
            failures.append(f"assertion {label} in {file} has no antecedent cover in the data")
    for file, name in sorted(covers):
        if not name.endswith(SUFFIX) or (file, name[:-len(SUFFIX)]) not in found:
            failures.append(f"cover {name} in {file} belongs to no assertion of its file")

    unhit = []
    waived = 0
    for key in sorted(covers):
        count = covers[key]
        stem = Path(key[0]).stem
        label = key[1][:-len(SUFFIX)]
        where = f"{stem}.{label}"
        if label in listed.get(stem, ()):
            state = "LISTED" if count == 0 else "HIT   "
            waived += count == 0
            if count:
                failures.append(f"antecedent of {where} is listed as never hit but was hit")
        else:
            state = "HIT   " if count else "UNHIT "
            if not count:
                unhit.append(where)
        say(f"  {state} {count:>9} {where}")
    stems = {Path(file).stem: file for file, _ in found}
    for stem, labels in sorted(listed.items()):
        for label in sorted(labels):
            if (stems.get(stem), label + SUFFIX) not in covers:
                failures.append(f"{PLAN.relative_to(ROOT)} lists {stem}.{label}, which has no "
                                "antecedent cover in the data")
    hit = sum(1 for count in covers.values() if count)
    say(f"{len(found)} assertions, {sum(found.values())} with an antecedent; {hit} of "
        f"{len(covers)} antecedent covers hit, {len(unhit)} never hit, {waived} listed as "
        f"never hit in {PLAN.relative_to(ROOT)} ({SECTION})")
    write_runs(covers)
    return failures, unhit, f"{hit}/{len(covers)} antecedents"
