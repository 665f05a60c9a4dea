"""Bit-exact transaction-level model of the decoder: arithmetic, schedule, deadline and streams.

The decode core works on whole passes with numpy. The schedule of a table is reduced to a few
offsets from the start of a check-node pass, which fixes every pass start and decision cycle.
The system layer walks one batch of the syndrome stream through ingress, decode, egress and
export, cycle-exact as long as the correction stream is ready outside one known stall window.
"""

import math
from dataclasses import dataclass, field

import numpy as np

from .tables import PAD

L_CN = 5
L_VN = 5
L_CHK = 7
D_INIT = 10
D_RESTART = 10
D_FIN = 16
ITER_WORST = 56
OPEN_WORST = 24
RESERVE = 64
AGE_MAX = 65535
CYCLES_MAX = 2047
MSG_MAX = 31
POST_MAX = 255
COR_BEATS = 25
EXPORT_BEATS = 216
EXPORT_COPY = 8
EXPORT_FIRST = 16

# status beat fields
ST_SLOT = 16
ST_BANK = 17
ST_CONVERGED = 18
ST_REJECTED = 19
ST_SEQ_GAP = 20
ST_LATE = 21
ST_EXPORT_SKIPPED = 22
ST_LEGS = 24
ST_ITERATIONS = 28
ST_CYCLES = 36
ST_WEIGHT = 47
TIMING_MASK = (1 << ST_LATE) | (0x7FF << ST_CYCLES)

# tag errors
TAG_BEAT_COUNT = 1
TAG_TUSER_CHANGE = 2
TAG_SLOT_INVALID = 4


@dataclass
class Settings:
    budget: int = 1150
    queue_share: int = 256
    iter_first: int = 20
    iter_next: int = 10
    legs: int = 1
    solutions: int = 1
    alpha: int = 12

    def stored(self, relay=True):
        """Register values after the write clamping."""
        return Settings(
            budget=self.budget & 0xFFFF,
            queue_share=max(64, self.queue_share & 0xFFFF),
            iter_first=max(1, self.iter_first & 0xFF),
            iter_next=max(1, self.iter_next & 0xFF),
            legs=min(8, max(1, self.legs & 0xF)) if relay else 1,
            solutions=min(8, max(1, self.solutions & 0xF)),
            alpha=min(16, self.alpha & 0x1F),
        )

    @property
    def cutoff(self):
        return max(0, self.budget - RESERVE)

    @property
    def queue_cutoff(self):
        return self.budget - RESERVE - self.queue_share


def sat(x, limit):
    return np.clip(x, -limit, limit)


class Graph:
    """Edge lists of a table's code, with dense per-check and per-qubit views."""

    def __init__(self, table):
        code = table.code
        self.table = table
        self.z, self.mb, self.nb = code.z, code.mb, code.nb
        self.n = code.nb * code.z
        self.m = code.mb * code.z
        z = self.z
        lanes = np.arange(z)
        rows = [[b for b in code.blocks if b[0] == r] for r in range(code.mb)]
        self.dmax = max(len(r) for r in rows)
        self.e = len(code.blocks) * z
        self.e_var = np.zeros(self.e, dtype=np.int64)
        self.e_chk = np.zeros(self.e, dtype=np.int64)
        self.e_pos = np.zeros(self.e, dtype=np.int64)
        self.chk_edges = np.full((self.m, self.dmax), self.e, dtype=np.int64)
        edge = 0
        for r, blocks in enumerate(rows):
            for k, (_, c, s) in enumerate(sorted(blocks, key=lambda b: b[1])):
                ids = edge + lanes
                self.e_chk[ids] = r * z + lanes
                self.e_var[ids] = c * z + (lanes + s) % z
                self.e_pos[ids] = k
                self.chk_edges[r * z + lanes, k] = ids
                edge += z
        self.chk_has_edges = np.repeat([len(r) > 0 for r in rows], z)
        degree = np.bincount(self.e_var, minlength=self.n)
        self.wmax = max(1, int(degree.max()))
        self.var_edges = np.full((self.n, self.wmax), self.e, dtype=np.int64)
        fill = np.zeros(self.n, dtype=np.int64)
        for ident in np.argsort(self.e_var, kind="stable"):
            v = self.e_var[ident]
            self.var_edges[v, fill[v]] = ident
            fill[v] += 1
        self.prior = table.prior_matrix().astype(np.int64)
        self.strength = table.strength_matrix().astype(np.int64)


