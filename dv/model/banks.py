"""Bank manager of the model: swap requests, loads, hold-off and the binding of syndromes."""

import copy

from . import cbp_model as cm
from . import tables

# a load's code is final at most this many cycles after its tlast
CHECK_CYCLES = 8
NEVER = 10**9


class BankState:
    """Register-visible state of the two table banks between and during traffic."""

    def __init__(self):
        self.active = 0
        self.tables = {}  # (bank, slot) -> Table of a valid slot
        self.codes = {(b, s): tables.EMPTY for b in (0, 1) for s in (0, 1)}
        self.refused = 0
        self.load_result = 0

    @property
    def inactive(self):
        return 1 - self.active

    def inactive_valid(self):
        return any((self.inactive, s) in self.tables for s in (0, 1))

    def swap(self, loading=False):
        """A swap request; returns True when it is accepted."""
        if loading or not self.inactive_valid():
            self.refused += 1
            return False
        self.active = self.inactive
        return True

    def start_load(self, slot):
        bank = self.inactive
        self.codes[(bank, slot)] = tables.LOADING
        self.tables.pop((bank, slot), None)
        return bank

    def finish_load(self, bank, slot, table, code):
        self.codes[(bank, slot)] = code
        if code == tables.OK:
            self.tables[(bank, slot)] = table
        else:
            self.tables.pop((bank, slot), None)
        self.load_result = 1 << 8 | bank << 5 | slot << 4 | code

    def slot_codes(self):
        return sum(self.codes[(b, s)] << 4 * (2 * b + s) for b in (0, 1) for s in (0, 1))

    def valid_bits(self):
        return sum(1 << (8 + 2 * b + s) for b, s in self.tables)


class Load:
    """One load during traffic, with windows for its first beat, tlast and final code."""

    def __init__(self, name, table, code, bank, first, write_at=None):
        self.name = name
        self.table = table
        self.code = code
        self.bank = bank
        self.first = first  # (earliest, latest) cycle of the first beat
        self.last = (first[0] + tables.IMAGE_BEATS - 1, first[1] + tables.IMAGE_BEATS - 1)
        if write_at is not None:
            # the held beat waits for the write response, which stretches the load
            self.last = (self.last[0] + write_at[0], self.last[1] + write_at[1])
        self.final = (self.last[0], self.last[1] + CHECK_CYCLES)
        self.done = False

    def in_progress(self, w):
        if self.first[1] <= w <= self.last[0]:
            return True
        if w < self.first[0] or w > self.final[1]:
            return False
        raise cm.AmbiguousTiming(f"swap in cycle {w} at the edge of load {self.name}")


