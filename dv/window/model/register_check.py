"""Checks every STATUS, ERROR and counter read of a run against the port events around it.

The testbench writes port_trace.txt into the case folder: resets, rounds, packets, corrections,
commit status beats, stall runs of s_rnd and every register access with the cycle of its request
and of its response. A register read returns the value of some cycle between the two. We work
out from the port events alone which value each status bit, flag and counter must have in that
span, following the rules of the interface specification, and check the read wherever the rules
fix it. Where an event's cycle is not fixed (a window chosen a few cycles before its first beat, a
check that ends within 200 cycles, a lost window counted somewhere between its packet and its
commit), the event gets the earliest and the latest cycle it can take, and a read is checked only
where the value is the same for every choice.

The same trace fixes what the geometry registers and the commit tables hold. Every access must get
OKAY exactly at the offsets of the register map. A write to a geometry register takes effect in the
cycle its response becomes valid, and a read returns the value in the cycle after its address was
taken, so a write counts for a read only if its response came no later than that address. The
write is applied where the ports show it accepted (disabled, idle and no round yet in the
segment), skipped where they show it refused (before the flush packet's last beat, with a window
between its first beat and its commit, or while an enable that a later read saw succeed is in
force), and otherwise leaves the register unknown until it is written again where that is sure.

Run from the repository root: python3 -m dv.window.model.register_check CASE.json FOLDER
"""

import json
import sys
from dataclasses import dataclass, field
from pathlib import Path

from .frontend import (ERROR_BITS, REG, STATUS_BITS, TABLE_BASE, TIMEOUT_MIN, TIMEOUT_RESET, geometry_registers,
                       listed, merged)

TRACE = "port_trace.txt"
OKAY = 0
# An event at a port reaches its counter up to two cycles later, and a status bit may take as
# long, so every edge gets three cycles of slack after its latest cycle.
LAG = 3
NEVER = 1 << 62

COUNTERS = ("CNT_ROUNDS", "CNT_STALL", "CNT_NO_FINAL", "CNT_WINDOWS", "CNT_COMMITS", "CNT_LOST", "CNT_DRAINED",
            "CNT_TIMEOUT", "CNT_NO_FIRST")
COMMIT_TYPE = 16
COMMIT_LOST = 19
ENABLE = 1
CLEAR_COUNTERS = 2
SLVERR = 2
G_REGISTERS = geometry_registers()


@dataclass
class Segment:
    start: int
    end: int = NEVER
    cut: bool = False
    rounds: list = field(default_factory=list)
    firsts: list = field(default_factory=list)
    syn_starts: list = field(default_factory=list)
    syns: list = field(default_factory=list)
    cor_starts: list = field(default_factory=list)
    cors: list = field(default_factory=list)
    commits: list = field(default_factory=list)
    stalls: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    reads: list = field(default_factory=list)


def read_trace(path):
    segments = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        tokens = line.split()
        if not tokens:
            continue
        kind, values = tokens[0], tokens[1:]
        try:
            if kind == "run":
                current = Segment(int(values[0]))
                segments.append(current)
                continue
            if current is None:
                raise ValueError("event before the first reset ended")
            if kind == "reset":
                current.end = int(values[0]) - 1
                current.cut = True
                current = None
            elif kind == "rnd_first":
                current.firsts.append({"offer": int(values[0]), "first": int(values[1]), "user": int(values[2])})
            elif kind == "rnd":
                current.rounds.append({"offer": int(values[0]), "first": int(values[1]), "last": int(values[2]),
                                       "user": int(values[3]), "beats": int(values[4])})
            elif kind == "stall":
                current.stalls.append((int(values[0]), int(values[1])))
            elif kind == "syn_start":
                current.syn_starts.append(int(values[0]))
            elif kind == "syn":
                current.syns.append({"offer": int(values[0]), "last": int(values[1]), "seq": int(values[2], 16) & 0xFFFF})
            elif kind == "cor_start":
                current.cor_starts.append({"first": int(values[0]), "seq": int(values[1], 16)})
            elif kind == "cor":
                current.cors.append({"first": int(values[0]), "last": int(values[1])})
            elif kind == "commit":
                current.commits.append({"accept": int(values[0]), "status": int(values[1], 16)})
            elif kind == "write":
                current.writes.append({"taken": int(values[0]), "response": int(values[1]), "addr": int(values[2], 16),
                                       "data": int(values[3], 16), "strobes": int(values[4], 16),
                                       "resp": int(values[5])})
            elif kind == "read":
                current.reads.append({"request": int(values[0]), "response": int(values[1]),
                                      "addr": int(values[2], 16), "data": int(values[3], 16), "resp": int(values[4])})
            else:
                raise ValueError(f"unknown event {kind}")
        except (IndexError, ValueError) as error:
            raise ValueError(f"{path.name} line {number}: {error}") from None
    return segments


