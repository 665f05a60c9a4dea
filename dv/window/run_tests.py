#!/usr/bin/env python3
"""Test runner of make test-window: the window model's tests, then every case on every build."""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
CASES = ROOT / "dv" / "window" / "tests" / "cases"
KNOWN = ROOT / "dv" / "known_failures.txt"

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
    # The joined build compiles the whole decoder and its cases run for seconds, so compile time
    # wins: the run-once construction code at -O0 and the rest at -O1, as in the decoder's runner
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
WINDOW_FILES = ["-f", "rtl/cbp_window.f", "-f", "rtl/cbp_window_chk.f"]
DECODER_FILES = ["-f", "rtl/cbp.f", "-f", "rtl/cbp_chk.f"]


def joined_files():
    """The decoder's files, then the front end's files that the decoder does not share."""
    shared = set((ROOT / "rtl" / "cbp.f").read_text().split())
    own = [line for line in (ROOT / "rtl" / "cbp_window.f").read_text().split()
           if line not in shared]
    return DECODER_FILES + own + ["-f", "rtl/cbp_window_chk.f", "-f", "dv/window/tb/joined.f"]

# Builds of the testbench: lanes of the build, cases it runs, top and sources
BUILDS = {
    "default": {"lanes": 64, "kind": "standalone", "top": "tb_window_top", "defines": [],
                "files": WINDOW_FILES + ["-f", "dv/window/tb/files.f"]},
    "lanes2": {"lanes": 2, "kind": "standalone", "top": "tb_window_top",
               "defines": ["+define+CBP_LANES=2"],
               "files": WINDOW_FILES + ["-f", "dv/window/tb/files.f"]},
    "joined": {"lanes": 64, "kind": "joined", "top": "tb_window_joined", "defines": [],
               "files": None},
}
COVERAGE_DIR = "build/cov/window"
BUILD_TIMEOUT = 3600
CASE_TIMEOUT = 900
PYTEST_TIMEOUT = 1200

TYPES = {"x": 0, "z": 1}
FATES = {"normal", "missing", "rejected", "malformed", "late", "cut"}


class Result:
    def __init__(self, name, passed, detail):
        self.name = name
        self.passed = passed
        self.detail = detail

    def line(self):
        return f"{self.name}: {'PASS' if self.passed else 'FAIL'} {self.detail}".rstrip()


def run(command, log, timeout, env=None):
    """Runs a command with its output in a log file and returns (exit code, output)."""
    log.parent.mkdir(parents=True, exist_ok=True)
    try:
        process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace",
                                   start_new_session=True, env=env)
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


def last_error(output):
    lines = [line for line in output.splitlines()
             if re.search(r"error|fail|fatal|timed out|cannot", line, re.IGNORECASE)]
    return lines[-1].strip() if lines else "no message"


# Case files for the testbench. The JSON case is turned into plain text files, one record a
# line, because the testbench reads text.

def kind_of(value):
    if isinstance(value, str):
        return TYPES[value]
    return int(value) & 1


def word(value):
    if isinstance(value, str):
        return value.lower()
    return f"{int(value):016x}"


def hex32(value):
    return f"{int(value):x}"


def host_line(segment, command):
    name, args = command[0], command[1:]
    if name in ("write", "write_err"):
        fields = [hex32(args[0]), hex32(args[1])]
    elif name == "write_strobe":
        fields = [hex32(a) for a in args[:3]]
    elif name == "burst":
        gaps, writes, reads = args[0], args[1], args[2]
        fields = [str(int(g)) for g in gaps] + [str(len(writes)), str(len(reads))]
        for request in writes + reads:
            fields += [hex32(a) for a in request]
    elif name in ("read", "write_strb"):
        fields = [hex32(a) for a in args[:3]]
    elif name == "read_err":
        fields = [hex32(args[0])]
    elif name == "read_drained":
        fields = [hex32(args[0])]
    elif name == "read_min":
        fields = [hex32(args[0]), hex32(args[1])]
    elif name == "wait_status":
        fields = [hex32(args[0]), hex32(args[1]), str(int(args[2]))]
    elif name in ("wait_reg", "overlap"):
        fields = [hex32(args[0]), hex32(args[1]), hex32(args[2]), str(int(args[3]))]
    elif name in ("idle", "wait_rounds", "irq"):
        fields = [str(int(args[0]))]
    elif name in ("wait_syn", "wait_commit"):
        fields = [str(kind_of(args[0])), str(int(args[1]))]
    elif name == "wait_done":
        fields = []
    else:
        raise ValueError(f"unknown host command {name}")
    return " ".join([str(segment), name] + fields)


