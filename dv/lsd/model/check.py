"""Checks a port trace of cbp_lsd_top against the reference model.

Usage: python3 -m dv.lsd.model.check <case folder> <trace> [--lanes N]
"""

import argparse
import os
import sys
from collections import OrderedDict, deque

from . import constants as k
from .block import Block, Events
from .trace import TraceError, read

GROUPS = ("trace", "syndrome path", "flow control", "m_cor timing", "m_cor data", "corrections",
          "registers", "irq", "intent")
SHOWN = 5

OUTPUT_LEVELS = ("s_syn_tready", "m_syn_tvalid", "s_cor_tready", "s_post_tready", "s_cfg_tready",
                 "m_cor_tvalid", "irq")
HANDSHAKE_STREAMS = ("s_syn", "m_syn", "s_cor", "s_post", "s_cfg", "m_cor")
LEVEL_GROUP = {"s_syn_tready": "syndrome path", "m_syn_tvalid": "syndrome path",
               "s_cor_tready": "flow control", "s_post_tready": "flow control",
               "s_cfg_tready": "flow control", "m_cor_tvalid": "m_cor timing", "irq": "irq"}


class Report:
    def __init__(self, groups=GROUPS):
        self.groups = groups
        self.failures = OrderedDict((g, []) for g in groups)
        self.checked = OrderedDict((g, 0) for g in groups)

    def ok(self, group, n=1):
        self.checked[group] += n

    def fail(self, group, stimulus, expected, seen):
        self.checked[group] += 1
        self.failures[group].append((stimulus, expected, seen))

    def print(self, out=sys.stdout):
        for group in self.groups:
            failures = self.failures[group]
            verdict = "FAIL" if failures else "PASS"
            print(f"{group:20s} {verdict}  {self.checked[group]} checks, {len(failures)} failed",
                  file=out)
            for stimulus, expected, seen in failures[:SHOWN]:
                print(f"    stimulus: {stimulus}", file=out)
                print(f"    expected: {expected}", file=out)
                print(f"    seen:     {seen}", file=out)
            if len(failures) > SHOWN:
                print(f"    ... {len(failures) - SHOWN} more", file=out)
        passed = self.passed()
        print("PASS" if passed else "FAIL", file=out)
        return passed

    def passed(self):
        return all(not f for f in self.failures.values()) and any(self.checked.values())


def read_settings(case_dir):
    settings = {}
    with open(os.path.join(case_dir, "case.txt")) as f:
        for line in f:
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, value = line.partition(" ")
                settings[key] = value.strip()
    return settings


def read_intent(case_dir):
    path = os.path.join(case_dir, "intent.txt")
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return [line.split() for line in f if line.strip() and not line.startswith("#")]


def beat_text(beat):
    if beat is None:
        return "no beat"
    data, last, user = beat
    return f"data {data:016x} last {last} user {user:x}"


def entry_text(e):
    if e is None:
        return "no correction"
    a = f", status beat on s_cor in cycle {e.a}" if e.a is not None else ""
    name = k.OUTCOME_NAMES[e.outcome] if e.outcome is not None else "?"
    start = f", job started in cycle {e.start}" if e.start is not None else ""
    return f"correction {e.seq:04x}{a}{start}, outcome {name}"