def merge(spans):
    out = []
    for lo, hi in sorted(spans):
        if hi < lo:
            continue
        if out and lo <= out[-1][1] + 1:
            out[-1] = (out[-1][0], max(out[-1][1], hi))
        else:
            out.append((lo, hi))
    return out


def gaps(spans, lo, hi):
    """The parts of [lo, hi] that no span covers."""
    out = []
    at = lo
    for a, b in merge(spans):
        if b < at:
            continue
        if a > hi:
            break
        if a > at:
            out.append((at, a - 1))
        at = max(at, b + 1)
    if at <= hi:
        out.append((at, hi))
    return out


def overlap(spans, lo, hi):
    return sum(max(0, min(b, hi) - max(a, lo) + 1) for a, b in spans)


class SegmentView:
    """What the ports of one segment fix about the registers."""

    def __init__(self, seg):
        self.seg = seg
        self.end = seg.end
        ok_writes = [w for w in seg.writes if w["resp"] == OKAY]
        self.control = [w for w in ok_writes if w["addr"] == REG["CONTROL"] and w["strobes"] & 1]
        self.timeout_writes = [w for w in ok_writes if w["addr"] == REG["TIMEOUT"]]
        self.status_reads = [r for r in seg.reads if r["addr"] == REG["STATUS"] and r["resp"] == OKAY]
        self.enable_spans()
        self.flush_and_drain()
        self.windows()
        self.experiments()
        self.judge_geometry_writes()

    # enable
    def enable_spans(self):
        """Spans in which the block may be enabled, and spans in which it surely is."""
        possible, sure = [], []
        start = None
        for w in self.control:
            if w["data"] & ENABLE:
                if start is None:
                    start = w["taken"]
            elif start is not None:
                possible.append((start, w["response"] + LAG))
                start = None
        if start is not None:
            possible.append((start, self.end))
        self.possible_enabled = merge(possible)
        disables = [w["taken"] for w in self.control if not w["data"] & ENABLE]
        for r in self.status_reads:
            if r["data"] >> STATUS_BITS["ENABLED"] & 1:
                stop = min([d for d in disables if d > r["response"]] + [self.end + 1])
                sure.append((r["response"], stop - 1))
        self.sure_enabled = merge(sure)
        self.sure_disabled = gaps(self.possible_enabled, self.seg.start, self.end)

    def surely_enabled_at(self, cycle):
        return any(a <= cycle <= b for a, b in self.sure_enabled)

    def first_possible_enable(self):
        return self.possible_enabled[0][0] if self.possible_enabled else NEVER

    # flush packet and drain
    def timeout_at(self, cycle):
        # a write reads back from the cycle after its response
        value = TIMEOUT_RESET
        for w in self.timeout_writes:
            if w["response"] < cycle:
                value = max(TIMEOUT_MIN, w["data"] & 0xFFFF)
        return value

    def flush_and_drain(self):
        seg = self.seg
        self.flush = seg.syns[0] if seg.syns else None
        self.drain_end = None
        if self.flush is None:
            return
        last = self.flush["last"]
        # the drain ends in the first cycle whose age reaches TIMEOUT as it reads then
        edges = sorted({last} | {w["response"] + 1 for w in self.timeout_writes if w["response"] + 1 > last})
        edges.append(NEVER)
        for k in range(len(edges) - 1):
            candidate = max(edges[k], last + self.timeout_at(edges[k]))
            if candidate < edges[k + 1]:
                self.drain_end = candidate
                break
        near = [w["response"] for w in self.timeout_writes if abs(w["response"] - self.drain_end) <= LAG]
        self.drain_span = (min([self.drain_end] + near) - LAG, self.drain_end + LAG)

    # window packets and their commits
    def windows(self):
        seg = self.seg
        self.window_list = []
        by_seq = {}
        packets = seg.syns[1:]
        offers = [s["offer"] for s in seg.syns]
        for k, syn in enumerate(packets):
            commits = [c for c in seg.commits if c["status"] & 0xFFFF == syn["seq"] and c["accept"] > syn["last"]]
            commit = commits[0] if commits else None
            kind = None if commit is None else commit["status"] >> COMMIT_TYPE & 1
            window = {"offer": syn["offer"], "last": syn["last"], "seq": syn["seq"], "commit": commit, "kind": kind,
                      "previous": offers[k]}
            self.window_list.append(window)
            by_seq.setdefault(syn["seq"], window)
        self.by_seq = by_seq
        # a packet whose first beat was offered but whose last beat never came before the reset
        self.open_offer = seg.syn_starts[-1] if len(seg.syn_starts) > len(seg.syns) else None

    def choose_from(self, window):
        """The earliest cycle in which the window may have been chosen."""
        drain = self.drain_span[0] if self.drain_end is not None else NEVER
        return max(window["previous"], drain, self.first_possible_enable())

    def busy_end(self, window):
        return window["commit"]["accept"] if window["commit"] else self.end

    # experiments
    def experiments(self):
        seg = self.seg
        lasts = {r["first"]: r for r in seg.rounds}
        edges = []  # (lo, hi, open after, final seen after)
        is_open = False
        for r in seg.firsts:
            first, final = bool(r["user"] & 1), bool(r["user"] & 2)
            whole = lasts.get(r["first"])
            last = whole["last"] if whole else self.end
            if is_open and first:
                close_hi = r["offer"] if self.surely_enabled_at(r["offer"]) else r["first"]
                edges.append((r["offer"], close_hi + LAG, 0, 1))
                is_open = False
            if not is_open:
                edges.append((r["first"], r["first"] + LAG, 1, 0))
                is_open = True
            if final:
                edges.append((r["first"], last + LAG, 0, 1))
                is_open = False
        self.experiment_edges = edges

    # what a read must return
    def status_spans(self):
        """(lo, hi, bit, value): the bit must read value in every cycle of [lo, hi]."""
        seg = self.seg
        spans = []
        bit = STATUS_BITS

        # ENABLED and CHECKING are clear until an enable is written
        for lo, hi in self.sure_disabled:
            spans.append((lo, hi, bit["ENABLED"], 0))
            spans.append((lo, hi, bit["CHECKING"], 0))
        for lo, hi in self.sure_enabled:
            spans.append((lo, hi, bit["ENABLED"], 1))

        # DRAINING from the flush packet's last beat until TIMEOUT cycles after it
        if self.flush is not None:
            spans.append((self.flush["last"] + LAG, self.drain_span[0] - 1, bit["DRAINING"], 1))
            spans.append((self.drain_span[1] + 1, self.end, bit["DRAINING"], 0))

        # IDLE
        flush_last = self.flush["last"] if self.flush is not None else self.end
        spans.append((seg.start, flush_last, bit["IDLE"], 0))
        sure_busy = [(seg.start, flush_last)]
        busy = [(seg.start, flush_last + LAG)]
        for w in self.window_list:
            spans.append((w["offer"] + LAG, self.busy_end(w), bit["IDLE"], 0))
            sure_busy.append((w["offer"] + LAG, self.busy_end(w)))
            busy.append((self.choose_from(w), self.busy_end(w) + LAG))

        # CHECKING from an enable written while disabled until the block can first be idle
        enabled = False
        for k, w in enumerate(self.control):
            if not w["data"] & ENABLE:
                enabled = False
                continue
            if enabled:
                continue
            enabled = True
            stop = min([v["taken"] for v in self.control[k + 1:] if not v["data"] & ENABLE] + [self.end + 1])
            for a, b in merge(sure_busy):
                if a <= w["response"] <= b:
                    spans.append((w["response"] + LAG, min(b, stop - 1), bit["CHECKING"], 1))
        if seg.cut:
            # a window chosen just before the reset may never have reached the port
            last_offer = max(seg.syn_starts) if seg.syn_starts else seg.start
            busy.append((max(last_offer, self.first_possible_enable()), self.end))
        for lo, hi in gaps(busy, seg.start, self.end):
            spans.append((lo, hi, bit["IDLE"], 1))

        # X_IN_FLIGHT and Z_IN_FLIGHT
        cor_firsts = [c["first"] for c in seg.cor_starts]
        for kind, name in ((0, "X_IN_FLIGHT"), (1, "Z_IN_FLIGHT")):
            possible = []
            for w in self.window_list:
                if w["kind"] is None or w["kind"] == kind:
                    possible.append((self.choose_from(w), self.busy_end(w) + LAG))
                if w["kind"] == kind:
                    answered = min([c for c in cor_firsts if c > w["last"]] + [w["last"] + TIMEOUT_MIN,
                                                                             self.busy_end(w)])
                    spans.append((w["last"] + LAG, answered - 1, bit[name], 1))
            if seg.cut:
                last_offer = max(seg.syn_starts) if seg.syn_starts else seg.start
                possible.append((max(last_offer, self.first_possible_enable()), self.end))
            for lo, hi in gaps(possible, seg.start, self.end):
                spans.append((lo, hi, bit[name], 0))

        # EXPERIMENT_OPEN and FINAL_SEEN between the edges of the experiment rule
        state = (0, 0)
        at = seg.start
        for lo, hi, opened, final in self.experiment_edges:
            spans.append((at, lo - 1, bit["EXPERIMENT_OPEN"], state[0]))
            spans.append((at, lo - 1, bit["FINAL_SEEN"], state[1]))
            state = (opened, final)
            at = max(at, hi + 1)
        spans.append((at, self.end, bit["EXPERIMENT_OPEN"], state[0]))
        spans.append((at, self.end, bit["FINAL_SEEN"], state[1]))
        return [s for s in spans if s[0] <= s[1]]

    # geometry registers and commit tables
    def enables_in_force(self):
        """Spans in which ENABLED or CHECKING is surely set: from an enable whose success a later
        STATUS read saw, until the next disable takes effect."""
        spans = []
        for k, w in enumerate(self.control):
            if not w["data"] & ENABLE:
                continue
            later = self.control[k + 1:]
            stop = min([v["response"] for v in later] + [self.end + 1])
            seen = [r for r in self.status_reads if r["request"] > w["response"] and r["response"] < stop
                    and r["data"] >> STATUS_BITS["ENABLED"] & 1]
            if seen:
                disable = min([v["response"] for v in later if not v["data"] & ENABLE] + [self.end + 1])
                spans.append((w["response"] + 1, disable - 1))
        return merge(spans)

    def judge_geometry_writes(self):
        """Each OKAY write to a G register, marked accepted, refused or unknown."""
        seg = self.seg
        flush_last = self.flush["last"] if self.flush is not None else self.end
        sure_busy = [(w["offer"], self.busy_end(w) - 1) for w in self.window_list]
        forced = self.enables_in_force()
        busy = [(seg.start, flush_last + LAG)]
        busy += [(self.choose_from(w), self.busy_end(w) + LAG) for w in self.window_list]
        if seg.cut or self.open_offer is not None:
            last_offer = max(seg.syn_starts) if seg.syn_starts else seg.start
            busy.append((max(last_offer, self.first_possible_enable()), self.end))
        free = gaps(merge(busy + self.possible_enabled), seg.start, self.end)
        first_round = min([r["first"] for r in seg.firsts] + [NEVER])
        self.geometry_writes = []
        for w in seg.writes:
            if w["resp"] != OKAY or w["addr"] not in G_REGISTERS:
                continue
            t = w["response"]
            if t <= flush_last or any(a <= t <= b for a, b in sure_busy + forced):
                verdict = "refused"
            elif t < first_round and any(a <= t <= b for a, b in free):
                verdict = "accepted"
            else:
                verdict = "unknown"
            self.geometry_writes.append(dict(w, verdict=verdict))

    def storage_errors(self, number):
        """Checks every response code, every error read's data and every G register read."""
        seg = self.seg
        errors, checked = [], 0
        for kind, items in (("write", seg.writes), ("read", seg.reads)):
            for a in items:
                expected = OKAY if listed(a["addr"]) else SLVERR
                checked += 1
                if a["resp"] != expected:
                    errors.append(f"segment {number} {kind} of {a['addr']:03x} in cycle {a.get('taken', a.get('request'))}:"
                                  f" response {a['resp']}, the register map gives {expected}")
                if kind == "read" and a["resp"] != OKAY and a["data"]:
                    errors.append(f"segment {number} read of {a['addr']:03x}: SLVERR with data {a['data']:08x}")
        values = {addr: reset for addr, (_, reset) in G_REGISTERS.items()}
        writes = sorted(self.geometry_writes, key=lambda w: w["response"])
        reads = sorted([r for r in seg.reads if r["resp"] == OKAY and r["addr"] in G_REGISTERS],
                       key=lambda r: r["request"])
        at = 0
        for r in reads:
            while at < len(writes) and writes[at]["response"] <= r["request"]:
                w = writes[at]
                old = values[w["addr"]]
                new = None if old is None else merged(old, w["data"], w["strobes"], G_REGISTERS[w["addr"]][0])
                if w["verdict"] == "accepted":
                    values[w["addr"]] = merged(old or 0, w["data"], w["strobes"], G_REGISTERS[w["addr"]][0]) \
                        if old is not None or w["strobes"] == 0xF else None
                elif w["verdict"] == "unknown" and new != old:
                    values[w["addr"]] = None
                at += 1
            value = values[r["addr"]]
            if value is None:
                continue
            checked += 1
            if r["data"] != value:
                errors.append(f"segment {number} read of {r['addr']:03x} in cycles {r['request']}..{r['response']}: "
                              f"{r['data']:08x}, the writes before it give {value:08x}")
        return errors, checked

    def counter_events(self):
        """Per counter, (sure, possible) lists of (lo, hi) event cycles."""
        seg = self.seg
        events = {name: ([], []) for name in COUNTERS + ("UNMATCHED",)}

        def add(name, lo, hi, sure=True, possible=True):
            if sure:
                events[name][0].append((lo, hi))
            if possible:
                events[name][1].append((lo, hi))

        for r in seg.rounds:
            add("CNT_ROUNDS", r["last"], r["last"])
        for w in self.window_list:
            add("CNT_WINDOWS", w["last"], w["last"])
        for c in seg.commits:
            add("CNT_COMMITS", c["accept"], c["accept"])

        # NO_FIRST at the first beat of a round that opens an experiment without FIRST, and
        # NO_FINAL when a FIRST round closes an open experiment
        is_open = False
        for r in seg.firsts:
            first, final = bool(r["user"] & 1), bool(r["user"] & 2)
            if is_open and first:
                hi = r["offer"] if self.surely_enabled_at(r["offer"]) else r["first"]
                add("CNT_NO_FINAL", r["offer"], hi)
                is_open = False
            if not is_open:
                if not first:
                    add("CNT_NO_FIRST", r["first"], r["first"])
                is_open = True
            if final:
                is_open = False

        # windows committed as lost, and those of them that can only have timed out
        cor_starts = seg.cor_starts
        for w in self.window_list:
            commit = w["commit"]
            if commit is None or not commit["status"] >> COMMIT_LOST & 1:
                continue
            add("CNT_LOST", w["last"], commit["accept"])
            # with no correction at all before TIMEOUT ran out, neither a skip nor a rejection
            # can have lost it
            answers = [c for c in cor_starts if w["last"] < c["first"] <= commit["accept"]]
            own = [c for c in answers if c["seq"] == w["seq"]]
            written = [self.timeout_at(t["response"] + 1) for t in self.timeout_writes
                       if w["last"] <= t["response"] <= commit["accept"]]
            longest = max([self.timeout_at(w["last"])] + written)
            early = [c for c in answers if c["first"] < w["last"] + longest + LAG]
            add("CNT_TIMEOUT", w["last"] + TIMEOUT_MIN - LAG, commit["accept"], sure=not own and not early)

        # drained corrections: those of the drain are drained for sure, and those that match an
        # applied window sent before them are taken for sure
        cors = list(seg.cors) + [{"first": c["first"], "last": self.end} for c in cor_starts[len(seg.cors):]]
        taken_seqs = set()
        for start, cor in zip(cor_starts, cors):
            lo, hi = cor["first"], cor["last"]
            if self.drain_end is None or lo < self.drain_span[0]:
                add("CNT_DRAINED", lo, hi)
                continue
            if self.drain_end is not None and lo <= self.drain_span[1]:
                add("CNT_DRAINED", lo, hi, sure=False)
                add("UNMATCHED", lo, hi, sure=False)
                continue
            window = self.by_seq.get(start["seq"])
            if window is None or window["last"] >= lo or (window["commit"] and window["commit"]["accept"] < lo):
                add("CNT_DRAINED", lo, hi)
                add("UNMATCHED", lo, hi)
                continue
            applied = window["commit"] is not None and not window["commit"]["status"] >> COMMIT_LOST & 1
            if applied and start["seq"] not in taken_seqs:
                taken_seqs.add(start["seq"])
                continue
            add("CNT_DRAINED", lo, hi, sure=False)
            add("UNMATCHED", lo, hi, sure=False)
        return events

    def error_spans(self, events):
        """(lo, hi, bit, value) of the sticky ERROR flags, from their events and W1C writes.

        A flag is surely set from an event that surely happened until the next clear of it, and
        surely clear after reset or a clear until the first event that may set it. Flags whose
        events the ports do not show get every event that might be one.
        """
        seg = self.seg
        lost = [(w["last"], w["commit"]["accept"] if w["commit"] else self.end) for w in self.window_list
                if w["commit"] is None or w["commit"]["status"] >> COMMIT_LOST & 1]
        refused = [(w["response"], w["response"]) for w in self.geometry_writes if w["verdict"] == "refused"]
        geometry = [(w["taken"], w["response"] + LAG) for w in self.geometry_writes if w["verdict"] != "accepted"]
        enables = [(w["taken"], self.end) for w in self.control if w["data"] & ENABLE]
        rounds = [(r["first"], self.end) for r in seg.firsts]
        flags = {
            "NO_FIRST": events["CNT_NO_FIRST"],
            "NO_FINAL": events["CNT_NO_FINAL"],
            "TIMEOUT": events["CNT_TIMEOUT"],
            "UNMATCHED": events["UNMATCHED"],
            "REJECTED": ([], lost),
            "SKIPPED": ([], lost),
            "MALFORMED": ([], lost),
            "ROUND_LENGTH": ([], rounds),
            "WRITE_REFUSED": (refused, geometry),
            "ENABLE_REFUSED": ([], enables),
        }
        spans = []
        for name, (sure, possible) in flags.items():
            bit = ERROR_BITS[name]
            clears = [w for w in seg.writes if w["addr"] == REG["ERROR"] and w["resp"] == OKAY
                      and w["data"] >> bit & 1 and w["strobes"] >> (bit // 8) & 1]
            for lo, hi in sure:
                later = [w["taken"] for w in clears if w["response"] > hi + LAG]
                spans.append((hi + LAG, min(later + [self.end + 1]) - 1, bit, 1))
            for start in [seg.start] + [w["response"] + LAG for w in clears]:
                setting = [lo for lo, hi in possible if hi + LAG >= start - LAG]
                spans.append((start, min(setting + [self.end + 1]) - 1, bit, 0))
        return [s for s in spans if s[0] <= s[1]]

    def stall_bounds(self, since, until, sure):
        """Stall cycles in [since, until] in which the block is surely (or possibly) enabled."""
        spans = self.sure_enabled if sure else self.possible_enabled
        total = 0
        for a, b in self.seg.stalls:
            lo, hi = max(a, since), min(b, until)
            if lo <= hi:
                total += overlap(spans, lo, hi)
        return total


def check_segment(seg, number):
    view = SegmentView(seg)
    spans = view.status_spans()
    events = view.counter_events()
    error_spans = view.error_spans(events)
    clears = [w["response"] for w in view.control if w["data"] & CLEAR_COUNTERS]
    names = {v: k for k, v in REG.items()}
    errors, checked = view.storage_errors(number)

    for r in seg.reads:
        if r["resp"] != OKAY:
            continue
        lo, hi = r["request"], r["response"]
        where = f"segment {number} read of {names.get(r['addr'], hex(r['addr']))} in cycles {lo}..{hi}"
        if r["addr"] in (REG["STATUS"], REG["ERROR"]):
            bits = STATUS_BITS if r["addr"] == REG["STATUS"] else ERROR_BITS
            for a, b, bit, value in spans if r["addr"] == REG["STATUS"] else error_spans:
                if a <= lo and hi <= b:
                    checked += 1
                    seen = r["data"] >> bit & 1
                    if seen != value:
                        name = [k for k, v in bits.items() if v == bit][0]
                        until = "the end" if b >= NEVER // 2 else b
                        errors.append(f"{where}: {name} {seen}, the ports fix it at {value} in cycles {a}..{until}")
            continue
        name = names.get(r["addr"])
        if name not in COUNTERS:
            continue
        if any(lo - LAG <= c <= hi for c in clears):
            continue
        since = max([c for c in clears if c < lo] + [seg.start - LAG])
        if name == "CNT_STALL":
            low = view.stall_bounds(since, lo - LAG, True)
            high = view.stall_bounds(since - 2, hi, False)
        else:
            sure, possible = events[name]
            low = sum(1 for a, b in sure if a >= since and b + LAG <= lo)
            high = sum(1 for a, b in possible if a <= hi and b >= since - 2)
        checked += 1
        if not low <= r["data"] <= high:
            errors.append(f"{where}: {r['data']}, the ports allow {low} to {high}")
    return errors, checked


def check(folder):
    path = Path(folder) / TRACE
    if not path.exists():
        return [f"no {TRACE} in {folder}"], 0
    segments = read_trace(path)
    if not segments:
        return [f"{TRACE} holds no segment"], 0
    errors, checked = [], 0
    for number, seg in enumerate(segments):
        found, count = check_segment(seg, number)
        errors += found
        checked += count
    return errors, checked


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if len(argv) != 2:
        print("usage: register_check CASE.json FOLDER")
        return 2
    name = json.loads(Path(argv[0]).read_text()).get("name", Path(argv[0]).stem)
    try:
        errors, checked = check(argv[1])
    except ValueError as error:
        errors, checked = [str(error)], 0
    for line in errors[:20]:
        print(f"ERROR: {line}")
    if errors:
        print(f"{name}: FAIL register check: {len(errors)} errors, first: {errors[0]}")
        return 1
    if checked == 0:
        print(f"{name}: FAIL register check: no access was judged")
        return 1
    print(f"{name}: PASS register check, {checked} status bits, counters, responses and stored values")
    return 0


if __name__ == "__main__":
    sys.exit(main())
