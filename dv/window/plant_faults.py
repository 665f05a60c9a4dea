#!/usr/bin/env python3
"""Plants each fault of dv/window/faults.tsv in a scratch copy of the RTL and checks that the
assertion named in its row fires in its case."""

import argparse
import concurrent.futures
import csv
import importlib.util
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "window" / "faults.tsv"
# Every assertion that fires is wanted, not only the first, so the run goes on after an error
ERROR_LIMIT = 10000
FIRED_RE = re.compile(r"Assertion failed in (\S+?):")


def mutant_runner():
    """The copy, edit and build steps of dv/mutants/run.py."""
    spec = importlib.util.spec_from_file_location("mutant_run", ROOT / "dv" / "mutants" / "run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def fired_labels(output):
    """Assertion labels that fired, without the hierarchy or generate index."""
    return sorted({hier.split(".")[-1] for hier in FIRED_RE.findall(output)})


def plant(runner, rows, out, jobs):
    """Builds one edit and runs every row that uses it. Returns one result line per row."""
    first = rows[0]
    folder = out / first["id"]
    runner.prepare_copy(folder)
    note = runner.apply_mutant(folder, dict(first, line="0"))
    if note.startswith("line gone"):
        return [f"{row['id']} {row['assertion']}: NOT RUN, line not found in {row['file']}"
                for row in rows]
    binary, error = runner.build(folder, "window", "window", jobs)
    if binary is None:
        return [f"{row['id']} {row['assertion']}: NOT RUN, {error}" for row in rows]

    results = []
    for row in rows:
        caught = []
        seen = []
        for name in row["case"].split(","):
            problem = runner.write_window_case(name)
            if problem:
                results.append(f"{row['id']} {row['assertion']}: NOT RUN, {problem}")
                break
            case = runner.OUT / "cases" / "window" / name
            log = folder / f"{row['id']}_{name}.log"
            code, output = runner.run_tests.run(
                [str(binary), f"+case={case}", "+verilator+rand+reset+2",
                 f"+verilator+seed+{runner.run_tests.settings_seed(case)}",
                 f"+verilator+error+limit+{ERROR_LIMIT}"], log, runner.RUN_TIMEOUT, cwd=folder)
            labels = fired_labels(output)
            seen += labels
            if code == -1:
                seen.append("time-out")
            if row["assertion"] in labels:
                caught.append(name)
        else:
            others = sorted(set(seen) - {row["assertion"]})
            detail = f"others fired: {', '.join(others)}" if others else "nothing else fired"
            if caught:
                results.append(f"{row['id']} {row['assertion']}: CAUGHT in {', '.join(caught)}"
                               f" ({detail})")
            else:
                results.append(f"{row['id']} {row['assertion']}: MISSED ({detail})")
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--ids", default="", help="comma-separated row ids")
    parser.add_argument("--out", type=Path, default=Path("/tmp/cbp_window_faults"),
                        help="scratch folder for the copies, outside the repository")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()

    out = args.out.resolve()
    if out == ROOT or ROOT in out.parents:
        parser.error("the scratch folder must lie outside the repository")
    with args.table.open(newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no fault selected")
        return 1

    runner = mutant_runner()
    runner.OUT = out
    out.mkdir(parents=True, exist_ok=True)
    runner.compile_cache()

    # Rows with the same edit share one build
    edits = {}
    for row in rows:
        edits.setdefault((row["file"], row["old"], row["new"]), []).append(row)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for lines in pool.map(lambda group: plant(runner, group, out, 1), edits.values()):
            for line in lines:
                print(line, flush=True)
            results += lines
    missed = [line for line in results if "CAUGHT" not in line]
    print(f"{len(results) - len(missed)} caught, {len(missed)} missed or not run")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
