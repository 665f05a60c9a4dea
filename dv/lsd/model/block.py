"""Cycle model of cbp_lsd_top at its ports: registers, loader, tap, intake, dispatch and egress.

Each cycle is two calls. outputs() gives what the block drives in the cycle from the state it
holds, and advance() takes the transfers of the cycle and moves the state on to the next one.
"""

from dataclasses import dataclass, field

import numpy as np

from . import constants as k
from . import image, job

MASK32 = 0xFFFFFFFF


@dataclass
class Settings:
    bypass: int = 0
    no_export: int = 0
    post_budget: int = k.POST_BUDGET_RESET
    level_shift: int = k.LEVEL_SHIFT_RESET


@dataclass
class SynEntry:
    seq: int
    slot: int
    first: int
    user: int
    rows: list = field(default_factory=list)
    beats: int = 0
    same_user: bool = True
    closed: int = None  # cycle of tlast
    good: bool = False
    matched: bool = False
    dropped: bool = False
    freed: int = None


@dataclass
class CorEntry:
    seq: int
    first: int  # first beat that took the entry
    beats: list = field(default_factory=list)
    packet_first: int = None  # first beat of the packet now in the entry
    a: int = None
    settings: Settings = None
    status: int = 0
    outcome: int = None
    job: bool = False
    bound: SynEntry = None
    dropped: list = field(default_factory=list)
    table: object = None
    dispatched: int = None
    ready: int = None
    start: int = None
    result: object = None
    taken: int = None
    left: int = None
    out_beats: list = None
    buffer: object = None  # export buffer a started job reads
    export_done: int = None  # cycle of the last beat of that export


@dataclass
class ExportBuffer:
    seq: int = None
    state: str = "free"  # free, arriving, complete
    first: int = None
    done: int = None
    beats: list = field(default_factory=list)
    release_at_end: bool = False
    other_seen: int = None  # cycle a correction with another number was classified
    freed: int = None  # cycle released, free from the next


@dataclass
class Slot:
    code: int = k.CODE_EMPTY
    table: object = None
    loading: bool = False
    load_first: int = None  # first beat cycle of the last load started


@dataclass
class Outputs:
    s_syn_tready: int = 0
    m_syn_tvalid: int = 0
    m_syn_beat: tuple = None
    s_cor_tready: int = 0
    s_post_tready: int = 0
    s_cfg_tready: int = 0
    m_cor_tvalid: int = 0
    m_cor_beat: tuple = None
    irq: int = 0


@dataclass
class Events:
    """Transfers of one cycle, as (data, last, user) beats or None."""

    s_syn: tuple = None
    m_syn: tuple = None
    s_cor: tuple = None
    s_post: tuple = None
    s_cfg: tuple = None
    m_cor: tuple = None
    write: tuple = None  # (addr, data, strb) taking effect in this cycle
    read: int = None  # address accepted in this cycle