class Schedule:
    """Pass timing of an ordering, as offsets from the first issue of a check-node pass."""

    def __init__(self, table):
        self.cost = [table.beat_cost(b) for b in table.ordering]
        self.s = sum(self.cost)
        starts = np.concatenate([[0], np.cumsum(self.cost)[:-1]]).astype(int)
        last = {}
        beat_rows = []
        for j, beat in enumerate(table.ordering):
            seen = set()
            rows = set()
            for entry in beat:
                if entry is PAD:
                    continue
                bank = table.bank_of(entry[1])
                issue = starts[j] + (1 if bank in seen else 0)
                seen.add(bank)
                last[entry[0]] = max(last.get(entry[0], -1), issue)
                rows.add(entry[0])
            beat_rows.append(rows)
        self.cn_starts = starts
        self.row_last = last
        ready = {r: x + L_CN for r, x in last.items()}
        v = []
        for j, rows in enumerate(beat_rows):
            earliest = self.s if j == 0 else v[-1] + self.cost[j - 1]
            v.append(max([earliest] + [ready[r] for r in rows]))
        self.vn_starts = v
        self.v1 = v[0]
        self.f = v[-1] + self.cost[-1] - 1
        self.period = self.f + L_VN


@dataclass
class Candidate:
    order: int
    converged: bool
    weight: int
    unsat: int
    hd: np.ndarray
    post: np.ndarray
    leg: int

    def beats(self, other):
        if self.converged != other.converged:
            return self.converged
        if self.converged:
            return self.weight < other.weight
        return self.unsat < other.unsat


@dataclass
class DecodeResult:
    converged: bool = False
    weight: int = 0
    legs: int = 0
    iterations: int = 0
    hd: np.ndarray = None
    post: np.ndarray = None
    hd_trace: list = field(default_factory=list)
    passes: list = field(default_factory=list)
    stop_e: int = 0
    cutoff: bool = False
    decisions: list = field(default_factory=list)
    sat_msg: int = 0
    sat_post: int = 0
    candidates: int = 0
    max_age_margin: int = 0
    found: int = 0
    restarts: int = 0
    cap_converged: bool = False
    opening_cut: bool = False
    weight_choice: bool = False


