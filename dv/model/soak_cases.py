"""Soak cases: long random runs drawn from one seed."""

import copy
import functools

import numpy as np

from . import banks
from . import cases
from . import cbp_model as cm
from . import codes
from . import tables
from .reset_cases import RESET_VALUES, phase_cycles
from .swap_cases import Writer as SwapWriter

CODE_POOL = ["gb_max", "irregular", "gb_small", "lp_z17", "gb_z63", "gb_three_beat", "one_row"]
LAYOUTS = ["spread", "conflict"]
PRIORS = [{"p": 0.01}, {"p": 0.02}, {"low": 2, "high": 12}, {"low": 1, "high": 20},
          {"low": 3, "high": 9, "negative": 0.03}]
GAPS = [0, 0, 0, 1, 2, 5, 20, 60, 200, 500, 900]

CONTROL_SWAP = 1
CONTROL_CLEAR = 2
ERROR_BITS = ["swap_refused", "table", "tag", "seq_gap", "late", "export_skip"]
ALL_ERRORS = (1 << len(ERROR_BITS)) - 1

# a draw that the model cannot time exactly is thrown away and drawn again
DRAW_TRIES = 80
# a reset lands this many cycles after the host's last command of the batch, or later
RESET_AFTER_HOST = 12


class Unbounded(Exception):
    """The model itself misses the latency bound, which the specification rules out."""


@functools.lru_cache(maxsize=None)
def layout_of(code_name, slot, layout, seed):
    m0, m1, _ = codes.get_code(code_name)
    code = m1 if slot == 1 else m0
    if layout == "conflict":
        try:
            return code, tables.conflict_table_layout(code, seed)
        except ValueError:
            pass
    colmap = tables.spread_column_map(code, seed)
    return code, (colmap, tables.greedy_ordering(code, colmap))


class SoakSystem(banks.SwapSystem):
    """Swap system whose host also writes settings at fixed traffic cycles, and whose loads
    take the table that fits the bank they land in."""

    def __init__(self, *args, writes=(), make_table=None, post_ready=100, **kwargs):
        super().__init__(*args, **kwargs)
        # the n-th write of a group takes effect in its own window, as in the directed cases
        current = copy.copy(self.timeline[0][2])
        for event in writes:
            for n, (key, value) in enumerate(event["settings"].items()):
                setattr(current, key, value)
                self.timeline.append((event["at"] + 1 + cases.WRITE_MIN * n,
                                      event["at"] + self.write_span * (n + 1),
                                      current.stored(self.relay)))
                current = copy.copy(current)
        self.make_table = make_table
        self.drain = cm.drain_bounds(post_ready)

    def arrival_of(self, k, pkt, present, tready_from):
        # the host writes as soon as the beat is parked, so a first beat that would also wait
        # for s_syn_tready misses the write response
        if self.parks.get(k) == 0 and tready_from > present:
            raise cm.AmbiguousTiming(f"parked first beat of packet {k} is held off")
        return super().arrival_of(k, pkt, present, tready_from)

    def _run_event(self, event, when):
        kind = event["kind"]
        if kind == "write":
            self.origin = 0
            count = len(event["settings"])
            self.host_free = (when[0] + 2 + cases.WRITE_MIN * (count - 1),
                              when[1] + self.write_span * count + 1)
            return
        if kind == "load" and "image" not in event:
            name, table, code = self.make_table(self.state.inactive, event)
            event["name"] = name
            event["image"] = (table, code)
        super()._run_event(event, when)