class Block:
    def __init__(self, lanes=64):
        self.lanes = lanes
        self.cycle = 0
        self.log = []  # (cycle, kind, detail) of notable decisions
        self.finished = []  # corrections whose status beat left, in order
        self.tally = [0] * k.COUNTERS  # events over the whole run, kept through resets
        self.reset()
        self.irq_prev = 0

    # state

    def reset(self):
        self.control = 0
        self.error = 0
        self.irq_enable = 0
        self.post_budget = k.POST_BUDGET_RESET
        self.level_shift = k.LEVEL_SHIFT_RESET
        self.counters = [0] * k.COUNTERS
        self.load_result = 0
        self.slots = {(b, s): Slot() for b in range(2) for s in range(2)}
        self.load = None  # image in progress: bank, slot, beats, first
        self.check_until = -1  # last cycle of the post-tlast window
        self.pace_until = -1  # last cycle of the pause after an ordering beat
        self.finishing = None  # (final cycle, bank, slot, code, table)
        self.slice = []
        self.syn = []  # syndrome entries in arrival order, while in use
        self.syn_open = None
        self.cor = []  # correction entries in arrival order, while in use
        self.cor_open = None
        self.cut_carry = []  # (seq, first beat, cut cycle) of cut packets
        self.buffers = [ExportBuffer() for _ in range(k.EXPORT_BUFS)]
        self.post_open = None
        self.last_cut = None
        self.next_dispatch = 0  # index into self.cor of the oldest entry not yet dispatched
        self.engine_idle_from = 0
        self.engine_job = None
        self.egress = None
        self.egress_beat = 0
        self.pending = {}  # cycle -> list of deferred events
        self.in_reset = False

    def settings(self):
        return Settings(self.control & 1, (self.control >> 1) & 1, self.post_budget,
                        self.level_shift)

    def syn_in_use(self, x):
        return sum(1 for e in self.syn if e.first < x and (e.freed is None or e.freed >= x))

    def cor_in_use(self, x):
        return sum(1 for e in self.cor if e.first < x and (e.left is None or e.left >= x))

    def buffer_free(self, b, x):
        return b.state == "free" and (b.freed is None or b.freed < x)

    # registers

    def status_reg(self, x):
        loading = self.load is not None or self.finishing is not None
        busy = self.engine_job is not None and self.engine_job.start < x
        return (int(loading) | int(busy) << 1 | self.cor_in_use(x) << 8
                | self.syn_in_use(x) << 16)

    def slot_codes(self):
        value = 0
        for (bank, slot), s in self.slots.items():
            value |= s.code << (4 * (2 * bank + slot))
        return value

    def capability(self):
        return self.lanes | k.SEEDS_MAX << 8 | k.K_MAX << 16 | (k.R_MAX // 2) << 24

    def register(self, addr, x):
        """Read data and response (0 OKAY, 2 SLVERR) of a read accepted in cycle x."""
        if addr & 3:
            return 0, 2
        if addr == k.REG_ID:
            return k.ID_VALUE, 0
        if addr == k.REG_CONTROL:
            return self.control & 7, 0
        if addr == k.REG_STATUS:
            return self.status_reg(x), 0
        if addr == k.REG_ERROR:
            return self.error, 0
        if addr == k.REG_IRQ_ENABLE:
            return self.irq_enable, 0
        if addr == k.REG_POST_BUDGET:
            return self.post_budget, 0
        if addr == k.REG_LEVEL_SHIFT:
            return self.level_shift, 0
        if addr == k.REG_SLOT_CODES:
            return self.slot_codes(), 0
        if addr == k.REG_LOAD_RESULT:
            return self.load_result, 0
        if addr == k.REG_CAPABILITY:
            return self.capability(), 0
        if k.REG_COUNTERS <= addr < k.REG_COUNTERS + 4 * k.COUNTERS:
            return self.counters[(addr - k.REG_COUNTERS) // 4], 0
        return 0, 2

    def write_response(self, addr):
        return 2 if self.register(addr, self.cycle)[1] else 0

    def apply_write(self, addr, data, strb, cleared):
        mask = 0
        for byte in range(4):
            if (strb >> byte) & 1:
                mask |= 0xFF << (8 * byte)

        def merge(old):
            return (old & ~mask) | (data & mask)

        if addr == k.REG_CONTROL:
            self.control = merge(self.control) & 7
            if data & mask & (1 << k.CTRL_CLEAR_COUNTERS):
                cleared[0] = True
        elif addr == k.REG_ERROR:
            self.w1c = data & mask & ((1 << k.ERROR_BITS) - 1)
        elif addr == k.REG_IRQ_ENABLE:
            self.irq_enable = merge(self.irq_enable) & ((1 << k.ERROR_BITS) - 1)
        elif addr == k.REG_POST_BUDGET:
            self.post_budget = max(k.POST_BUDGET_MIN, merge(self.post_budget) & 0x3FF)
        elif addr == k.REG_LEVEL_SHIFT:
            self.level_shift = merge(self.level_shift) & 7

    # outputs

    def hold_off(self, x):
        bank = self.load["bank"] if self.load is not None else (self.control >> k.CTRL_LOAD_BANK) & 1
        for e in self.cor:
            if e.a is not None and e.a < x and (e.left is None or e.left >= x):
                if (e.status >> k.ST_BANK) & 1 == bank:
                    return True
        return False

    def outputs(self, x, rst):
        out = Outputs()
        if not rst:
            out.irq = 0 if self.in_reset else int(bool(self.error & self.irq_enable))
            return out
        out.irq = int(bool(self.error & self.irq_enable))
        out.s_cor_tready = 1
        full = self.syn_in_use(x) >= k.SYN_QUEUE and self.syn_open is None
        out.s_syn_tready = int(len(self.slice) < 2 and not full)
        if self.slice:
            out.m_syn_tvalid = 1
            out.m_syn_beat = self.slice[0]
        free = any(self.buffer_free(b, x) for b in self.buffers)
        out.s_post_tready = int(free or self.post_open is not None)
        out.s_cfg_tready = int(x > self.check_until and x > self.pace_until and self.finishing is None
                               and not self.hold_off(x))
        if self.egress is not None and self.egress.taken < x:
            out.m_cor_tvalid = 1
            out.m_cor_beat = self.egress.out_beats[self.egress_beat]
        return out

    # one cycle

    def advance(self, x, rst, ev):
        self.cycle = x
        if not rst:
            self.reset()
            self.in_reset = True
            return
        self.in_reset = False
        self.events = {"counts": [0] * k.COUNTERS, "errors": 0}
        self.w1c = 0

        for kind, detail in self.pending.pop(x, []):
            if kind == "count":
                self.count(*detail)

        self.egress_leave(x, ev.m_cor)
        self.dispatch(x)
        self.egress_take(x)
        if ev.s_cfg is not None:
            self.cfg_beat(x, *ev.s_cfg)
        # an export's first beat counts as arriving for a correction classified in its cycle
        if ev.s_post is not None:
            self.post_beat(x, *ev.s_post)
        if ev.s_cor is not None:
            self.cor_beat(x, *ev.s_cor)
        if ev.m_syn is not None:
            self.slice.pop(0)
        if ev.s_syn is not None:
            self.syn_beat(x, *ev.s_syn)
        self.loader_finish(x)
        self.stray_release(x)

        for n, inc in enumerate(self.events["counts"]):
            self.tally[n] += inc
        cleared = [False]
        if ev.write is not None:
            self.apply_write(*ev.write, cleared)
        if cleared[0]:
            self.counters = [0] * k.COUNTERS
        else:
            for n, inc in enumerate(self.events["counts"]):
                if inc:
                    self.counters[n] = min(MASK32, self.counters[n] + inc)
        self.error = (self.error & ~self.w1c) | self.events["errors"]
        self.prune(x)

    def count(self, n, amount=1, error_bit=None):
        self.events["counts"][n] += amount
        if error_bit is not None:
            self.events["errors"] |= 1 << error_bit

    def prune(self, x):
        self.cut_carry = [c for c in self.cut_carry if c[2] > x]
        self.syn = [e for e in self.syn if e.freed is None or e.freed > x]
        while self.next_dispatch > 0 and self.cor and self.cor[0].left is not None \
                and self.cor[0].left <= x:
            self.cor.pop(0)
            self.next_dispatch -= 1

    # loader

    def cfg_beat(self, x, data, last, _user=None):
        if self.load is None:
            bank = (self.control >> k.CTRL_LOAD_BANK) & 1
            slot = image.field(data, 16, 1)
            self.load = {"bank": bank, "slot": slot, "beats": [], "first": x}
            target = self.slots[(bank, slot)]
            target.code = k.CODE_LOADING
            target.table = None
            target.loading = True
            target.load_first = x
        index = len(self.load["beats"])
        self.load["beats"].append(data)
        # the four entries of an ordering beat go into the lists one per cycle
        if image.ORDER_FIRST <= index <= image.ORDER_LAST and not last:
            self.pace_until = x + 3
        if last:
            beats = self.load["beats"]
            code = image.check(beats, self.lanes)
            table = image.table_of(beats) if code == k.CODE_OK else None
            self.finishing = (x + 8, self.load["bank"], self.load["slot"], code, table)
            self.check_until = x + 8
            self.load = None

    def loader_finish(self, x):
        if self.finishing is None or self.finishing[0] != x:
            return
        _, bank, slot, code, table = self.finishing
        target = self.slots[(bank, slot)]
        target.code = code
        target.table = table
        target.loading = False
        self.load_result = code | slot << 4 | bank << 5 | 1 << 8
        self.count(k.CNT_LOADS, 1, k.ERR_LOAD if code != k.CODE_OK else None)
        self.finishing = None

    def slot_loading(self, bank, slot):
        return self.slots[(bank, slot)].loading

    # syndrome tap

    def syn_beat(self, x, data, last, user):
        self.slice.append((data, last, user))
        entry = self.syn_open
        if entry is None:
            entry = SynEntry(seq=user & 0xFFFF, slot=(user >> 16) & 1, first=x, user=user)
            self.syn.append(entry)
            self.syn_open = entry
        if entry.beats < k.SYN_BEATS:
            entry.rows.append(data)
        entry.beats += 1
        if user != entry.user:
            entry.same_user = False
        if last:
            entry.closed = x
            entry.good = entry.beats == k.SYN_BEATS and entry.same_user
            if not entry.good:
                self.count(k.CNT_SYN_BAD, 1, k.ERR_SYN_BAD)
            self.syn_open = None

    # corrections from the decoder

    def cor_beat(self, x, data, last, user):
        seq = user & 0xFFFF
        flag = (user >> 16) & 1
        cut = False
        inherited = None
        state = self.cor_open
        if state is not None and seq != state["seq"]:
            if state["entry"] is not None:
                cut = True
                inherited = state["entry"]
            self.cor_open = state = None
        if state is None:
            if inherited is not None:
                entry = inherited
                self.cut_carry.append((entry.seq, entry.packet_first, x))
                entry.seq = seq
                entry.beats = []
                entry.packet_first = x
            elif self.cor_in_use(x) >= k.COR_QUEUE:
                entry = None
                cut = True
            else:
                entry = CorEntry(seq=seq, first=x, packet_first=x)
                self.cor.append(entry)
            state = {"seq": seq, "entry": entry, "bad": False}
            self.cor_open = state
        entry = state["entry"]
        if entry is None:
            if last:
                self.cor_open = None
            if cut:
                self.count(k.CNT_COR_CUT, 1, k.ERR_COR_CUT)
            return
        index = len(entry.beats)
        entry.beats.append((data, user))
        if flag != int(index == k.COR_BEATS - 1):
            state["bad"] = True
        if last or index == k.COR_BEATS - 1:
            if last and index == k.COR_BEATS - 1 and not state["bad"]:
                self.cor_open = None
                self.classify(x, entry)
            else:
                cut = True
                self.give_back(entry, x)
                state["entry"] = None
                if last:
                    self.cor_open = None
        if cut:
            self.count(k.CNT_COR_CUT, 1, k.ERR_COR_CUT)

    def give_back(self, entry, x):
        self.cut_carry.append((entry.seq, entry.packet_first, x))
        entry.left = x
        self.cor.remove(entry)

    def classify(self, a, e):
        e.a = a
        e.status = e.beats[-1][0]
        e.settings = self.settings()
        status = e.status
        bank = (status >> k.ST_BANK) & 1
        slot = (status >> k.ST_SLOT) & 1

        # matching
        depth = 0
        hit = None
        for s in self.syn:
            if s.closed is None or s.closed >= a or s.matched or s.dropped:
                continue
            if s.seq == e.seq:
                hit = s
                break
            depth += 1
        if hit is not None:
            ahead = []
            for s in self.syn:
                if s is hit:
                    break
                if s.closed is not None and s.closed < a and not s.matched and not s.dropped:
                    ahead.append(s)
            for s in ahead:
                s.dropped = True
            hit.matched = True
            e.bound = hit
            e.dropped = ahead
            if ahead:
                self.pending.setdefault(a + 1, []).append(
                    ("count", (k.CNT_SYN_DROPPED, len(ahead), k.ERR_SYN_DROPPED)))

        # classification
        target = self.slots[(bank, slot)]
        if status & (1 << k.ST_CONVERGED | 1 << k.ST_REJECTED):
            e.outcome = k.PASSED
        elif e.settings.bypass:
            e.outcome = k.BYPASS
        elif hit is None or not hit.good:
            e.outcome = k.NO_SYNDROME
        elif self.slot_loading(bank, slot) or (target.load_first is not None
                                                  and target.load_first >= e.packet_first):
            e.outcome = k.TABLE_LOADING
        elif target.code != k.CODE_OK or target.table is None:
            e.outcome = k.TABLE_INVALID
        else:
            e.job = True
            e.table = target.table
        self.log.append((a, "classify", e.seq, e.outcome if not e.job else "job"))

        for b in self.buffers:
            if b.state == "free" or b.seq is None:
                continue
            if b.seq == e.seq:
                if not e.job and not self.job_carries(e.seq, a):
                    self.release(b, a)
            elif b.first is not None and a >= b.first and b.other_seen is None:
                b.other_seen = a

    def job_carries(self, seq, x):
        return any(e.job and e.a < x and e.seq == seq and (e.left is None or e.left >= x)
                   for e in self.cor)

    def carries(self, seq, x):
        if any(e.seq == seq and e.packet_first < x for e in self.cor):
            return True
        return any(s == seq and first < x <= cut for s, first, cut in self.cut_carry)

    # exports from the decoder

    def release(self, b, x):
        if b.state == "arriving":
            b.release_at_end = True
        elif b.state == "complete":
            self.free_buffer(b, x)

    def free_buffer(self, b, x):
        b.state = "free"
        b.freed = x
        b.seq = None
        b.beats = []
        b.release_at_end = False
        b.other_seen = None
        b.first = None
        b.done = None

    def post_beat(self, x, data, last, user):
        seq = user & 0xFFFF
        state = self.post_open
        cut = False
        inherited = None
        if state is not None and seq != state["seq"]:
            if state["buffer"] is not None:
                cut = True
                inherited = state["buffer"]
                self.last_cut = state["seq"]
            self.post_open = state = None
        if state is None:
            if inherited is not None:
                buf = inherited
            else:
                free = [b for b in self.buffers if self.buffer_free(b, x)]
                buf = free[0] if free else None
                if buf is None:
                    cut = True
            if buf is not None:
                self.free_buffer(buf, x)
                buf.freed = None
                buf.state = "arriving"
                buf.seq = seq
                buf.first = x
            state = {"seq": seq, "buffer": buf}
            self.post_open = state
        buf = state["buffer"]
        if buf is None:
            if last:
                self.post_open = None
            if cut:
                self.count(k.CNT_POST_CUT, 1, k.ERR_POST_CUT)
            return
        index = len(buf.beats)
        buf.beats.append(data)
        if last or index == k.EXP_BEATS - 1:
            if last and index == k.EXP_BEATS - 1:
                buf.state = "complete"
                buf.done = x
                if buf.release_at_end:
                    self.free_buffer(buf, x)
                self.post_open = None
            else:
                cut = True
                self.last_cut = seq
                self.free_buffer(buf, x)
                state["buffer"] = None
                if last:
                    self.post_open = None
        if cut:
            self.count(k.CNT_POST_CUT, 1, k.ERR_POST_CUT)

    def stray_release(self, x):
        for b in self.buffers:
            # that another correction has been classified is state, seen from the next cycle
            if b.state != "complete" or b.done >= x or b.other_seen is None or b.other_seen >= x:
                continue
            if self.carries(b.seq, x):
                continue
            self.free_buffer(b, x)
            self.count(k.CNT_EXPORT_FREED)
            self.log.append((x, "stray", None, None))
            break

    def export_of(self, e, x):
        for b in self.buffers:
            if b.state == "complete" and b.seq == e.seq and b.done < x:
                return b
        return None

    # dispatch, engine and egress

    def dispatch(self, x):
        if self.next_dispatch >= len(self.cor):
            return
        e = self.cor[self.next_dispatch]
        if e.a is None or x < e.a + 2:
            return
        deadline = e.a + e.settings.post_budget
        if not e.job:
            self.pass_through(e, x)
            return
        if x >= deadline:
            e.outcome = k.DEADLINE
            # a started job with the same number keeps the buffer it reads
            running = self.engine_job.buffer if self.engine_job is not None else None
            for b in self.buffers:
                if b.seq == e.seq and b.state != "free" and b is not running:
                    self.release(b, x)
            self.pass_through(e, x)
            return
        if self.engine_job is not None or x < self.engine_idle_from:
            return
        buf = self.export_of(e, x)
        missing = (e.settings.no_export or (e.status >> k.ST_EXPORT_SKIPPED) & 1
                   or self.last_cut == e.seq)
        if buf is None and not missing:
            return
        self.start_job(e, x, buf)

    def pass_through(self, e, x):
        e.dispatched = x
        e.ready = x
        e.out_beats = self.output_beats(e, None)
        self.next_dispatch += 1

    def start_job(self, e, s, buf):
        table = e.table
        z, nb, mb = table.z, table.nb, table.mb
        cols = [e.beats[c][0] for c in range(k.NB_MAX)]
        bits = np.zeros(table.n, dtype=np.uint8)
        for c in range(nb):
            for j in range(z):
                bits[c * z + j] = (cols[c] >> j) & 1
        syn = np.zeros(table.m, dtype=np.uint8)
        rows = e.bound.rows
        for r in range(mb):
            for i in range(z):
                syn[r * z + i] = (rows[r] >> i) & 1
        post = export_posteriors(buf.beats, z, nb) if buf is not None else None
        result = job.run(table, bits, syn, post, e.settings.level_shift)
        deadline = e.a + e.settings.post_budget
        end = s + result.length
        outcome = result.outcome
        if end > deadline:
            end = deadline
            outcome = k.DEADLINE
        e.start = s
        e.dispatched = s
        e.ready = end
        e.outcome = outcome
        e.result = result
        e.used_export = buf is not None
        e.buffer = buf
        e.export_done = buf.done if buf is not None else None
        e.out_beats = self.output_beats(e, result if outcome == k.SOLVED else None)
        self.engine_job = e
        self.next_dispatch += 1
        self.log.append((s, "start", e.seq, (outcome, end)))

    def output_beats(self, e, result):
        beats = [(d, 0, e.seq) for d, _ in e.beats[:k.NB_MAX]]
        status = e.status
        if result is not None:
            table = e.table
            z = table.z
            flips = result.flips
            words = [d for d, _, _ in beats]
            for v in flips:
                c, j = divmod(int(v), z)
                words[c] ^= 1 << j
            beats = [(w, 0, e.seq) for w in words]
            prior = table.prior_vector()
            weight = 0
            for c in range(table.nb):
                for j in range(z):
                    if (words[c] >> j) & 1:
                        weight += int(prior[c * z + j])
            weight = max(-65536, min(65535, weight)) & 0x1FFFF
            status |= 1 << k.ST_CONVERGED | 1 << k.ST_CHANGED
            status = (status & ((1 << k.ST_WEIGHT_LSB) - 1)) | weight << k.ST_WEIGHT_LSB
        user = e.seq | 1 << k.USER_STATUS | e.outcome << k.OUT_USER_OUTCOME
        beats.append((status, 1, user))
        return beats

    def egress_take(self, x):
        if self.egress is not None:
            return
        index = self.taken_index()
        if index is None:
            return
        e = self.cor[index]
        if e.ready is None or e.ready > x:
            return
        e.taken = x
        self.egress = e
        self.egress_beat = 0
        if e is self.engine_job:
            self.engine_job = None
            self.engine_idle_from = x + 1
            for b in self.buffers:
                if b.seq == e.seq and b.state != "free":
                    self.release(b, x)

    def taken_index(self):
        for n, e in enumerate(self.cor):
            if e.taken is None:
                return n if e.dispatched is not None else None
        return None

    def egress_leave(self, x, beat):
        if beat is None or self.egress is None or self.egress.taken >= x:
            return
        e = self.egress
        self.egress_beat += 1
        if self.egress_beat == k.COR_BEATS:
            e.left = x
            self.finished.append(e)
            self.count(e.outcome, 1, e.outcome - 3 if e.outcome >= k.SEEDS_FULL else None)
            for s in [e.bound] + e.dropped:
                if s is not None:
                    s.freed = x
            self.egress = None


def export_posteriors(beats, z, nb):
    """9-bit posteriors in qubit order c*Z + j from the 216 export beats."""
    post = np.zeros(nb * z, dtype=np.int64)
    for c in range(nb):
        word = 0
        for b in range(9):
            word |= beats[9 * c + b] << (64 * b)
        for j in range(z):
            value = (word >> (9 * j)) & 0x1FF
            post[c * z + j] = value - 512 if value & 0x100 else value
    return post