class Core:
    """Arithmetic of the two passes on one table."""

    def __init__(self, table, relay=True):
        self.g = Graph(table)
        self.sched = Schedule(table)
        self.relay = relay
        self.prior = self.g.prior
        self.sat_msg = 0
        self.sat_post = 0

    def check_pass(self, total, c2v, zero, syn, hd_checked, alpha):
        g = self.g
        raw = total[g.e_var] if zero else total[g.e_var] - c2v
        self.sat_msg += int(np.count_nonzero(np.abs(raw) > MSG_MAX))
        v2c = sat(raw, MSG_MAX)
        sign = (v2c < 0).astype(np.int64)
        mag = np.append(np.abs(v2c), MSG_MAX)
        dense = mag[g.chk_edges]
        pos1 = np.argmin(dense, axis=1)
        min1 = dense[np.arange(g.m), pos1]
        min2 = np.partition(dense, 1, axis=1)[:, 1] if g.dmax > 1 else np.full(g.m, MSG_MAX)
        parity = (syn + np.append(sign, 0)[g.chk_edges].sum(axis=1)) & 1
        row_state = ((alpha * min1) >> 4, (alpha * min2) >> 4, pos1, parity)
        hd_sum = np.append(hd_checked[g.e_var], 0)[g.chk_edges].sum(axis=1)
        unsat = np.where(g.chk_has_edges, (syn + hd_sum) & 1, syn)
        return row_state, sign, int(unsat.sum())

    def variable_pass(self, row_state, sign, mu, strength_next, switch):
        g = self.g
        m1, m2, pos1, parity = row_state
        chk = g.e_chk
        mag = np.where(g.e_pos == pos1[chk], m2[chk], m1[chk])
        c2v = np.where((parity[chk] ^ sign) == 1, -mag, mag)
        col_sum = np.append(c2v, 0)[g.var_edges].sum(axis=1)
        raw = mu + col_sum
        self.sat_post += int(np.count_nonzero(np.abs(raw) > POST_MAX))
        post = sat(raw, POST_MAX)
        hd = (post < 0).astype(np.int64)
        if self.relay:
            mu_next = self.blend(post, strength_next)
        else:
            mu_next = self.prior.copy()
        if switch:
            total = mu_next.copy()
        else:
            raw = mu_next + col_sum
            self.sat_post += int(np.count_nonzero(np.abs(raw) > POST_MAX))
            total = sat(raw, POST_MAX)
        return c2v, post, hd, mu_next, total

    def blend(self, post, strength):
        prior = self.prior
        raw = prior + (((strength - 4) * (post - prior)) >> 4)
        self.sat_post += int(np.count_nonzero(np.abs(raw) > POST_MAX))
        return sat(raw, POST_MAX)

    def weight(self, hd):
        return int((hd * self.g.prior).sum())

    def edge_zeros(self):
        return np.zeros(self.g.e, dtype=np.int64)

    def decode(self, syn, st, d0=0, arrival=None, queued=None):
        """Run one decode.

        syn is the 0/1 vector of the MB*Z checks. arrival is the cycle a of the last syndrome
        beat (d0 - 1 when omitted). queued is (a_q, Settings) of a syndrome queued behind
        that needs decoding, or None.
        """
        g, sc = self.g, self.sched
        self.sat_msg = self.sat_post = 0
        a = d0 - 1 if arrival is None else arrival
        res = DecodeResult()
        margins = []

        def allow(y, need, label):
            x = min(AGE_MAX, y - a)
            ok = x + need <= st.cutoff
            margins.append(st.cutoff - (x + need))
            # a syndrome accepted in y - 1 is first seen by the next decision
            if queued is not None and queued[0] <= y - 2:
                q = min(AGE_MAX, y - queued[0])
                ok = ok and q + need <= queued[1].queue_cutoff
                margins.append(queued[1].queue_cutoff - (q + need))
            res.decisions.append((label, y - d0, ok))
            return ok

        prior = self.prior
        hd_cur = (prior < 0).astype(np.int64)
        post_cur = prior.copy()
        res.hd_trace.append((0, hd_cur.copy()))
        start = d0 + D_INIT
        if not allow(start, OPEN_WORST, "open"):
            res.hd = hd_cur
            res.post = post_cur
            res.weight = self.weight(hd_cur)
            res.stop_e = start - 1
            res.cutoff = True
            res.opening_cut = True
            res.max_age_margin = min(margins)
            return res

        mu = prior.copy()
        total = prior.copy()
        c2v = self.edge_zeros()
        zero = True
        p = 1
        yields = True
        cand_leg = 0
        cand_at_cap = False
        cur_leg = 0
        done = 0
        best = None
        order = 0
        found = 0
        legs_with = set()
        res.passes.append(("CN", 1, start - d0))
        while True:
            e = start + sc.s - 1
            row_state, sign, unsat = self.check_pass(total, c2v, zero, syn, hd_cur, st.alpha)
            cap = st.iter_first if cur_leg == 0 else st.iter_next
            exists = done < cap
            ran = denied = switch = False
            if exists:
                v1 = start + sc.v1
                if allow(v1, ITER_WORST, f"iter{p}"):
                    switch = done + 1 == cap and cur_leg + 1 < st.legs
                    leg_g = cur_leg + 1 if switch else cur_leg
                    new = self.variable_pass(row_state, sign, mu, g.strength[leg_g], switch)
                    res.passes.append(("VN", p, v1 - d0))
                    res.hd_trace.append((p, new[2].copy()))
                    ran = True
                else:
                    denied = True

            converged = False
            if yields:
                converged = unsat == 0
                cand = Candidate(order, converged, self.weight(hd_cur), unsat, hd_cur, post_cur, cand_leg)
                order += 1
                if best is not None and converged and best.converged:
                    res.weight_choice |= cand.weight != best.weight
                if best is None or cand.beats(best):
                    best = cand
                legs_with.add(cand_leg)
                found += converged
                res.cap_converged |= converged and cand_at_cap

            restart = False
            stop = False
            if denied:
                stop = True
                res.cutoff = True
            elif converged and found >= st.solutions:
                stop = True
            elif converged and not cand_at_cap:
                if cand_leg + 1 < st.legs:
                    if allow(e + L_CHK, ITER_WORST, f"restart{p}"):
                        restart = True
                    else:
                        stop = True
                        res.cutoff = True
                else:
                    stop = True
            elif not exists:
                stop = True

            if stop:
                res.stop_e = e
                break
            if restart:
                res.restarts += 1
                cur_leg = cand_leg + 1
                done = 0
                mu = self.blend(post_cur, g.strength[cur_leg]) if self.relay else prior.copy()
                total = mu.copy()
                zero = True
                yields = False
                p += 1
                start = e + L_CHK + D_RESTART
                res.passes.append(("CN", p, start - d0))
                continue
            c2v, post_new, hd_new, mu, total = new
            hd_cur, post_cur = hd_new, post_new
            cand_leg = cur_leg
            cand_at_cap = done + 1 == cap
            done += 1
            if switch:
                cur_leg += 1
                done = 0
            zero = switch
            yields = True
            p += 1
            start += sc.period
            res.passes.append(("CN", p, start - d0))

        res.converged = best.converged
        res.weight = best.weight
        res.hd = best.hd
        res.post = post_cur
        res.legs = len(legs_with)
        res.iterations = min(255, p - 1)
        res.candidates = order
        res.found = found
        res.sat_msg, res.sat_post = self.sat_msg, self.sat_post
        res.max_age_margin = min(margins)
        return res


