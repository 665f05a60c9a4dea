#!/usr/bin/env python3
"""Test runner of make test: model unit tests, unit testbenches, then every case on every build."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import signal
import subprocess
import sys
import traceback
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
UNITS = ["rotator", "cn_array", "vn_array"]
BUILD_PARAMS = {
    "default": ["-GRELAY=1", "-GPOSTERIOR_EXPORT=1"],
    "minimal": ["-GRELAY=0", "-GPOSTERIOR_EXPORT=0"],
}
VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
    # The construction code of the covergroups is huge and runs once, so it is compiled at -O0
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
]
# These two unit testbenches run for seconds but take minutes to compile, so their C++ is built
# at -O0. The vn_array testbench would run longer at -O0 than its build saves.
QUICK_UNITS = ("rotator", "cn_array")
BUILD_TIMEOUT = 2400
GENERATE_TIMEOUT = 1800
CASE_TIMEOUT = 600
COVERAGE = False


class Result:
    def __init__(self, name, passed, detail):
        self.name = name
        self.passed = passed
        self.detail = detail

    def line(self):
        return f"{self.name}: {'PASS' if self.passed else 'FAIL'} {self.detail}".rstrip()


def run(command, log, timeout, cwd=ROOT):
    """Runs a command with its output in a log file and returns (exit code, output)."""
    log.parent.mkdir(parents=True, exist_ok=True)
    try:
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace",
                                   start_new_session=True)
    except FileNotFoundError as missing:
        log.write_text(f"cannot run: {missing}\n")
        return -2, f"cannot run: {missing}\n"
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        # The compilers run in children of the command, so the whole group is stopped
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        code, output = -1, (output or "") + f"\ntimed out after {timeout} s\n"
    log.write_text(output)
    return code, output


def coverage_file(name):
    return BUILD / "dat" / f"{name}.dat"


def coverage_plusarg(name):
    """Coverage data file of one run, or nothing when the run is not instrumented."""
    if not COVERAGE:
        return []
    path = coverage_file(name)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.unlink(missing_ok=True)
    return [f"+verilator+coverage+file+{path}"]


def read_manifest():
    """Runs of the last coverage run: (complete, {build: binary stamp}, {name: line})."""
    path = BUILD / "manifest.txt"
    complete, stamps, runs = False, {}, {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if fields[:1] == ["complete"]:
                complete = fields[1] == "1"
            elif fields[:1] == ["binary"]:
                stamps[fields[1]] = fields[2]
            elif fields[:1] == ["run"]:
                runs[fields[1]] = line
    return complete, stamps, runs


def write_manifest(results, known, complete, stamps):
    """Lists every run with its verdict and data file for dv/cov/report.py. A run of selected
    cases updates the list of the last run, whose data stays valid only while the testbench
    binary of its build is unchanged."""
    old_complete, old_stamps, runs = read_manifest()
    if not complete:
        complete = old_complete
        for build, stamp in stamps.items():
            runs.pop(build, None)
            if old_stamps.get(build) != stamp:
                stale = [name for name in runs if name.startswith(f"{build}/")]
                complete = complete and not stale
                for name in stale:
                    del runs[name]
        stamps = {**old_stamps, **stamps}
    else:
        runs = {}
    for result in results:
        if result.name.startswith("pytest"):
            continue
        verdict = "PASS" if result.passed else "FAIL"
        if not result.passed and known_reason(known, result.name) is not None:
            verdict = "KNOWN"
        path = coverage_file(result.name).relative_to(ROOT)
        runs[result.name] = f"run {result.name} {verdict} {path}"
    lines = [f"complete {int(complete)}"]
    lines += [f"binary {build} {stamp}" for build, stamp in sorted(stamps.items())]
    lines += [runs[name] for name in sorted(runs)]
    (BUILD / "manifest.txt").write_text("\n".join(lines) + "\n")


def source_fingerprint():
    """Hash of every file under rtl/ and dv/, which decide a test's verdict."""
    digest = hashlib.sha256()
    for folder in ("rtl", "dv"):
        for path in sorted((ROOT / folder).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(ROOT)).encode() + b"\0")
                digest.update(path.read_bytes())
    return digest.hexdigest()