def point_fields(at):
    if at is None:
        return ["none"]
    if at == "host_done":
        return ["host_done"]
    if "round" in at:
        return ["round", str(at["round"]), str(at["beat"])]
    if "syn" in at and "plus" in at:
        return ["synplus", str(kind_of(at["syn"])), str(at["index"]), str(at["plus"])]
    for stream in ("syn", "cor", "commit"):
        if stream in at:
            return [stream, str(kind_of(at[stream])), str(at["index"]), str(at["beat"])]
    if "after_reset" in at:
        return ["after", str(at["after_reset"])]
    if "host" in at:
        return ["host", str(at["host"]), str(at["plus"])]
    raise ValueError(f"unknown reset point {at}")


def write_case(case, folder):
    """Writes the text files of one case into folder."""
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.iterdir():
        if old.is_file():
            old.unlink()
    segments = case["segments"]
    settings = [f"seed {case['seed']}", f"max_cycles {case['max_cycles']}",
                f"syn_ready {case.get('syn_ready', 100)}",
                f"commit_ready {case.get('commit_ready', 100)}"]
    lines = {name: [] for name in ("segments", "access", "host", "rounds", "windows",
                                   "responses", "commits")}
    for s, segment in enumerate(segments):
        reset = segment.get("reset") or {}
        decoder = segment.get("decoder") or {}
        at = reset.get("at") if s > 0 else None
        if s > 0 and at is None:
            raise ValueError(f"segment {s} has no reset point")
        flush_after = decoder.get("flush_after", [-1, 0])
        lines["segments"].append(" ".join(
            [str(reset.get("cycles", 1)), str(int(segment.get("complete", True))),
             str(decoder.get("flush_delay", 40)), str(int(flush_after[0])), str(int(flush_after[1])),
             str(int(bool(decoder.get("flush_extra", False))))] + point_fields(at)))
        access = reset.get("access")
        if access:
            write, read = access["write"], access["read"]
            lines["access"].append(" ".join([str(s), hex32(write[0]), hex32(write[1]),
                                             hex32(read[0]), hex32(read[1]), hex32(read[2])]))
        for command in segment.get("host", []):
            lines["host"].append(host_line(s, command))
        for item in segment.get("rounds", []):
            beats = [word(b) for b in item["beats"]]
            lines["rounds"].append(" ".join([str(s), str(item.get("gap", 0)),
                                             f"{int(item.get('tuser', 0)):x}", str(len(beats))]
                                            + beats))
        expect = segment.get("expect", {})
        for name, kind in TYPES.items():
            for k, packet in enumerate(expect.get("syn", {}).get(name, [])):
                lines["windows"].append(" ".join(
                    [str(s), str(kind), str(k), str(int(packet["slot"]))]
                    + [word(b) for b in packet["beats"]]))
            for k, packet in enumerate(expect.get("commit", {}).get(name, [])):
                offer = packet.get("offer", [0, -1])
                lines["commits"].append(" ".join(
                    [str(s), str(kind), str(k), word(packet["status"]),
                     word(packet["status_mask"]), str(int(offer[0])), str(int(offer[1]))]
                    + [word(b) for b in packet["frame"]]))
            for k, answer in enumerate(decoder.get(name, [])):
                fate = answer.get("fate", "normal")
                if fate not in FATES:
                    raise ValueError(f"unknown fate {fate}")
                columns = [word(c) for c in answer.get("columns", [0] * 24)]
                after = answer.get("after", [-1, 0])
                lines["responses"].append(" ".join(
                    [str(s), str(kind), str(k), fate, str(answer["delay"]),
                     str(int(answer.get("converged", 0))), str(answer.get("beats", 25)),
                     str(int(bool(answer.get("extra", False)))), str(int(answer.get("stall", 0))),
                     str(int(after[0])), str(int(after[1])), str(int(answer.get("age", -1)))]
                    + columns))

    if case.get("kind") == "joined":
        write_joined(case, folder, settings)
    for name, content in lines.items():
        (folder / f"{name}.txt").write_text("".join(line + "\n" for line in content))
    (folder / "settings.txt").write_text("".join(line + "\n" for line in settings))