# streams


@dataclass
class Packet:
    seq: int
    slot: int
    gap: int = 0
    beats: int = 12
    change: int = -1
    rows: list = field(default_factory=lambda: [0] * 12)


@dataclass
class Outcome:
    seq: int
    status: int
    mask: int
    columns: list
    export: list = None
    d0: int = 0
    arrival: int = 0
    handoff: int = 0
    decode: DecodeResult = None
    rejected: int = 0
    all_zero: bool = False
    seq_gap: bool = False
    late: bool = False
    last_beat_age: int = 0
    export_skipped: bool = False
    settings: Settings = None


def syndrome_vector(rows, z, mb):
    syn = np.zeros(mb * z, dtype=np.int64)
    for r in range(mb):
        for i in range(z):
            syn[r * z + i] = (rows[r] >> i) & 1
    return syn


def rows_from_vector(syn, z, mb):
    rows = [0] * 12
    for r in range(mb):
        for i in range(z):
            if syn[r * z + i]:
                rows[r] |= 1 << i
    return rows


def column_words(bits, z, nb):
    words = [0] * 24
    for c in range(nb):
        for j in range(z):
            if bits[c * z + j]:
                words[c] |= 1 << j
    return words


def export_beats(post, z, nb):
    beats = []
    for c in range(24):
        word = 0
        if c < nb:
            for j in range(z):
                word |= (int(post[c * z + j]) & 0x1FF) << (9 * j)
        beats += [(word >> (64 * b)) & ((1 << 64) - 1) for b in range(9)]
    return beats