def read_results(folder):
    """Verdicts of the last runs in folder as {name: passed}, kept only while the sources are
    those of the run."""
    path = folder / "results.txt"
    if not path.exists():
        return {}
    lines = path.read_text().splitlines()
    if not lines or lines[0] != f"fingerprint {source_fingerprint()}":
        return {}
    results = {}
    for line in lines[1:]:
        fields = line.split()
        if len(fields) == 2 and fields[1] in ("PASS", "FAIL"):
            results[fields[0]] = fields[1] == "PASS"
    return results


def write_results(results, fingerprint):
    """Adds the verdicts of this run to results.txt, which the mutant runner reads to skip
    reference runs of tests that passed on the same sources."""
    old = read_results(BUILD) if fingerprint == source_fingerprint() else {}
    verdicts = {**old, **{result.name: result.passed for result in results}}
    lines = [f"fingerprint {fingerprint}"]
    lines += [f"{name} {'PASS' if passed else 'FAIL'}" for name, passed in sorted(verdicts.items())]
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "results.txt").write_text("\n".join(lines) + "\n")


def last_error(output):
    lines = [line for line in output.splitlines() if re.search(r"error|fail|fatal|timed out|cannot",
                                                              line, re.IGNORECASE)]
    return lines[-1].strip() if lines else "no message"


def pytest_model():
    log = BUILD / "tb" / "logs" / "pytest.log"
    code, output = run([sys.executable, "-m", "pytest", "-q", "dv/model"], log, BUILD_TIMEOUT)
    if code == 0:
        summary = [line for line in output.splitlines() if " passed" in line]
        return Result("pytest dv/model", True, summary[-1].strip("= ") if summary else "")
    if code == 5:
        return Result("pytest dv/model", False, "no tests collected")
    return Result("pytest dv/model", False, f"exit {code}, see {log.relative_to(ROOT)}")


def unit_test(unit, jobs):
    name = f"unit/{unit}"
    files = ROOT / "dv" / "unit" / unit / "files.f"
    if not files.exists():
        return Result(name, False, f"missing {files.relative_to(ROOT)}")
    obj = BUILD / "tb" / "unit" / unit
    obj.mkdir(parents=True, exist_ok=True)
    log = BUILD / "tb" / "logs" / f"unit_{unit}_build.log"
    verilator = VERILATOR
    if unit in QUICK_UNITS:
        quick = {"OPT_FAST=-O1": "OPT_FAST=-O0", "OPT_GLOBAL=-O1": "OPT_GLOBAL=-O0"}
        verilator = [quick.get(arg, arg) for arg in VERILATOR]
    code, output = run(verilator + ["--build-jobs", str(jobs), "-Mdir", str(obj), "--top-module",
                                    f"tb_{unit}", "-f", str(files.relative_to(ROOT))], log,
                       BUILD_TIMEOUT)
    if code != 0:
        return Result(name, False, f"build failed: {last_error(output)}")
    log = BUILD / "tb" / "logs" / f"unit_{unit}.log"
    code, output = run([str(obj / f"Vtb_{unit}"), "+verilator+rand+reset+2", "+verilator+seed+1"]
                       + coverage_plusarg(f"unit/{unit}"), log, CASE_TIMEOUT)
    passed = code == 0 and "PASS" in output and "FAIL" not in output
    if passed:
        pass_lines = [line for line in output.splitlines() if "PASS" in line]
        return Result(name, True, pass_lines[-1].split("PASS", 1)[1].strip(" ,"))
    return Result(name, False, f"exit {code}: {last_error(output)}")