def write_joined(case, folder, settings):
    """Decoder host script in the decoder testbench's format, table images and codes."""
    setup = case["decoder_setup"]
    writes = setup["writes"]
    budget = 1150
    host = []
    for addr, data in writes[:-1]:
        host.append(f"write {int(addr):02x} {int(data):08x}")
        if int(addr) == 0x20:
            budget = int(data) & 0xFFFF
    for slot, image in enumerate(setup["images"]):
        (folder / f"image_{slot}.txt").write_text("".join(word(w) + "\n" for w in image))
        host += [f"load image_{slot}.txt", "wait_load"]
    if writes:
        addr, data = writes[-1]
        host.append(f"write {int(addr):02x} {int(data):08x}")
    (folder / "decoder_host.txt").write_text("".join(line + "\n" for line in host))
    settings.append(f"budget {budget}")
    # A type's code sits in the slot its window packets carry
    syn = case["segments"][0].get("expect", {}).get("syn", {})
    for name, code in case.get("codes", {}).items():
        packets = syn.get(name, [])
        slot = int(packets[0]["slot"]) if packets else TYPES[name]
        text = [f"Z {code['z']} {code['mb']} {code['nb']}"]
        text += [f"{r} {c} {s}" for r, c, s in code["blocks"]]
        for bank in (0, 1):
            (folder / f"code_{bank}_{slot}.txt").write_text("\n".join(text) + "\n")
    logical = case.get("logical")
    if logical:
        settings.append(f"logical {logical['experiments']} {logical['failures']} "
                        f"{logical['scored']}")


# Builds and runs

def environment():
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.setdefault("OBJCACHE", "ccache")
    return env


def decoder_only_files():
    shared = set((ROOT / "rtl" / "cbp_window.f").read_text().split())
    return [line for line in (ROOT / "rtl" / "cbp.f").read_text().split()
            if line.endswith(".sv") and line not in shared]


def coverage_config(out, build):
    """Verilator control file that instruments only the front end's shipped sources for line
    coverage. The testbench, the checkers and, in the joined build, the decoder's own sources
    are left out, because make coverage measures the decoder on its own runs. Cover points
    stay on in every file."""
    path = out / f"coverage_{build}.vlt"
    patterns = ["*dv/*", "*rtl/chk/*", "*rtl/window/chk/*"]
    if BUILDS[build]["kind"] == "joined":
        patterns += [f"*{name}" for name in decoder_only_files()]
    lines = ["`verilator_config"] + [f'coverage_off -file "{pattern}"' for pattern in patterns]
    path.write_text("\n".join(lines) + "\n")
    return [str(path)]


def build_tb(out, build, jobs, coverage=False):
    spec = BUILDS[build]
    obj = out / f"obj_{build}"
    obj.mkdir(parents=True, exist_ok=True)
    log = out / "logs" / f"tb_{build}_build.log"
    extra = []
    if coverage:
        extra = COVERAGE_FLAGS + coverage_config(out, build)
    code, output = run(VERILATOR + extra + ["--build-jobs", str(jobs), "-Mdir", str(obj),
                                            "--top-module", spec["top"]] + spec["defines"] +
                       (spec["files"] or joined_files()), log,
                       BUILD_TIMEOUT, environment())
    if code != 0:
        return None, f"testbench build failed: {last_error(output)}"
    return obj / f"V{spec['top']}", ""