def weight_field(w):
    return max(-65536, min(65535, w)) & 0x1FFFF


class AmbiguousTiming(ValueError):
    """The stimulus leaves an outcome to timing that the case files do not fix."""


def drain_bounds(percent, beats=EXPORT_BEATS, tail=1e-12):
    """Fewest and most cycles that a consumer ready in percent of cycles needs for beats beats.

    Outside these bounds the chance is below tail, so a case can rely on them.
    """
    if percent >= 100:
        return beats, beats
    p = percent / 100.0

    def at_least(t):
        # P(Binomial(t, p) >= beats)
        if t < beats:
            return 0.0
        logs = [math.lgamma(t + 1) - math.lgamma(k + 1) - math.lgamma(t - k + 1)
                + k * math.log(p) + (t - k) * math.log1p(-p) for k in range(beats, t + 1)]
        top = max(logs)
        return min(1.0, math.exp(top) * sum(math.exp(x - top) for x in logs))

    low = beats
    while at_least(low) < tail:
        low += max(1, low // 200)
    high = low
    while at_least(high) < 1.0 - tail:
        high += max(1, high // 200)
    return low, high


class System:
    """Ingress, decode order, deadline, egress and export of one batch of traffic.

    settings are the register values at the start of the batch. writes lists (earliest,
    latest, Settings) for register writes made during the batch, each taking effect somewhere
    in its window. cor_stall is (first cycle, length) of a window in which the tracker holds
    m_cor_tready low, which is otherwise high. post_ready is the percentage of cycles in which
    the export consumer is ready.
    """

    CAPTURE_MARGIN = 2

    def __init__(self, bank_tables, active_bank, settings, relay=True, export=True, writes=(),
                 cor_stall=None, post_ready=100, prev_seq=None, export_exact=True):
        self.bank_tables = bank_tables  # {(bank, slot): Table}
        self.active = active_bank
        self.relay = relay
        self.export = export
        self.export_exact = export_exact
        self.timeline = [(-10**9, -10**9, settings.stored(relay))]
        self.timeline += [(lo, hi, s.stored(relay)) for lo, hi, s in writes]
        self.cor_stall = cor_stall
        self.drain = drain_bounds(post_ready)
        self.prev_seq = prev_seq
        self.cores = {}

    def core(self, bank, slot):
        key = (bank, slot)
        if key not in self.cores:
            self.cores[key] = Core(self.bank_tables[key], self.relay)
        return self.cores[key]

    def settings_at(self, a):
        """Settings captured by a syndrome whose last beat is accepted in cycle a."""
        current = self.timeline[0][2]
        for lo, hi, st in self.timeline[1:]:
            if lo - self.CAPTURE_MARGIN <= a <= hi + self.CAPTURE_MARGIN:
                raise AmbiguousTiming(f"last beat in cycle {a} inside a write window {lo}..{hi}")
            if hi < a:
                current = st
        return current

    def cor_accept(self, x):
        """Cycle in which a correction beat offered from cycle x is accepted."""
        if self.cor_stall is not None:
            first, length = self.cor_stall
            if first <= x < first + length:
                return first + length
        return x

    def classify(self, pkt):
        tag = 0
        if pkt.beats != 12:
            tag |= TAG_BEAT_COUNT
        if 0 < pkt.change < pkt.beats:
            tag |= TAG_TUSER_CHANGE
        key = (self.active, pkt.slot)
        if key not in self.bank_tables:
            tag |= TAG_SLOT_INVALID
        if tag:
            return tag, False, None
        code = self.bank_tables[key].code
        syn = syndrome_vector(pkt.rows, code.z, code.mb)
        return 0, not syn.any(), syn

    def arrival(self, pkt, present, tready_from):
        return max(present, tready_from) + pkt.beats - 1

    def run(self, packets):
        outcomes = []
        h_prev = None
        egress_free = -10**9
        export_busy = (-10**9, -10**9)
        tready_from = 0
        arrival_prev = None
        for k, pkt in enumerate(packets):
            present = pkt.gap if k == 0 else arrival_prev + 1 + pkt.gap
            a = int(self.arrival(pkt, present, tready_from))
            st = self.settings_at(a)
            tag, zero, syn = self.classify(pkt)
            seq = first_beat_seq(pkt)
            gap = self.prev_seq is not None and seq != (self.prev_seq + 1) & 0xFFFF
            self.prev_seq = seq
            arrival_prev = a
            d0 = a + 1 if h_prev is None else max(a + 1, h_prev + 1)
            tready_from = d0 + 1
            # the syndrome queued behind follows from this d0
            queued = None
            if k + 1 < len(packets):
                nxt = packets[k + 1]
                a_next = self.arrival(nxt, a + 1 + nxt.gap, tready_from)
                ntag, nzero, _ = self.classify(nxt)
                if not ntag and not nzero:
                    queued = (a_next, self.settings_at(a_next))
            out = self._one(pkt, seq, st, a, d0, tag, zero, syn, gap, queued)

            h = int(max(out.handoff, egress_free))
            out.handoff = h
            h_prev = h
            offer = h + 1
            for beat in range(COR_BEATS):
                accept = self.cor_accept(offer)
                if beat == COR_BEATS - 1:
                    status_offer, status_accept = offer, accept
                offer = accept + 1
            egress_free = status_accept
            age = min(AGE_MAX, status_offer - a)
            out.status |= (min(CYCLES_MAX, age) << ST_CYCLES) | (int(age > st.budget) << ST_LATE)
            out.late = min(AGE_MAX, status_accept - a) > st.budget
            out.last_beat_age = status_accept - a

            if out.decode is not None and self.export and self.export_exact:
                e = int(out.decode.stop_e)
                # the earliest and the latest cycle the previous export's last beat is accepted;
                # a last beat accepted in the cycle before the copy's free sample leaves it free
                if export_busy[0] > e + EXPORT_COPY - 2:
                    out.status |= 1 << ST_EXPORT_SKIPPED
                    out.export_skipped = True
                    out.export = None
                elif export_busy[1] <= e + EXPORT_COPY - 2:
                    first = e + EXPORT_FIRST
                    export_busy = (first + self.drain[0] - 1, first + self.drain[1] - 1)
                else:
                    raise AmbiguousTiming(f"export skip of {seq:x} depends on the consumer")
            outcomes.append(out)
        return outcomes

    def _one(self, pkt, seq, st, a, d0, tag, zero, syn, gap, queued):
        slot = pkt.slot
        status = seq | (slot << ST_SLOT) | (self.active << ST_BANK)
        status |= int(gap) << ST_SEQ_GAP
        out = Outcome(seq, status, (1 << 64) - 1, [0] * 24, d0=d0, arrival=a)
        out.seq_gap = gap
        out.settings = st
        if tag or zero:
            out.rejected = tag
            out.all_zero = zero
            if tag:
                out.status |= 1 << ST_REJECTED
            else:
                out.status |= 1 << ST_CONVERGED
            out.handoff = d0 + 1
            return out
        core = self.core(self.active, slot)
        res = core.decode(syn, st, d0=d0, arrival=a, queued=queued)
        g = core.g
        out.decode = res
        out.columns = column_words(res.hd, g.z, g.nb)
        out.status |= (int(res.converged) << ST_CONVERGED) | (res.legs << ST_LEGS)
        out.status |= (res.iterations << ST_ITERATIONS) | (weight_field(res.weight) << ST_WEIGHT)
        if self.export:
            out.export = export_beats(res.post, g.z, g.nb)
        out.handoff = res.stop_e + D_FIN
        return out


def first_beat_seq(pkt):
    """Sequence number on the first beat, where a change from beat 0 already flips bit 0."""
    return pkt.seq ^ 1 if pkt.change == 0 else pkt.seq