def run(case_dir, trace_path, lanes=64, until=None):
    report = Report()
    try:
        trace = read(trace_path)
    except (OSError, TraceError) as err:
        report.fail("trace", f"reading {trace_path}", "a complete trace", str(err))
        return report, None
    try:
        series = {name: trace.level_series(name) for name in trace.levels}
    except TraceError as err:
        report.fail("trace", "level signals", "a value in cycle 0 for every signal", str(err))
        return report, None

    block = Block(lanes)
    stalled_syn = 0
    pending_aw, pending_w, pending_b, pending_r = deque(), deque(), deque(), deque()
    started = False
    for x in range(trace.end + 1 if until is None else until):
        rst = series["rst_n"][x]
        if not started:
            if rst:
                if any(x in trace.beats[s] for s in trace.beats) or x in trace.aw or x in trace.ar:
                    report.fail("trace", f"cycle {x}", "a reset before the first handshake",
                                "a handshake")
                continue
            started = True
            power_on = x
        if rst > 1:
            report.fail("trace", f"cycle {x}", "rst_n 0 or 1 after the first reset", "rst_n x")
            rst = 1

        out = block.outputs(x, rst)

        # output levels
        for name in OUTPUT_LEVELS:
            # irq in the first reset cycle still shows the state from before power-on
            if name == "irq" and x == power_on:
                continue
            model = getattr(out, name)
            seen = series[name][x]
            if model == seen:
                report.ok(LEVEL_GROUP[name])
                continue
            context = ""
            if name == "m_cor_tvalid":
                context = f" ({entry_text(block.egress) if block.egress else 'no correction held'})"
            report.fail(LEVEL_GROUP[name], f"cycle {x}{context}", f"{name} {model}",
                        f"{name} {seen}")

        # every handshake has its line and every line its handshake
        for stream in HANDSHAKE_STREAMS:
            both = series[f"{stream}_tvalid"][x] == 1 and series[f"{stream}_tready"][x] == 1
            if both != (x in trace.beats[stream]):
                report.fail("trace", f"cycle {x}, {stream}",
                            "a beat line" if both else "no beat line without valid and ready",
                            "a beat line" if not both else "none")

        # transfers of the cycle
        ev = Events()
        for stream in ("s_syn", "s_cor", "s_post", "s_cfg", "m_syn", "m_cor"):
            beat = trace.beats[stream].get(x)
            if beat is None:
                continue
            if not rst:
                report.fail("trace", f"cycle {x} in reset", f"no transfer on {stream}",
                            beat_text(beat) if len(beat) == 3 else "a configuration beat")
                continue
            setattr(ev, stream, beat)
        if rst and series["s_syn_tvalid"][x] and not series["s_syn_tready"][x]:
            stalled_syn += 1

        # syndrome forwarding
        if rst:
            offered = out.m_syn_beat if out.m_syn_tvalid else None
            if ev.m_syn is not None:
                if offered == ev.m_syn:
                    report.ok("syndrome path")
                else:
                    report.fail("syndrome path", f"cycle {x}, m_syn beat",
                                beat_text(offered), beat_text(ev.m_syn))
                if offered is None:
                    ev.m_syn = None
            elif offered is not None and series["m_syn_tready"][x] and series["m_syn_tvalid"][x]:
                report.fail("trace", f"cycle {x}", "an m_syn beat logged", "none")

            # corrections out
            offered = out.m_cor_beat if out.m_cor_tvalid else None
            if ev.m_cor is not None:
                if offered == ev.m_cor:
                    report.ok("m_cor data")
                else:
                    beat = block.egress_beat if block.egress else None
                    report.fail("m_cor data", f"cycle {x}, beat {beat} of {entry_text(block.egress)}",
                                beat_text(offered), beat_text(ev.m_cor))
                if offered is None:
                    ev.m_cor = None
            elif offered is not None and series["m_cor_tready"][x] and series["m_cor_tvalid"][x]:
                report.fail("trace", f"cycle {x}", "an m_cor beat logged", "none")
            if ev.s_cor is not None and not out.s_cor_tready:
                report.fail("flow control", f"cycle {x}", "no s_cor transfer", beat_text(ev.s_cor))

        # register port
        if not rst:
            pending_aw.clear()
            pending_w.clear()
            pending_b.clear()
            pending_r.clear()
        else:
            if x in trace.ar:
                addr = trace.ar[x]
                value, resp = block.register(addr, x)
                pending_r.append((x, addr, value, resp))
            if x in trace.aw:
                pending_aw.append((x, trace.aw[x]))
            if x in trace.w:
                pending_w.append((x, *trace.w[x]))
            if x in trace.bvalid:
                if not pending_aw or not pending_w:
                    report.fail("registers", f"cycle {x}", "a write response after address and data",
                                "bvalid without both")
                else:
                    _, addr = pending_aw.popleft()
                    _, data, strb = pending_w.popleft()
                    ev.write = (addr, data, strb)
                    pending_b.append((x, addr, data, block.write_response(addr)))
            if x in trace.b:
                if not pending_b:
                    report.fail("registers", f"cycle {x}", "a write response after bvalid",
                                f"response {trace.b[x]}")
                else:
                    when, addr, data, resp = pending_b.popleft()
                    if resp == trace.b[x]:
                        report.ok("registers")
                    else:
                        report.fail("registers", f"write {data:08x} to {addr:02x} in cycle {when}",
                                    f"response {resp}", f"response {trace.b[x]}")
            if x in trace.r:
                if not pending_r:
                    report.fail("registers", f"cycle {x}", "a read response after an address",
                                f"{trace.r[x]}")
                else:
                    when, addr, value, resp = pending_r.popleft()
                    seen = trace.r[x]
                    if (value, resp) == seen:
                        report.ok("registers")
                    else:
                        report.fail("registers", f"read of {addr:02x} accepted in cycle {when}",
                                    f"data {value:08x} response {resp}",
                                    f"data {seen[0]:08x} response {seen[1]}")

        block.advance(x, rst, ev)

    if not started:
        report.fail("trace", "rst_n", "a reset", "rst_n never low")

    # corrections in order
    seen_packets = []
    current = []
    last_cycle = -1
    for x in sorted(trace.beats["m_cor"]):
        beat = trace.beats["m_cor"][x]
        # a reset or a new sequence number ends a packet that never got its tlast
        if current and ((beat[2] & 0xFFFF) != (current[0][2] & 0xFFFF)
                        or 0 in series["rst_n"][last_cycle:x]):
            seen_packets.append(current)
            current = []
        current.append(beat)
        last_cycle = x
        if beat[1]:
            seen_packets.append(current)
            current = []
    whole = [p for p in seen_packets if len(p) == k.COR_BEATS]
    model = block.finished
    for n in range(max(len(whole), len(model))):
        expected = model[n] if n < len(model) else None
        seen = whole[n] if n < len(whole) else None
        if expected is not None and seen is not None and expected.out_beats == seen:
            report.ok("corrections")
            continue
        want = entry_text(expected) if expected else "no further correction"
        got = f"correction {seen[0][2] & 0xFFFF:04x} with outcome {seen[-1][2] >> 17}" \
            if seen else "no further correction"
        report.fail("corrections", f"correction {n} on m_cor", want, got)

    # intent
    outcomes = {}
    for e in model:
        outcomes.setdefault(e.seq, []).append(e.outcome)
    for words in read_intent(case_dir):
        if words[0] == "outcome":
            seq, code = int(words[1], 16), int(words[2])
            got = outcomes.get(seq, [])
            if code in got:
                report.ok("intent")
            else:
                report.fail("intent", f"correction {seq:04x}", f"outcome {k.OUTCOME_NAMES[code]}",
                            ", ".join(k.OUTCOME_NAMES[c] for c in got) or "not sent")
        elif words[0] == "stall" and words[1] == "s_syn":
            if stalled_syn:
                report.ok("intent")
            else:
                report.fail("intent", "s_syn", "a cycle with s_syn_tvalid high and tready low",
                            "none")
        elif words[0] == "count":
            n = k.COUNTER_NAMES.index(words[1])
            if block.tally[n] >= int(words[2]):
                report.ok("intent")
            else:
                report.fail("intent", f"counter {words[1]}", f"at least {words[2]} events",
                            str(block.tally[n]))
        elif words[0] in ("close", "repeat", "late"):
            judge_timing(report, words, model, trace)
        else:
            report.fail("intent", "intent.txt", "outcome, stall, count, close, repeat or late",
                        " ".join(words))
    return report, block