class Soak:
    def __init__(self, folder, defn, build):
        self.folder = folder
        self.defn = defn
        self.relay = self.export = build == "default"
        self.seed = defn["seed"]
        self.rng = np.random.default_rng(self.seed)
        self.mode = defn.get("mode", "exact")
        if self.mode not in ("exact", "backpressure"):
            raise ValueError(f"unknown soak mode {self.mode}")
        self.exact = self.mode == "exact"
        self.host = cases.Host()
        self.notes = []
        self.images = {}  # name -> (table, loader code, beats)
        self.variants = 0

        # one code per bank and slot, the same in both banks under random backpressure
        pool = [c for c in CODE_POOL if c in defn.get("codes", CODE_POOL)]
        picks = self.rng.choice(pool, 4)
        self.codes = {(0, 0): picks[0], (0, 1): picks[1]}
        if self.exact:
            self.codes.update({(1, 0): picks[2], (1, 1): picks[3]})
        else:
            self.codes.update({(1, 0): picks[0], (1, 1): picks[1]})

        self.cor_ready = defn.get("cor_ready", "always" if self.exact else 50)
        self.post_ready = defn.get("post_ready", "always")
        self.cor_stall = tuple(defn["cor_stall"]) if "cor_stall" in defn else None
        if not self.exact and self.cor_stall is not None:
            raise ValueError("a stall window needs exact timing")
        self.exact_d0 = True

        self.reset_state()
        self.expected = []
        self.traced = []
        self.batches = []
        self.d0_lines = []
        self.all_budgets_bounded = True
        self.stats = {"resets": 0, "swaps_in_traffic": 0, "loads_in_traffic": 0,
                      "writes_in_traffic": 0, "refused": 0, "bad_loads": 0, "clears": 0}

    # state since reset

    def reset_state(self):
        self.state = banks.BankState()
        self.settings = cm.Settings()
        self.prev_seq = None
        self.counted = []
        self.refused = 0
        self.errors = dict.fromkeys(ERROR_BITS, False)
        self.irq_enable = 0
        self.last_tag = 0

    @property
    def stored(self):
        return self.settings.stored(self.relay)

    # tables

    def make_table(self, bank, slot, corrupt=None):
        """A new table of the code that bank and slot hold in this case."""
        rng = self.rng
        name = f"t{self.variants}"
        self.variants += 1
        code_name = self.codes[(bank, slot)]
        layout = LAYOUTS[int(rng.integers(len(LAYOUTS)))]
        code, (colmap, ordering) = layout_of(code_name, slot, layout, int(rng.integers(2)))
        prior = PRIORS[int(rng.integers(len(PRIORS)))]
        base, junk = cases.make_priors(prior, rng)
        used = np.zeros(tables.QUBITS, bool).reshape(24, 64)
        used[:code.nb, :code.z] = True
        used = used.reshape(-1)
        priors = np.where(used, base, junk)
        strengths = rng.integers(0, 16, (tables.LEGS, tables.QUBITS))
        strengths[0] = np.where(used, int(rng.integers(3, 9)), strengths[0])
        table = tables.Table(code, colmap, ordering, np.asarray(priors, int),
                             np.asarray(strengths, int), slot)
        beats = tables.build_image(table)
        if corrupt == "crc":
            beats[988] ^= 1 << int(rng.integers(32))
        elif corrupt == "magic":
            beats[0] ^= 1
        loader = tables.check_image(beats)
        self.images[name] = (table, loader, beats)
        return name, table, loader

    def write_images(self):
        for name, (_, _, beats) in self.images.items():
            tables.write_image(self.folder / f"{name}.txt", beats)
        for (bank, slot), code_name in self.codes.items():
            m0, m1, _ = codes.get_code(code_name)
            cases.write_code_file(self.folder / f"code_{bank}_{slot}.txt", m1 if slot else m0)

    # host steps between traffic

    def read(self, name, value, mask=0xFFFFFFFF):
        self.host.read(name, value, mask)

    def read_banks(self):
        state = self.state
        self.read("STATUS", state.active | state.valid_bits(), 0xF1F)
        self.read("SLOT_CODES", state.slot_codes(), 0xFFFF)

    def swap_idle(self):
        self.host.write("CONTROL", CONTROL_SWAP)
        before = self.state.refused
        self.state.swap()
        if self.state.refused > before:
            self.refused += 1
            self.errors["swap_refused"] = True
            self.stats["refused"] += 1
        self.read_banks()

    def load_idle(self, slot, corrupt=None):
        bank = self.state.inactive
        name, table, loader = self.make_table(bank, slot, corrupt)
        self.host.cmd(f"load {name}.txt")
        self.host.cmd("wait_load")
        self.state.start_load(slot)
        self.state.finish_load(bank, slot, table, loader)
        if loader != tables.OK:
            self.errors["table"] = True
            self.stats["bad_loads"] += 1
        self.read("LOAD_RESULT", self.state.load_result, 0x13F)
        self.read_banks()

    def write_settings(self, changed):
        self.settings = cm.Settings(**{**vars(self.settings), **changed})
        stored = self.stored
        for key, reg in cases.SETTING_REGS:
            if key in changed:
                self.host.write(reg, changed[key])
                self.host.read(reg, getattr(stored, key))

    def draw_settings(self, count):
        """Random writes of a few settings, some outside the stored ranges."""
        rng = self.rng
        keys = [k for k, _ in cases.SETTING_REGS]
        if not self.exact:
            keys.remove("budget")
        chosen = rng.choice(keys, min(count, len(keys)), replace=False)
        out = {}
        for key in chosen:
            if key == "budget":
                out[key] = int(rng.choice([1150, 1150, 900, 600, 350, 200, 120, 40, 65535]))
            elif key == "queue_share":
                out[key] = int(rng.choice([0, 64, 128, 256, 400, 700]))
            elif key == "iter_first":
                out[key] = int(rng.choice([0, 1, 2, 4, 8, 12, 20, 40]))
            elif key == "iter_next":
                out[key] = int(rng.choice([0, 1, 2, 3, 6, 10, 0x105]))
            elif key == "legs":
                out[key] = int(rng.choice([0, 1, 2, 3, 4, 8, 15]))
            elif key == "solutions":
                out[key] = int(rng.choice([0, 1, 1, 2, 3, 12]))
            elif key == "alpha":
                out[key] = int(rng.choice([8, 10, 12, 14, 16, 31]))
        return out

    def setup(self):
        """Settings, tables and the swap after a reset or at the start."""
        rng = self.rng
        if not self.exact:
            self.write_settings({"budget": 65535})
        self.write_settings(self.draw_settings(int(rng.integers(1, 5))))
        if rng.random() < 0.3:
            self.swap_idle()
        slots = [0, 1] if rng.random() < 0.6 else [int(rng.integers(2))]
        for slot in slots:
            self.load_idle(slot)
        self.swap_idle()

    def checkpoint(self):
        """Counters, ERROR and irq after a batch, then maybe a clear."""
        rng = self.rng
        counted = self.counted
        decoded = [o for o in counted if o.decode is not None]
        self.read("CNT_SYNDROMES", len(counted))
        self.read("CNT_CORRECTIONS", len(counted))
        self.read("CNT_CONVERGED", sum(1 for o in counted if o.status >> cm.ST_CONVERGED & 1))
        self.read("CNT_REJECTED", sum(1 for o in counted if o.rejected))
        self.read("CNT_SEQ_GAP", sum(1 for o in counted if o.seq_gap))
        self.read("CNT_ITERATIONS", sum(o.decode.iterations for o in decoded))
        self.read("CNT_CUTOFF", sum(1 for o in decoded if o.decode.cutoff))
        self.read("CNT_SWAP_REFUSED", self.refused)
        known = ALL_ERRORS
        if self.exact:
            self.read("CNT_LATE", sum(1 for o in counted if o.late))
            self.read("CNT_EXPORT_SKIP", sum(1 for o in counted if o.export_skipped))
        else:
            self.read("CNT_LATE", 0)
            if self.export:
                known &= ~(1 << ERROR_BITS.index("export_skip"))
            else:
                self.read("CNT_EXPORT_SKIP", 0)
        if self.last_tag:
            self.read("TAG_STATUS", self.last_tag, 7)
        error = sum(int(self.errors[b]) << n for n, b in enumerate(ERROR_BITS))
        self.read("ERROR", error, known)
        if self.irq_enable & ~known == 0:
            self.host.cmd(f"irq {int(error & self.irq_enable != 0)}")
        for key, reg in cases.SETTING_REGS:
            self.host.read(reg, getattr(self.stored, key))

        if rng.random() < 0.4:
            # write-1-to-clear of a random subset, the unknown bits included
            clear = int(rng.integers(1, ALL_ERRORS + 1))
            self.host.write("ERROR", clear)
            for n, bit in enumerate(ERROR_BITS):
                if clear >> n & 1:
                    self.errors[bit] = False
            error = sum(int(self.errors[b]) << n for n, b in enumerate(ERROR_BITS))
            self.read("ERROR", error, known | clear)
        if rng.random() < 0.25:
            self.host.write("CONTROL", CONTROL_CLEAR)
            self.counted = []
            self.refused = 0
            self.stats["clears"] += 1
            self.read("CNT_CORRECTIONS", 0)
            self.read("CNT_SWAP_REFUSED", 0)

    def after_reset(self):
        self.stats["resets"] += 1
        self.reset_state()
        values = dict(RESET_VALUES)
        values["CAPABILITY"] = cases.capability(self.relay, self.export)
        for name, value in values.items():
            self.read(name, value)
        self.host.cmd("irq 0")

    # syndromes

    def draw_items(self):
        rng = self.rng
        items = []
        for _ in range(int(rng.integers(3, 13))):
            slot = int(rng.integers(2))
            item = {"slot": slot, "gap": int(rng.choice(GAPS))}
            kind = rng.random()
            if kind < 0.45:
                item.update(type="random", p=float(rng.uniform(0.004, 0.02)))
            elif kind < 0.6:
                item.update(type="random", weight=int(rng.integers(20, 120)), want="unconverged",
                            tries=20)
            elif kind < 0.72:
                item.update(type="zero", junk=bool(rng.random() < 0.5))
            elif kind < 0.8:
                item.update(type="random", p=0.01, junk=True)
            elif kind < 0.9:
                beats = int(rng.choice([1, 6, 11, 13, 20]))
                item.update(type="random", p=0.01, beats=beats)
            else:
                item.update(type="random", p=0.01, change=int(rng.integers(1, 12)))
            if rng.random() < 0.1:
                item["seq_skip"] = int(rng.integers(1, 5))
            items.append(item)
        return items

    def draw_packets(self, items, slot_tables):
        packets = []
        seq = self.seq
        for item in items:
            slot = item["slot"]
            available = slot_tables.get(slot) or next(iter(slot_tables.values()), None)
            if available is None:
                # no valid slot anywhere, so every packet is rejected whatever its rows
                available = self.images[next(iter(self.images))][0]
            if "weight" in item:
                item = dict(item, weight=min(item["weight"], available.code.n // 4))
            try:
                drawn, notes, seq = cases.draw_packets([item], seq, {slot: available},
                                                       self.settings, self.relay, self.rng)
            except RuntimeError:
                plain = {k: v for k, v in item.items() if k not in ("want", "tries")}
                drawn, notes, seq = cases.draw_packets([plain], seq, {slot: available},
                                                       self.settings, self.relay, self.rng)
            packets += drawn
        return packets, seq

    # batches

    def batch_exact(self):
        rng = self.rng
        for _ in range(DRAW_TRIES):
            checkpoint = (copy.deepcopy(self.state), self.variants, dict(self.images))
            try:
                plan = self.draw_exact_batch()
                break
            except (cm.AmbiguousTiming, ValueError) as why:
                self.state, self.variants, self.images = checkpoint
                last = why
        else:
            raise RuntimeError(f"no exact batch drawn in {DRAW_TRIES} tries: {last}")
        packets, sim, outcomes, events, reset_cut, settings_after, parked = plan

        host = self.host
        for k, beat in parked:
            host.cmd(f"park {cm.first_beat_seq(packets[k]):x} {beat}")
        host.cmd(f"write {cases.REG['IRQ_ENABLE']:02x} {self.irq_enable:x}")
        host.cmd("start")
        control = f"{cases.REG['CONTROL']:02x} {CONTROL_SWAP:x}"
        for event in sim.events:
            kind = event["kind"]
            if event.get("at") is not None:
                host.cmd(f"idle_until {event['at']}")
            if kind == "swap_at":
                host.cmd(f"write {control}")
                self.stats["swaps_in_traffic"] += 1
            elif kind == "swap_with":
                host.cmd(f"write_release {control}")
                self.stats["swaps_in_traffic"] += 1
            elif kind == "load":
                first, last = event["first"]
                host.cmd(f"load_window {event['name']}.txt {first} {last}")
                self.stats["loads_in_traffic"] += 1
                if event["image"][1] != tables.OK:
                    self.errors["table"] = True
                    self.stats["bad_loads"] += 1
            elif kind == "status_at":
                value, mask = sim.status_of(event)
                host.read("STATUS", value, mask)
            elif kind == "write":
                for key, value in event["settings"].items():
                    host.write(dict(cases.SETTING_REGS)[key], value)
                self.stats["writes_in_traffic"] += 1

        new_refusals = sim.state.refused - self.state.refused
        self.refused += new_refusals
        self.stats["refused"] += new_refusals
        self.errors["swap_refused"] |= new_refusals > 0
        self.state = sim.state
        self.settings = settings_after
        self.record(packets, outcomes)
        if reset_cut is None:
            host.cmd("wait_done")
            if sim.loads:
                host.cmd("wait_load")
                host.read("LOAD_RESULT", self.state.load_result, 0x13F)
            self.keep(outcomes)
            self.read_banks()
            self.checkpoint()
        else:
            host.cmd(f"reset_at {reset_cut} {int(rng.integers(1, 4))}")
            self.expected += cut_outcomes(outcomes, reset_cut, sim.drain)
            self.after_reset()
            self.setup()

    def draw_exact_batch(self):
        rng = self.rng
        changed = self.draw_settings(int(rng.integers(0, 4)))
        settings = cm.Settings(**{**vars(self.settings), **changed})
        self.irq_enable = int(rng.integers(0, 64))
        active_tables = {s: t for (b, s), t in self.state.tables.items() if b == self.state.active}
        packets, seq = self.draw_packets(self.draw_items(), active_tables)

        # host commands during the traffic, in order
        events = []
        parked = []
        if rng.random() < 0.3 and packets:
            k = int(rng.integers(len(packets)))
            beat = packets[k].beats - 1 if rng.random() < 0.6 else int(rng.integers(packets[k].beats))
            events.append({"kind": "swap_with", "packet": k, "beat": beat})
            parked.append((k, beat))
        # host commands land near the moments where the traffic changes state, or anywhere
        moments = self.moments(packets, settings)
        at = 0
        writes = []
        for _ in range(int(rng.integers(1, 6))):
            if moments and rng.random() < 0.7:
                at = max(at + 20, int(rng.choice(moments)) - int(rng.integers(0, 15)))
            else:
                at += int(rng.integers(20, 1500))
            roll = rng.random()
            if roll < 0.35:
                event = {"kind": "write", "at": at,
                         "settings": self.draw_settings(int(rng.integers(1, 3)))}
                writes.append(event)
            elif roll < 0.6:
                event = {"kind": "swap_at", "at": at}
            elif roll < 0.8:
                event = {"kind": "load", "at": at, "slot": int(rng.integers(2))}
                if rng.random() < 0.15:
                    event["corrupt"] = "crc"
                at += tables.IMAGE_BEATS + 2 * cases.WRITE_SPAN
            else:
                event = {"kind": "status_at", "at": at}
            events.append(event)

        # both runs of a draw must load the same table for an event
        made = {}

        def table_for(bank, event):
            key = (event["index"], bank)
            if key not in made:
                made[key] = self.make_table(bank, event["slot"], event.get("corrupt"))
            return made[key]

        for n, event in enumerate(events):
            event["index"] = n
        delays = [1, cases.WRITE_SPAN] if parked else [1]
        runs = []
        for delay in delays:
            sim = SoakSystem(copy.deepcopy(self.state), settings.stored(self.relay), self.relay,
                             self.export, [dict(e) for e in events], delay, cases.WRITE_SPAN,
                             prev_seq=self.prev_seq, cor_stall=self.cor_stall, writes=writes,
                             make_table=table_for, post_ready=self.post_percent)
            runs.append((sim, sim.run(packets)))
        sim, outcomes = runs[0]
        for other, other_outcomes in runs[1:]:
            if SwapWriter.signature(sim, outcomes) != SwapWriter.signature(other, other_outcomes):
                raise cm.AmbiguousTiming("outcome depends on the register port's response time")
            if [o.d0 for o in outcomes] != [o.d0 for o in other_outcomes]:
                self.exact_d0 = False
            for out, other_out in zip(outcomes, other_outcomes):
                if (out.status ^ other_out.status) & cm.TIMING_MASK:
                    out.mask &= ~cm.TIMING_MASK

        settings_after = settings
        for event in writes:
            settings_after = cm.Settings(**{**vars(settings_after), **event["settings"]})

        reset_cut = None
        if rng.random() < self.defn.get("reset_rate", 0.3) and outcomes:
            earliest = sim.host_free[1] + RESET_AFTER_HOST
            latest = max(o.arrival + o.last_beat_age for o in outcomes) + 300
            phases = [c for out in outcomes for c in phase_cycles(out, self.export)
                      if earliest <= c < latest]
            for _ in range(8):
                if phases and rng.random() < 0.7:
                    cut = int(rng.choice(phases))
                else:
                    cut = int(rng.integers(earliest, max(earliest + 1, latest)))
                try:
                    cut_outcomes(outcomes, cut, sim.drain)
                except cm.AmbiguousTiming:
                    continue
                reset_cut = cut
                break

        for out in outcomes:
            if out.settings.budget >= cm.RESERVE and out.last_beat_age > out.settings.budget:
                if self.cor_stall is None:
                    raise Unbounded(f"model misses the bound for {out.seq:x}")
            if out.settings.budget < cm.RESERVE:
                self.all_budgets_bounded = False

        if changed:
            self.write_settings(changed)
        self.seq = seq
        return packets, sim, outcomes, events, reset_cut, settings_after, parked

    def moments(self, packets, settings):
        """Last beats, decode starts, stops and handoffs of the batch without host commands."""
        sim = SoakSystem(copy.deepcopy(self.state), settings.stored(self.relay), self.relay,
                         self.export, [], 1, cases.WRITE_SPAN, prev_seq=self.prev_seq,
                         cor_stall=self.cor_stall, post_ready=self.post_percent)
        times = []
        for out in sim.run(packets):
            times += [out.arrival, out.d0, out.handoff]
            if out.decode is not None:
                times += [out.decode.stop_e + cm.L_CHK]
        return sorted(t for t in times if t > 0)

    @property
    def post_percent(self):
        return 100 if self.post_ready == "always" else int(self.post_ready)

    def batch_backpressure(self):
        rng = self.rng
        host = self.host
        changed = self.draw_settings(int(rng.integers(0, 4)))
        if changed:
            self.write_settings(changed)
        self.irq_enable = int(rng.integers(0, 64))
        active = self.state.active
        valid = sorted(s for (b, s) in self.state.tables if b == active)
        mirror = bool(valid) and rng.random() < 0.4
        items = self.draw_items()
        if mirror:
            # the same table goes into the inactive bank and a swap follows while syndromes
            # flow; binding to either bank decodes alike, so only the BANK bit is open
            slot = int(rng.choice(valid))
            for item in items:
                item["slot"] = slot
        active_tables = {s: t for (b, s), t in self.state.tables.items() if b == active}
        packets, self.seq = self.draw_packets(items, active_tables)
        bank_tables = {(active, s): t for s, t in active_tables.items()}
        system = cm.System(bank_tables, active, self.settings, self.relay, self.export, (), None,
                           self.post_percent, self.prev_seq, export_exact=False)
        outcomes = system.run(packets)
        for out in outcomes:
            out.table = active_tables.get(out.status >> cm.ST_SLOT & 1)
            out.mask &= ~cm.TIMING_MASK & ~(1 << cm.ST_EXPORT_SKIPPED)
            if mirror:
                out.mask &= ~(1 << cm.ST_BANK)
            if out.decode is not None and out.decode.max_age_margin < 20000:
                raise ValueError("a deadline decision is close under random backpressure")

        host.cmd(f"write {cases.REG['IRQ_ENABLE']:02x} {self.irq_enable:x}")
        host.cmd("start")
        if mirror:
            table = active_tables[slot]
            name = f"t{self.variants}"
            self.variants += 1
            beats = tables.build_image(table)
            self.images[name] = (table, tables.OK, beats)
            host.cmd(f"idle {int(rng.integers(0, 400))}")
            host.cmd(f"load {name}.txt")
            host.cmd("wait_load")
            host.write("CONTROL", CONTROL_SWAP)
            self.state.start_load(slot)
            self.state.finish_load(self.state.inactive, slot, table, tables.OK)
            self.state.swap()
            self.stats["loads_in_traffic"] += 1
            self.stats["swaps_in_traffic"] += 1
        host.cmd("wait_done")
        self.record(packets, outcomes)
        self.keep(outcomes)
        if mirror:
            host.read("LOAD_RESULT", self.state.load_result, 0x13F)
        self.read_banks()
        self.checkpoint()
        if rng.random() < self.defn.get("reset_rate", 0.2):
            host.cmd(f"reset_at now {int(rng.integers(1, 4))}")
            self.after_reset()
            self.setup()

    def record(self, packets, outcomes):
        self.traced += outcomes
        self.batches.append([cases.fmt_packet(p) for p in packets])
        self.d0_lines += [f"{o.seq:x} {o.d0}" for o in outcomes]
        if packets:
            self.prev_seq = cm.first_beat_seq(packets[-1])

    def keep(self, outcomes):
        self.expected += outcomes
        self.counted += outcomes
        for out in outcomes:
            if out.rejected:
                self.last_tag = out.rejected
                self.errors["tag"] = True
            self.errors["seq_gap"] |= out.seq_gap
            if self.exact:
                self.errors["late"] |= out.late
                self.errors["export_skip"] |= out.export_skipped

    def idle_step(self):
        """Table work between batches."""
        rng = self.rng
        roll = rng.random()
        if roll < 0.35:
            corrupt = "crc" if rng.random() < 0.2 else ("magic" if rng.random() < 0.1 else None)
            self.load_idle(int(rng.integers(2)), corrupt)
            if rng.random() < 0.7:
                self.swap_idle()
        elif roll < 0.45:
            self.swap_idle()

    # files

    def run(self):
        self.folder.mkdir(parents=True, exist_ok=True)
        self.seq = int(self.defn.get("seq_start", 0x100))
        self.read("ID", cases.ID_VALUE)
        self.read("CAPABILITY", cases.capability(self.relay, self.export))
        self.setup()
        for _ in range(int(self.defn.get("batches", 6))):
            if self.exact:
                self.batch_exact()
            else:
                self.batch_backpressure()
            self.idle_step()
        self.write_files()
        return self.summary()

    def write_files(self):
        folder = self.folder
        self.write_images()
        (folder / "host.txt").write_text(self.host.text())
        lines = []
        for n, batch in enumerate(self.batches):
            if n:
                lines.append("batch")
            lines += batch
        (folder / "syndromes.txt").write_text("\n".join(lines) + "\n")
        exact_d0 = int(self.exact and self.exact_d0 and self.cor_ready == "always")
        keys = {"cor_ready": self.cor_ready, "post_ready": self.post_ready, "seed": self.seed,
                "max_cycles": self.defn.get("max_cycles", 400000),
                "check_bound": int(self.exact and self.cor_stall is None
                                   and self.all_budgets_bounded),
                "exact_d0": exact_d0, "export_exact": int(self.exact)}
        if self.cor_stall is not None:
            keys["cor_stall"] = f"{self.cor_stall[0]} {self.cor_stall[1]}"
        (folder / "settings.txt").write_text("".join(f"{k} {v}\n" for k, v in keys.items()))
        with open(folder / "expected.txt", "w") as f:
            for out in self.expected:
                cols = " ".join(f"{c:x}" for c in out.columns)
                f.write(f"{out.seq:x} {out.status:x} {out.mask:x} {cols}\n")
        with open(folder / "export.txt", "w") as f:
            for out in self.expected:
                if self.export and out.decode is not None and out.export is not None:
                    f.write(f"{out.seq:x} " + " ".join(f"{b:x}" for b in out.export) + "\n")
        with open(folder / "hd.txt", "w") as f, open(folder / "passes.txt", "w") as g:
            for out in self.traced:
                if out.decode is None:
                    continue
                code = out.table.code
                for t, hd in out.decode.hd_trace:
                    cols = " ".join(f"{c:x}" for c in cm.column_words(hd, code.z, code.nb))
                    f.write(f"{out.seq:x} {t} {cols}\n")
                for kind, t, offset in out.decode.passes:
                    g.write(f"{out.seq:x} {kind} {t} {offset}\n")
        with open(folder / "decodes.txt", "w") as f:
            if exact_d0:
                f.write("".join(line + "\n" for line in self.d0_lines))
        (folder / "summary.txt").write_text(self.summary())

    def summary(self):
        text = cases.summarize(self.expected, self.notes)
        codes_used = " ".join(f"{b}{s}:{c}" for (b, s), c in sorted(self.codes.items()))
        text += f"codes {codes_used}\n"
        text += "".join(f"{k} {v}\n" for k, v in self.stats.items())
        return text


def cut_outcomes(outcomes, cut, drain):
    """Outputs that leave completely before a reset in traffic cycle cut."""
    kept = []
    for out in outcomes:
        if out.arrival + out.last_beat_age >= cut:
            continue
        if out.decode is not None and out.export is not None:
            first = out.decode.stop_e + cm.EXPORT_FIRST
            low, high = first + drain[0] - 1, first + drain[1] - 1
            if low < cut <= high:
                raise cm.AmbiguousTiming(f"export {out.seq:x} may end on either side of the reset")
            if high >= cut:
                out = copy.copy(out)
                out.export = None
        kept.append(out)
    return kept


def write_case(folder, defn, build):
    return Soak(folder, defn, build).run()