def pytest_model(out):
    log = out / "logs" / "pytest.log"
    code, output = run([sys.executable, "-m", "pytest", "-q", "dv/window/model"], log,
                       PYTEST_TIMEOUT)
    name = "window/pytest dv/window/model"
    if code == 0:
        summary = [line for line in output.splitlines() if " passed" in line]
        return Result(name, True, summary[-1].strip("= ") if summary else "")
    if code == 5:
        return Result(name, False, "no tests collected")
    return Result(name, False, f"exit {code}, see {log.relative_to(ROOT)}")


def coverage_file(out, build, case_name):
    return out / "dat" / build / f"{case_name}.dat"


def run_case(out, binary, build, case, path, coverage=False):
    name = f"window/{build}/{case['name']}"
    folder = out / "cases" / build / case["name"]
    try:
        write_case(case, folder)
    except (KeyError, ValueError, TypeError, IndexError) as error:
        return Result(name, False, f"case file {path.name}: {error!r}")
    log = out / "logs" / build / f"{case['name']}.log"
    plusargs = []
    if coverage:
        dat = coverage_file(out, build, case["name"])
        dat.parent.mkdir(parents=True, exist_ok=True)
        dat.unlink(missing_ok=True)
        plusargs = [f"+verilator+coverage+file+{dat}"]
    code, output = run([str(binary), f"+case={folder}", "+verilator+rand+reset+2",
                        f"+verilator+seed+{max(1, int(case['seed']))}"] + plusargs, log,
                       CASE_TIMEOUT)
    tag = f"{case['name']}: "
    lines = [line for line in output.splitlines() if line.startswith(tag)]
    notes = [line[len(tag):] for line in lines if "PASS" not in line and "FAIL" not in line]
    if code == 0 and lines and lines[-1].startswith(f"{tag}PASS"):
        detail = lines[-1].split("PASS", 1)[1].strip()
        checks = ["register_check"] + (["decoder_check"] if BUILDS[build]["kind"] == "joined" else [])
        for module in checks:
            passed, summary = trace_check(out, build, case, path, folder, module)
            if not passed:
                return Result(name, False, summary)
            notes.append(summary)
        if notes:
            detail += f" ({', '.join(notes)})"
        return Result(name, True, detail)
    if lines and "FAIL" in lines[-1]:
        return Result(name, False, lines[-1].split("FAIL", 1)[1].strip())
    return Result(name, False, f"exit {code}: {last_error(output)}")


def trace_check(out, build, case, path, folder, module):
    """A check of the traces that the testbench wrote into the case folder: the register reads
    against the port events (register_check) or, behind cbp_top, the corrections against the
    decoder's model (decoder_check)."""
    log = out / "logs" / build / f"{case['name']}_{module}.log"
    code, output = run([sys.executable, "-m", f"dv.window.model.{module}", str(path), str(folder)],
                       log, CASE_TIMEOUT)
    tag = f"{case['name']}: "
    lines = [line for line in output.splitlines() if line.startswith(tag)]
    if code == 0 and lines and lines[-1].startswith(f"{tag}PASS"):
        return True, lines[-1].split("PASS", 1)[1].strip()
    if lines and "FAIL" in lines[-1]:
        return False, lines[-1].split("FAIL", 1)[1].strip()
    return False, f"{module} exit {code}: {last_error(output)}"


def read_cases(folder, patterns):
    cases = []
    problems = []
    for path in sorted(folder.glob("*.json")):
        if patterns and not any(fnmatch.fnmatch(path.stem, p) for p in patterns):
            continue
        try:
            case = json.loads(path.read_text())
            case.setdefault("name", path.stem)
            cases.append((case, path))
        except (OSError, ValueError) as error:
            problems.append(Result(f"window/{path.stem}", False, f"unreadable case: {error}"))
    return cases, problems