class SwapSystem(cm.System):
    """One batch of traffic with swap requests and loads made by the host during it.

    events are the host's commands in order, each a dict with "kind":

    * swap_at: a CONTROL.SWAP write started in cycle "at", in effect between at + 1 and
      at + write_span;
    * swap_with: a CONTROL.SWAP write whose response releases beat "beat" of packet "packet",
      so it takes effect in the cycle that beat is accepted;
    * clear_with: a write of "value" to ERROR whose response releases beat "beat" of packet
      "packet", like swap_with; the flags are left to the final reads;
    * load: an image offered from cycle "at", or right after the previous command;
    * load_swap: an image with a CONTROL.SWAP write aligned to its beat "beat";
    * status_at: a STATUS read started in cycle "at";
    * status_near: a STATUS read whose address handshake is in cycle "offset" after the last
      beat ("point" a) or the decode start (d0) of packet "packet", read exactly.

    park_delay is the number of cycles between a parked beat's due cycle and the write
    response, which the design's register port decides; the case writer runs both ends.
    """

    def __init__(self, state, settings, relay, export, events, park_delay, write_span,
                 prev_seq=None, cor_stall=None):
        super().__init__({}, state.active, settings, relay, export, cor_stall=cor_stall,
                         prev_seq=prev_seq)
        self.state = state
        self.events = [dict(e) for e in events]
        self.park_delay = park_delay
        self.write_span = write_span
        self.parks = {e["packet"]: e["beat"] for e in self.events
                      if e["kind"] in ("swap_with", "clear_with")}
        self.refs = []  # [bank, arrival, handoff] of bound syndromes that need the bank
        self.loads = []
        self.swaps = []  # (earliest, latest, accepted)
        self.first_bank = state.active
        self.swap_timeline = []  # (earliest, latest, new bank) of accepted swaps
        self.lookahead = False
        self.next_event = 0
        self.host_free = (0, 0)
        self.origin = 0
        self.table_cores = {}
        self.packet_times = []  # (arrival, d0, handoff) per packet

    # events

    def _event_time(self, event, packet_arrivals):
        kind = event["kind"]
        if kind in ("swap_with", "clear_with"):
            k = event["packet"]
            if k not in packet_arrivals:
                return None
            a, beats = packet_arrivals[k]
            w = a - (beats - 1 - event["beat"])
            return (w, w)
        if kind == "status_near":
            k = event["packet"]
            if k >= len(self.packet_times):
                return None
            a, d0, _ = self.packet_times[k]
            t = {"a": a, "d0": d0}[event["point"]] + event["offset"]
            if t < self.host_free[1]:
                raise ValueError(f"STATUS read in cycle {t} comes before the host is free "
                                 f"({self.host_free[1]})")
            return (t, t)
        at = event.get("at")
        if at is None:
            return self.host_free
        if at < self.host_free[1]:
            raise ValueError(f"host command at {at} comes before the host is free "
                             f"({self.host_free[1]})")
        return (at, at)

    def _advance(self, before, packet_arrivals):
        """Runs every host command that takes effect before cycle before."""
        while self.next_event < len(self.events):
            event = self.events[self.next_event]
            when = self._event_time(event, packet_arrivals)
            if when is None or when[0] >= before:
                return
            self._run_event(event, when)
            self.next_event += 1

    def _run_event(self, event, when):
        kind = event["kind"]
        if event.get("at") is not None:
            # the testbench counts load windows from the traffic start after an idle_until
            self.origin = 0
        if kind == "swap_at":
            lo, hi = when[0] + 1, when[1] + self.write_span
            self._swap(lo, hi)
            self.host_free = (lo + 1, hi + 1)
        elif kind in ("swap_with", "clear_with"):
            w = when[0]
            if kind == "swap_with":
                self._swap(w, w)
            self.host_free = (w + 1, w + 1)
            self.origin = w
        elif kind in ("load", "load_swap"):
            self._load(event, when)
        elif kind == "load_held_swap":
            self._held_swap(event, when)
        elif kind == "status_at":
            event["window"] = (when[0], when[1] + self.write_span)
            self.host_free = (when[0] + 2, when[1] + self.write_span + 1)
        elif kind == "status_near":
            # the address is taken in the cycle the host offers it, and its data one cycle later
            event["window"] = when
            event["margin"] = 0
            self.origin = 0
            self.host_free = (when[0] + 2, when[1] + 2)
        else:
            raise ValueError(f"unknown event {kind}")

    def _swap(self, lo, hi):
        self._finish_loads(lo)
        results = set()
        for w in range(lo, hi + 1):
            loading = any(load.in_progress(w) for load in self.loads)
            results.add(loading or not self.state.inactive_valid())
        if len(results) != 1:
            raise cm.AmbiguousTiming(f"swap in {lo}..{hi} depends on its cycle")
        refused = results.pop()
        accepted = self.state.swap(loading=refused)
        self.swaps.append((lo, hi, accepted))
        if accepted:
            self.swap_timeline.append((lo, hi, self.state.active))

    def _load(self, event, when):
        table, code = event["image"]
        bank = self.state.inactive
        # the first beat waits while a bound syndrome refers to the target bank; a reference
        # ends at its handoff, and the first free cycle is the handoff or the one after it
        held = [h for b, a, h in self.refs if b == bank and a <= when[1]]
        busy = max([h for h in held if h is not None and h >= when[0]], default=None)
        if any(h is None for h in held):
            # only a look ahead meets a decode that is not done yet, so a swap that depends on
            # this load's timing becomes ambiguous there
            if not self.lookahead:
                raise cm.AmbiguousTiming("load offered while an undecided decode holds its bank")
            first = (when[0], NEVER)
        elif busy is None:
            first = when
        else:
            first = (max(when[0], busy), max(when[1], busy + 1))
        # the port may stay low until the checks of an earlier image have ended
        checking = [load.final[1] for load in self.loads if load.final[1] >= first[0]]
        if checking:
            first = (first[0], max(first[1], max(checking) + 1))
        write_at = None
        if event["kind"] == "load_swap":
            # a write started when beat "beat" is due answers after park_delay cycles
            write_at = (self.park_delay, self.park_delay)
        load = Load(event["name"], table, code, bank, first, write_at)
        event["first"] = (first[0] - self.origin, first[1] - self.origin)
        event["load"] = load
        self.state.start_load(table.slot)
        self.loads.append(load)
        self.host_free = (load.last[0] + 1, load.last[1] + 1)
        if event["kind"] == "load_swap":
            w = first[0] + event["beat"] + self.park_delay
            self.state.refused += 1
            self.swaps.append((w, w, False))

    def _held_swap(self, event, when):
        """An image offered to a held-off port while a swap is written. A load starts only
        with its first beat, so an accepted swap sends the image to the bank that is inactive
        then."""
        lo, hi = when[0] + 1, when[1] + self.write_span
        waiting = [h for b, a, h in self.refs if b == self.state.inactive and a <= when[1]]
        if None in waiting and not self.lookahead or not waiting or (
                None not in waiting and max(waiting) < hi + 2):
            raise ValueError("load_held_swap needs the port held off past the swap")
        self._swap(lo, hi)
        self.host_free = (lo + 1, hi + 1)
        self._load(event, (lo + 1, hi + 1))

    def _finish_loads(self, before):
        for load in self.loads:
            if load.final[1] < before and not load.done:
                self.state.finish_load(load.bank, load.table.slot, load.table, load.code)
                load.done = True

    def active_at(self, a):
        """Bank a syndrome whose last beat is accepted in cycle a binds to. A swap in effect
        in cycle w binds the syndromes of cycle w + 1 on."""
        bank = self.first_bank
        for lo, hi, new in self.swap_timeline:
            if lo < a <= hi:
                raise cm.AmbiguousTiming(f"last beat in cycle {a} inside a swap window {lo}..{hi}")
            if a > hi:
                bank = new
        return bank

    # traffic

    def core_of(self, table):
        key = id(table)
        if key not in self.table_cores:
            self.table_cores[key] = cm.Core(table, self.relay)
        return self.table_cores[key]

    def arrival_of(self, k, pkt, present, tready_from):
        a = max(present, tready_from) + pkt.beats - 1
        if k in self.parks:
            a += self.park_delay
        return int(a)

    def bind(self, pkt, a):
        bank = self.active_at(a)
        return bank, self.state.tables.get((bank, pkt.slot))

    def classify_bound(self, pkt, table):
        tag = 0
        if pkt.beats != 12:
            tag |= cm.TAG_BEAT_COUNT
        if 0 < pkt.change < pkt.beats:
            tag |= cm.TAG_TUSER_CHANGE
        if table is None:
            tag |= cm.TAG_SLOT_INVALID
        if tag:
            return tag, False, None
        syn = cm.syndrome_vector(pkt.rows, table.code.z, table.code.mb)
        return 0, not syn.any(), syn

    def run(self, packets):
        outcomes = []
        h_prev = None
        egress_free = -NEVER
        export_busy = (-NEVER, -NEVER)
        tready_from = 0
        arrival_prev = None
        arrivals = {}
        for k, pkt in enumerate(packets):
            present = pkt.gap if k == 0 else arrival_prev + 1 + pkt.gap
            a = self.arrival_of(k, pkt, present, tready_from)
            arrivals[k] = (a, pkt.beats)
            self._finish_loads(a)
            self._advance(a, arrivals)
            self._finish_loads(a)
            bank, table = self.bind(pkt, a)
            st = self.settings_at(a)
            tag, zero, syn = self.classify_bound(pkt, table)
            seq = cm.first_beat_seq(pkt)
            gap = self.prev_seq is not None and seq != (self.prev_seq + 1) & 0xFFFF
            self.prev_seq = seq
            arrival_prev = a
            d0 = a + 1 if h_prev is None else max(a + 1, h_prev + 1)
            tready_from = d0 + 1
            # a swap aligned to this packet's last beat acts after the binding
            self._advance(a + 1, arrivals)

            queued = None
            if k + 1 < len(packets):
                nxt = packets[k + 1]
                a_next = self.arrival_of(k + 1, nxt, a + 1 + nxt.gap, tready_from)
                ahead = copy.copy(self)
                ahead.lookahead = True
                ahead.state = copy.deepcopy(self.state)
                ahead.refs = [list(r) for r in self.refs] + [[bank, a, None]]
                ahead.loads = [copy.copy(load) for load in self.loads]
                ahead.swaps = list(self.swaps)
                ahead.swap_timeline = list(self.swap_timeline)
                ahead.events = [dict(e) for e in self.events]
                ahead._advance(a_next, {**arrivals, k + 1: (a_next, nxt.beats)})
                _, next_table = ahead.bind(nxt, a_next)
                ntag, nzero, _ = ahead.classify_bound(nxt, next_table)
                if not ntag and not nzero:
                    queued = (a_next, self.settings_at(a_next))

            out = self._bound(pkt, seq, st, a, d0, tag, zero, syn, gap, queued, bank, table)
            h = int(max(out.handoff, egress_free))
            out.handoff = h
            h_prev = h
            # an all-zero or rejected syndrome refers to its bank until its correction is
            # handed over, which waits for the egress like any other
            self.refs.append([bank, a, h])
            self.packet_times.append((a, d0, h))
            offer = h + 1
            for beat in range(cm.COR_BEATS):
                accept = self.cor_accept(offer)
                if beat == cm.COR_BEATS - 1:
                    status_offer, status_accept = offer, accept
                offer = accept + 1
            egress_free = status_accept
            age = min(cm.AGE_MAX, status_offer - a)
            out.status |= (min(cm.CYCLES_MAX, age) << cm.ST_CYCLES) | (int(age > st.budget) << cm.ST_LATE)
            out.late = min(cm.AGE_MAX, status_accept - a) > st.budget
            out.last_beat_age = status_accept - a

            if out.decode is not None and self.export:
                e = int(out.decode.stop_e)
                if export_busy[0] > e + cm.EXPORT_COPY - 2:
                    out.status |= 1 << cm.ST_EXPORT_SKIPPED
                    out.export_skipped = True
                    out.export = None
                elif export_busy[1] <= e + cm.EXPORT_COPY - 2:
                    first = e + cm.EXPORT_FIRST
                    export_busy = (first + self.drain[0] - 1, first + self.drain[1] - 1)
                else:
                    raise cm.AmbiguousTiming(f"export skip of {seq:x} depends on the consumer")
            outcomes.append(out)
        self._advance(NEVER, arrivals)
        self._finish_loads(NEVER)
        return outcomes

    def _bound(self, pkt, seq, st, a, d0, tag, zero, syn, gap, queued, bank, table):
        status = seq | (pkt.slot << cm.ST_SLOT) | (bank << cm.ST_BANK)
        status |= int(gap) << cm.ST_SEQ_GAP
        out = cm.Outcome(seq, status, (1 << 64) - 1, [0] * 24, d0=d0, arrival=a)
        out.seq_gap = gap
        out.settings = st
        out.bank = bank
        out.table = table
        if tag or zero:
            out.rejected = tag
            out.all_zero = zero
            out.status |= 1 << (cm.ST_REJECTED if tag else cm.ST_CONVERGED)
            out.handoff = d0 + 1
            return out
        core = self.core_of(table)
        res = core.decode(syn, st, d0=d0, arrival=a, queued=queued)
        g = core.g
        out.decode = res
        out.columns = cm.column_words(res.hd, g.z, g.nb)
        out.status |= (int(res.converged) << cm.ST_CONVERGED) | (res.legs << cm.ST_LEGS)
        out.status |= (res.iterations << cm.ST_ITERATIONS) | (cm.weight_field(res.weight) << cm.ST_WEIGHT)
        if self.export:
            out.export = cm.export_beats(res.post, g.z, g.nb)
        out.handoff = res.stop_e + cm.D_FIN
        return out

    # STATUS

    def status_read(self, window, margin=2):
        """(value, mask) of a STATUS read whose sample falls in window; a bit that may
        change near the window is left out of the mask. With margin 0 the read is exact."""
        lo, hi = window[0] - margin, window[1] + margin
        bits = {}

        def level(bit, spans):
            # each span is (earliest first, latest first, earliest last, latest last) cycle
            if any(late_first <= lo and hi <= early_last for _, late_first, early_last, _ in spans):
                bits[bit] = 1
            elif all(hi < early_first or late_last < lo for early_first, _, _, late_last in spans):
                bits[bit] = 0

        if all(hi < first or lo > last + 1 for first, last, _ in self.swap_timeline):
            bits[0] = self.active_at(hi)
        level(1, [(load.first[0], load.first[1], load.final[0], load.final[1])
                  for load in self.loads])
        # BUSY from the decode start up to and including the handoff
        level(3, [(d0, d0, h, h) for _, d0, h in self.packet_times])
        # the ingress holds a syndrome from the cycle after its last beat to its decode start,
        # also when the decode starts in that first cycle
        level(4, [(a + 1, a + 1, d0, d0) for a, d0, _ in self.packet_times])
        if 0 in bits:
            inactive = 1 - bits[0]
            level(2, [(a + 1, a + 1, h, h) for b, a, h in self.refs if b == inactive])
        value = sum(v << b for b, v in bits.items())
        mask = sum(1 << b for b in bits)
        return value, mask

    def status_of(self, event):
        """Expected STATUS of a status_at or status_near read."""
        return self.status_read(event["window"], event.get("margin", 2))