def syndrome_closes(trace, seq):
    """Cycles of the s_syn beats that end a packet numbered seq."""
    closes = []
    first = None
    for x in sorted(trace.beats["s_syn"]):
        _, last, user = trace.beats["s_syn"][x]
        if first is None:
            first = user & 0xFFFF
        if last:
            if first == seq:
                closes.append(x)
            first = None
    return closes


def judge_timing(report, words, model, trace):
    """Intent lines that pin a case to the cycles it was built for."""
    seq = int(words[1], 16)
    entry = next((e for e in model if e.seq == seq), None)
    if entry is None:
        report.fail("intent", f"correction {seq:04x}", "a correction on m_cor", "not sent")
        return
    if words[0] == "close":
        # the syndrome packet ends exactly k cycles before the correction's status beat
        want = entry.a - int(words[2])
        closes = [x for x in syndrome_closes(trace, seq) if x < entry.a]
        seen = closes[-1] if closes else None
        if seen == want:
            report.ok("intent")
        else:
            report.fail("intent", f"syndrome {seq:04x} before status beat in cycle {entry.a}",
                        f"tlast on s_syn in cycle {want}", f"tlast in cycle {seen}")
    elif words[0] == "repeat":
        # a second correction with the job's number is classified while the job runs or waits
        job = next((e for e in model if e.seq == seq and e.start is not None), None)
        others = [e.a for e in model if e.seq == seq and not e.job]
        if job is None:
            report.fail("intent", f"correction {seq:04x}", "a job that starts", "none")
            return
        if words[2] == "running":
            hits = [a for a in others if job.start < a < job.taken]
        else:
            ready = job.export_done if job.export_done is not None else job.start
            hits = [a for a in others if ready < a < job.start]
        if hits:
            report.ok("intent")
        else:
            report.fail("intent", f"job {seq:04x} from cycle {job.start} to {job.taken}",
                        f"another correction {seq:04x} classified while it is {words[2]}",
                        f"classified in cycles {others}")
    else:
        # the first beat comes after the bound of its own captured POST_BUDGET, and no later
        # than the bound chained over the corrections ahead of it
        bound = entry.a + entry.settings.post_budget + 25
        chained = chained_bound(model, entry)
        first = entry.taken + 1
        if bound < first <= chained:
            report.ok("intent")
        else:
            report.fail("intent", f"correction {seq:04x}, status beat in cycle {entry.a}",
                        f"first beat offered in cycles {bound + 1} to {chained}",
                        f"offered in cycle {first}")


def chained_bound(model, entry):
    """Bound B_j of the Deadline section for one correction of the list in arrival order."""
    bound = None
    for n, e in enumerate(model):
        own = e.a + e.settings.post_budget + 25
        freed = all(earlier.left <= e.a for earlier in model[:n])
        bound = own if freed or bound is None else max(own, bound + 25)
        if e is entry:
            return bound
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case")
    parser.add_argument("trace")
    parser.add_argument("--lanes", type=int, default=None)
    args = parser.parse_args(argv)
    lanes = args.lanes
    if lanes is None:
        try:
            lanes = int(read_settings(args.case).get("lanes", "64").split(",")[0])
        except OSError:
            lanes = 64
    report, _ = run(args.case, args.trace, lanes)
    return 0 if report.print() else 1


if __name__ == "__main__":
    raise SystemExit(main())