def read_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                fields = line.split(None, 1)
                known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


def known_reason(known, name):
    """A failure is known by its full name or by window/<case> for every build."""
    if name in known:
        return known[name]
    parts = name.split("/")
    if len(parts) == 3:
        return known.get(f"{parts[0]}/{parts[2]}")
    return None


def write_manifest(out, results, known, complete):
    """Every case run with its verdict and data file, for dv/cov/report.py."""
    lines = [f"complete {int(complete)}"]
    for result in sorted(results, key=lambda r: r.name):
        parts = result.name.split("/")
        if len(parts) != 3:
            continue
        verdict = "PASS" if result.passed else "FAIL"
        if not result.passed and known_reason(known, result.name) is not None:
            verdict = "KNOWN"
        dat = coverage_file(out, parts[1], parts[2])
        lines.append(f"run {result.name} {verdict} {dat.relative_to(ROOT)}")
    # Builds that failed to compile have no case results, so the report finds their cases
    # missing
    (out / "manifest.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--builds", default="default lanes2 joined")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--build-dir", default=None,
                        help="folder for the testbench builds, case files and logs (build/window, "
                        f"or {COVERAGE_DIR} with --coverage)")
    parser.add_argument("--cases", default="",
                        help="comma-separated case names or patterns; only these cases run")
    parser.add_argument("--case-dir", default=str(CASES.relative_to(ROOT)),
                        help="folder of the JSON cases")
    parser.add_argument("--no-pytest", action="store_true", help="skip the model's tests")
    parser.add_argument("--coverage", action="store_true",
                        help="instrumented builds with line, branch and cover data per case")
    args = parser.parse_args()
    out = (ROOT / (args.build_dir or (COVERAGE_DIR if args.coverage else "build/window"))).resolve()
    builds = args.builds.split()
    for build in builds:
        if build not in BUILDS:
            parser.error(f"unknown build {build}")
    patterns = [p for p in args.cases.split(",") if p]
    complete = not patterns and args.case_dir == str(CASES.relative_to(ROOT)) and \
        sorted(builds) == sorted(BUILDS)
    if args.coverage:
        # stale data of an earlier run must not count
        for stale in [out / "manifest.txt"] + sorted((out / "dat").rglob("*.dat")):
            stale.unlink(missing_ok=True)

    case_dir = (ROOT / args.case_dir).resolve()
    cases, results = read_cases(case_dir, patterns)
    for result in results:
        print(result.line(), flush=True)
    if not cases and not patterns:
        results.append(Result("window/cases", False, f"no case in {args.case_dir}"))
        print(results[-1].line(), flush=True)

    # The builds run one after the other, each with every job. The model's tests run beside the
    # first build and a build's cases start as soon as it is done, to fill the single-threaded
    # stretches of the next build (Verilator's own pass and the link).
    jobs = max(1, args.jobs)
    selected = {build: [(c, p) for c, p in cases
                        if c.get("kind", "standalone") == BUILDS[build]["kind"]
                        and int(c.get("lanes", 64)) <= BUILDS[build]["lanes"]]
                for build in builds}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        checks = [] if args.no_pytest else [pool.submit(pytest_model, out)]
        broken = []
        runs = []
        for build in builds:
            if not selected[build]:
                continue
            binary, error = build_tb(out, build, jobs, args.coverage)
            if binary is None:
                broken.append(Result(f"window/{build}", False, error))
                continue
            runs += [pool.submit(run_case, out, binary, build, c, p, args.coverage)
                     for c, p in selected[build]]
        for future in checks:
            results.append(future.result())
            print(results[-1].line(), flush=True)
        for result in broken:
            results.append(result)
            print(results[-1].line(), flush=True)
        for future in runs:
            results.append(future.result())
            print(results[-1].line(), flush=True)

    known = read_known()
    if args.coverage:
        write_manifest(out, results, known, complete)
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