def build_tb(build, jobs):
    obj = BUILD / "tb" / f"obj_{build}"
    obj.mkdir(parents=True, exist_ok=True)
    log = BUILD / "tb" / "logs" / f"tb_{build}_build.log"
    code, output = run(VERILATOR + ["--build-jobs", str(jobs), "-Mdir", str(obj), "--top-module",
                                    "tb_top"] + BUILD_PARAMS[build] +
                       ["-f", "rtl/cbp.f", "-f", "rtl/cbp_chk.f", "-f", "dv/tb/files.f"], log,
                       BUILD_TIMEOUT)
    if code != 0:
        return None, f"testbench build failed: {last_error(output)}"
    return obj / "Vtb_top", ""


def generate_cases(builds, patterns):
    """Writes the cases of every build in one process, so that the model's code and layout caches
    serve both builds. Returns {build: (cases, error)}."""
    log = BUILD / "tb" / "logs" / "cases.log"
    command = [sys.executable, str(Path(__file__).resolve()), "--write-cases",
               str((BUILD / "cases").relative_to(ROOT)), "--builds", " ".join(builds),
               "--cases", ",".join(patterns)]
    code, output = run(command, log, GENERATE_TIMEOUT * len(builds))
    done = set(re.findall(r"^cases (\S+): written$", output, re.MULTILINE))
    generated = {}
    for build in builds:
        if build not in done:
            # The lines of both builds share one log, so the build's own failure line is reported
            own = re.findall(rf"^cases {build}: failed.*$", output, re.MULTILINE)
            reason = own[-1] if own else last_error(output)
            generated[build] = (None, f"case generation failed: exit {code}: {reason}")
            continue
        out = BUILD / "cases" / build
        cases = sorted(path for path in out.iterdir() if (path / "host.txt").exists()
                       and (not patterns or any(fnmatch.fnmatch(path.name, p) for p in patterns)))
        if not cases and not patterns:
            generated[build] = (None, "case generation wrote no case")
            continue
        generated[build] = (cases, "")
    return generated


def write_cases(out, builds, patterns):
    """Child process of generate_cases. A build whose generation fails does not stop the next."""
    sys.path.insert(0, str(ROOT))
    from dv.model import cases as case_model  # pylint: disable=import-outside-toplevel
    failed = False
    for build in builds:
        argv = ["--out", str(Path(out) / build), "--build", build]
        if patterns:
            argv += ["--only", ",".join(patterns)]
        try:
            case_model.main(argv)
        except SystemExit as stop:
            if stop.code not in (None, 0):
                print(f"cases {build}: failed: {stop.code}", flush=True)
                failed = True
                continue
        except Exception as error:  # pylint: disable=broad-except
            traceback.print_exc()
            print(f"cases {build}: failed: {error!r}", flush=True)
            failed = True
            continue
        print(f"cases {build}: written", flush=True)
    return 1 if failed else 0


def settings_seed(case):
    try:
        for line in (case / "settings.txt").read_text().splitlines():
            fields = line.split()
            if len(fields) == 2 and fields[0] == "seed":
                return max(1, int(fields[1]))
    except (OSError, ValueError):
        pass
    return 1


def run_case(binary, build, case):
    name = f"{build}/{case.name}"
    log = BUILD / "tb" / "logs" / build / f"{case.name}.log"
    code, output = run([str(binary), f"+case={case}", "+verilator+rand+reset+2",
                        f"+verilator+seed+{settings_seed(case)}"] + coverage_plusarg(name), log,
                       CASE_TIMEOUT)
    results = [line for line in output.splitlines() if line.startswith(f"{case.name}: ")]
    latency = [line.split(": ", 1)[1] for line in results if "latency" in line.split(": ", 1)[1]]
    if code == 0 and results and results[-1].startswith(f"{case.name}: PASS"):
        detail = results[-1].split("PASS", 1)[1].strip()
        if latency:
            detail += f" ({', '.join(latency)})"
        return Result(name, True, detail)
    if results and "FAIL" in results[-1]:
        return Result(name, False, results[-1].split("FAIL", 1)[1].strip())
    return Result(name, False, f"exit {code}: {last_error(output)}")


def read_known():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                fields = line.split(None, 1)
                known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


def known_reason(known, name):
    if name in known:
        return known[name]
    short = name.split("/", 1)[-1]
    return known.get(short)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--builds", default="default minimal")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--cases", default="",
                        help="comma-separated case names or patterns; only these cases run")
    parser.add_argument("--no-units", action="store_true",
                        help="skip the model tests and the unit testbenches")
    parser.add_argument("--coverage", action="store_true",
                        help="instrumented build in build/cov with line, branch and cover data")
    parser.add_argument("--write-cases", metavar="FOLDER", help=argparse.SUPPRESS)
    args = parser.parse_args()
    patterns = [p for p in args.cases.split(",") if p]
    if args.write_cases:
        return write_cases(args.write_cases, args.builds.split(), patterns)
    global BUILD, COVERAGE
    COVERAGE = args.coverage
    if COVERAGE:
        BUILD = ROOT / "build" / "cov"
        VERILATOR.extend(COVERAGE_FLAGS)
        # the instrumented constructors compile far slower than the plain build
        global BUILD_TIMEOUT
        BUILD_TIMEOUT *= 2
    full = not patterns and not args.no_units and sorted(args.builds.split()) == sorted(BUILD_PARAMS)
    if COVERAGE and full:
        # stale data of an earlier run must not count
        for path in [BUILD / "manifest.txt"] + sorted((BUILD / "dat").rglob("*.dat")):
            path.unlink(missing_ok=True)
    builds = args.builds.split()
    for build in builds:
        if build not in BUILD_PARAMS:
            parser.error(f"unknown build {build}")

    # taken before anything is built, so an edit during the run is never credited to it
    fingerprint = source_fingerprint()
    results = []
    stamps = {}
    # The top-level builds dominate, the unit testbenches are small
    unit_jobs = 2
    build_jobs = max(1, args.jobs // len(builds))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # The case generation and the testbench builds are the long poles, so they start first
        # and the first build's cases can run while the second build compiles
        generated = pool.submit(generate_cases, builds, patterns)
        binaries = {build: pool.submit(build_tb, build, build_jobs) for build in builds}
        checks = []
        if not args.no_units:
            checks = [pool.submit(pytest_model)]
            checks += [pool.submit(unit_test, unit, unit_jobs) for unit in UNITS]

        runs = []
        for build in builds:
            binary, build_error = binaries[build].result()
            if binary is not None and binary.exists():
                stamps[build] = str(binary.stat().st_mtime_ns)
            cases, case_error = generated.result()[build]
            if binary is None or cases is None:
                results.append(Result(f"{build}", False, build_error or case_error))
                print(results[-1].line(), flush=True)
                continue
            # the long soak runs go first, so that none of them is left alone at the end
            cases.sort(key=lambda case: not case.name.startswith("soak_"))
            runs += [pool.submit(run_case, binary, build, case) for case in cases]

        for future in checks:
            results.append(future.result())
            print(results[-1].line(), flush=True)
        for future in runs:
            results.append(future.result())
            print(results[-1].line(), flush=True)

    known = read_known()
    if COVERAGE:
        write_manifest(results, known, full, stamps)
    write_results(results, fingerprint)
    passed = sum(result.passed for result in results)
    failed = len(results) - passed
    unexpected = 0
    for result in results:
        reason = known_reason(known, result.name)
        if not result.passed and reason is not None:
            print(f"KNOWN {result.name}: {reason}")
        elif not result.passed:
            unexpected += 1
        elif reason is not None:
            print(f"KNOWN {result.name} passes now: {reason}")
    if unexpected:
        print(f"{unexpected} failures are not in dv/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
