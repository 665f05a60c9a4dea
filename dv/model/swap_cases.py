"""Case writer of the bank swap cases (definitions with "host": "swap")."""

import copy

import numpy as np

from . import banks
from . import cases
from . import cbp_model as cm
from . import tables

CONTROL_SWAP = 1
CONTROL_CLEAR = 2
ERROR_SWAP_REFUSED = 1
ERROR_TAG = 1 << 2
ERROR_SEQ_GAP = 1 << 3
IDLE_STATUS_MASK = 0xF1F


def image_of(table, corrupt):
    beats = tables.build_image(table)
    if corrupt == "crc":
        beats[988] ^= 1
    elif corrupt == "magic":
        beats[0] ^= 1
    elif corrupt is not None:
        raise ValueError(f"unknown corruption {corrupt}")
    return beats, tables.check_image(beats)


class Writer:
    def __init__(self, folder, defn, build):
        self.folder = folder
        self.defn = defn
        self.relay = self.export = build == "default"
        self.seed = defn.get("seed", 1)
        self.rng = np.random.default_rng(self.seed)
        self.settings = cm.Settings(**defn.get("settings", {}))
        self.stored = self.settings.stored(self.relay)
        self.state = banks.BankState()
        self.host = cases.Host()
        self.images = {}
        self.code_files = {}
        self.swap_error = False
        self.prev_seq = None
        self.seq = defn.get("seq_start", 0x100)
        self.outcomes = []
        self.syndrome_lines = []
        self.d0_lines = []
        self.exact_d0 = True
        self.notes = []
        # a tracker stall window repeats in every batch, counted from its start
        self.cor_stall = tuple(defn["cor_stall"]) if "cor_stall" in defn else None

    # tables

    def build_tables(self):
        for n, (name, spec) in enumerate(sorted(self.defn["tables"].items())):
            table, _ = cases.build_slot_table(spec, spec["slot"], self.seed * 16 + n)
            beats, code = image_of(table, spec.get("corrupt"))
            tables.write_image(self.folder / f"{name}.txt", beats)
            self.images[name] = (table, code)

    def note_code(self, bank, slot, table):
        key = (bank, slot)
        blocks = (table.code.z, table.code.mb, table.code.nb, tuple(table.code.blocks))
        if self.code_files.get(key, blocks) != blocks:
            raise ValueError(f"bank {bank} slot {slot} holds two codes in one case")
        self.code_files[key] = blocks
        cases.write_code_file(self.folder / f"code_{bank}_{slot}.txt", table.code)

    # host reads of the bank state

    def read_idle_state(self):
        state = self.state
        self.host.read("STATUS", state.active | state.valid_bits(), IDLE_STATUS_MASK)
        self.host.read("SLOT_CODES", state.slot_codes(), 0xFFFF)
        self.host.read("ERROR", int(self.swap_error), ERROR_SWAP_REFUSED)
        self.host.read("CNT_SWAP_REFUSED", state.refused)

    def after_load(self):
        self.host.read("LOAD_RESULT", self.state.load_result, 0x13F)
        for (bank, slot), table in self.state.tables.items():
            self.note_code(bank, slot, table)

    # steps between traffic

    def step_swap(self):
        self.host.write("CONTROL", CONTROL_SWAP)
        before = self.state.refused
        self.state.swap()
        self.swap_error |= self.state.refused > before
        self.read_idle_state()

    def step_load(self, name, swap_beat=None):
        table, code = self.images[name]
        if swap_beat is None:
            self.host.cmd(f"load {name}.txt")
        else:
            self.host.cmd(f"load_write {name}.txt {swap_beat} {cases.REG['CONTROL']:02x} "
                          f"{CONTROL_SWAP:x}")
            # the first beat has been accepted by then, so the load is in progress
            self.state.refused += 1
            self.swap_error = True
        self.host.cmd("wait_load")
        bank = self.state.start_load(table.slot)
        self.state.finish_load(bank, table.slot, table, code)
        self.after_load()
        self.read_idle_state()

    def step_control(self, value):
        self.host.write("CONTROL", value)
        if value & CONTROL_SWAP:
            before = self.state.refused
            self.state.swap()
            self.swap_error |= self.state.refused > before
        if value & CONTROL_CLEAR:
            # the clear wins over the refusal counted in the same cycle
            if self.outcomes:
                raise ValueError("a counter clear after traffic would upset the final reads")
            self.state.refused = 0
        self.read_idle_state()

    def step_clear(self):
        self.host.write("ERROR", ERROR_SWAP_REFUSED)
        self.swap_error = False
        self.read_idle_state()

    # traffic

    def draw(self, items):
        """Packets of the items, and the offset from the previous handoff at which each packet
        whose item gives after_handoff must have its last beat accepted."""
        packets = []
        targets = {}
        for item in items:
            name = item.get("table")
            table = self.images[name][0] if name else self.state.tables.get(
                (self.state.active, item.get("slot", 0)))
            drawn, notes, self.seq = cases.draw_packets([item], self.seq, {item.get("slot", 0): table},
                                                        self.settings, self.relay, self.rng)
            if "after_handoff" in item:
                targets.update({len(packets) + n: item["after_handoff"] for n in range(len(drawn))})
            packets += drawn
            self.notes += notes
        return packets, targets

    def fit_gaps(self, packets, targets, events):
        """Moves the gap of every targeted packet until its last beat lands at its offset from
        the previous handoff. The handoff can shift with the queued arrival through the
        deadline rule, so the runs repeat until nothing moves."""
        for _ in range(4 * len(targets) + 4):
            _, outcomes = self.simulate(packets, events, 1)
            for k in sorted(targets):
                if k == 0:
                    raise ValueError("after_handoff needs a packet before it")
                want = outcomes[k - 1].handoff + targets[k]
                if outcomes[k].arrival != want:
                    packets[k].gap += want - outcomes[k].arrival
                    if packets[k].gap < 0:
                        raise ValueError(f"packet {k} cannot end {targets[k]} cycles after "
                                         f"the handoff of packet {k - 1}")
                    break
            else:
                return
        raise ValueError("no gaps put every targeted packet at its handoff offset")

    def events_of(self, spec):
        events = []
        for item in spec:
            if "swap_at" in item:
                events.append({"kind": "swap_at", "at": item["swap_at"]})
            elif "swap_with" in item:
                packet, beat = item["swap_with"]
                events.append({"kind": "swap_with", "packet": packet, "beat": beat})
            elif "clear_with" in item:
                packet, beat, value = item["clear_with"]
                events.append({"kind": "clear_with", "packet": packet, "beat": beat,
                               "value": value})
            elif "load" in item:
                events.append({"kind": "load", "name": item["load"], "at": item.get("at"),
                               "image": self.images[item["load"]]})
            elif "load_swap" in item:
                name, beat = item["load_swap"]
                events.append({"kind": "load_swap", "name": name, "beat": beat,
                               "at": item.get("at"), "image": self.images[name]})
            elif "load_held_swap" in item:
                name = item["load_held_swap"]
                events.append({"kind": "load_held_swap", "name": name, "at": item.get("at"),
                               "image": self.images[name]})
            elif "status_at" in item:
                events.append({"kind": "status_at", "at": item["status_at"]})
            elif "status_near" in item:
                packet, point, offset = item["status_near"]
                events.append({"kind": "status_near", "packet": packet, "point": point,
                               "offset": offset})
            else:
                raise ValueError(f"unknown event {item}")
        return events

    def simulate(self, packets, events, delay):
        sim = banks.SwapSystem(copy.deepcopy(self.state), self.stored, self.relay, self.export,
                               events, delay, cases.WRITE_SPAN, prev_seq=self.prev_seq,
                               cor_stall=self.cor_stall)
        outcomes = sim.run(packets)
        return sim, outcomes

    @staticmethod
    def signature(sim, outcomes):
        # the testbench checks CYCLES and LATE against its own measured age
        outs = [(o.seq, o.status & ~cm.TIMING_MASK, tuple(o.columns), tuple(o.export or ()),
                 o.bank) for o in outcomes]
        events = [(e["kind"], e.get("first"), e.get("window") and sim.status_of(e))
                  for e in sim.events]
        return outs, events, sim.swaps and [ok for _, _, ok in sim.swaps], sim.state.refused

    def step_traffic(self, spec):
        packets, targets = self.draw(spec["syndromes"])
        events = self.events_of(spec.get("events", []))
        if targets:
            self.fit_gaps(packets, targets, events)
        timed = any(e["kind"] in ("swap_with", "clear_with", "load_swap") for e in events)
        runs = [self.simulate(packets, events, delay)
                for delay in ([1, cases.WRITE_SPAN] if timed else [1])]
        sim, outcomes = runs[0]
        for other, other_outcomes in runs[1:]:
            if self.signature(sim, outcomes) != self.signature(other, other_outcomes):
                raise cm.AmbiguousTiming("outcome depends on the register port's response time")
            if [o.d0 for o in outcomes] != [o.d0 for o in other_outcomes]:
                self.exact_d0 = False
            for out, other in zip(outcomes, other_outcomes):
                if (out.status ^ other.status) & cm.TIMING_MASK:
                    out.mask &= ~cm.TIMING_MASK

        for k, event in enumerate(sim.events):
            if event["kind"] in ("swap_with", "clear_with"):
                pkt = packets[event["packet"]]
                self.host.cmd(f"park {cm.first_beat_seq(pkt):x} {event['beat']}")
        self.host.cmd("start")
        control = f"{cases.REG['CONTROL']:02x} {CONTROL_SWAP:x}"
        for event in sim.events:
            kind = event["kind"]
            if event.get("at") is not None:
                self.host.cmd(f"idle_until {event['at']}")
            if kind == "swap_at":
                self.host.cmd(f"write {control}")
            elif kind == "swap_with":
                self.host.cmd(f"write_release {control}")
            elif kind == "clear_with":
                self.host.cmd(f"write_release {cases.REG['ERROR']:02x} {event['value']:x}")
            elif kind == "load":
                first, last = event["first"]
                self.host.cmd(f"load_window {event['name']}.txt {first} {last}")
            elif kind == "load_swap":
                self.host.cmd(f"load_write {event['name']}.txt {event['beat']} {control}")
            elif kind == "load_held_swap":
                self.host.cmd(f"load_with_write {event['name']}.txt {control}")
            elif kind == "status_at":
                value, mask = sim.status_of(event)
                self.host.read("STATUS", value, mask)
            elif kind == "status_near":
                value, mask = sim.status_of(event)
                self.host.cmd(f"read_at {event['window'][0]} {cases.REG['STATUS']:02x} "
                              f"{value:x} {mask:x}")
        self.host.cmd("wait_done")
        self.swap_error |= sim.state.refused > self.state.refused
        self.state = sim.state
        if sim.loads:
            self.host.cmd("wait_load")
            self.after_load()
        self.read_idle_state()
        if spec.get("check_flags"):
            # TAG and SEQ_GAP of this batch alone, the flags of earlier batches being cleared
            flags = (int(any(o.rejected for o in outcomes)) << 2
                     | int(any(o.seq_gap for o in outcomes)) << 3)
            self.host.read("ERROR", flags, ERROR_TAG | ERROR_SEQ_GAP)
            if spec.get("clear_flags"):
                self.host.write("ERROR", ERROR_TAG | ERROR_SEQ_GAP)

        for out in outcomes:
            if out.table is not None:
                self.note_code(out.bank, out.table.slot, out.table)
        if self.syndrome_lines:
            self.syndrome_lines.append("batch")
        self.syndrome_lines += [cases.fmt_packet(p) for p in packets]
        self.d0_lines += [f"{o.seq:x} {o.d0}" for o in outcomes]
        self.outcomes += outcomes
        if packets:
            self.prev_seq = cm.first_beat_seq(packets[-1])

    # files

    def write(self):
        self.folder.mkdir(parents=True, exist_ok=True)
        self.build_tables()
        host = self.host
        host.read("ID", cases.ID_VALUE)
        host.read("CAPABILITY", cases.capability(self.relay, self.export))
        cases.write_settings(host, self.settings, self.stored, [k for k, _ in cases.SETTING_REGS])
        self.read_idle_state()
        for step in self.defn["steps"]:
            if "swap" in step:
                self.step_swap()
            elif "load" in step:
                self.step_load(step["load"])
            elif "load_swap" in step:
                self.step_load(*step["load_swap"])
            elif "control" in step:
                self.step_control(step["control"])
            elif "clear_error" in step:
                self.step_clear()
            elif "traffic" in step:
                self.step_traffic(step["traffic"])
            else:
                raise ValueError(f"unknown step {step}")

        # the swap flag is checked above, and cleared so that the common final reads hold
        if self.swap_error:
            host.write("ERROR", ERROR_SWAP_REFUSED)
        cases.final_reads(host, self.outcomes, self.stored, True, self.export)

        folder = self.folder
        (folder / "host.txt").write_text(host.text())
        (folder / "syndromes.txt").write_text("\n".join(self.syndrome_lines) + "\n")
        keys = {"cor_ready": "always", "post_ready": "always", "seed": self.seed,
                "max_cycles": self.defn.get("max_cycles", 200000),
                "check_bound": int(self.cor_stall is None),
                "exact_d0": int(self.exact_d0), "export_exact": 1}
        if self.cor_stall is not None:
            keys["cor_stall"] = f"{self.cor_stall[0]} {self.cor_stall[1]}"
        (folder / "settings.txt").write_text("".join(f"{k} {v}\n" for k, v in keys.items()))
        with open(folder / "expected.txt", "w") as f:
            for out in self.outcomes:
                if self.cor_stall is None and out.last_beat_age > out.settings.budget:
                    raise ValueError(f"model misses the bound for {out.seq:x}")
                cols = " ".join(f"{c:x}" for c in out.columns)
                f.write(f"{out.seq:x} {out.status:x} {out.mask:x} {cols}\n")
        with open(folder / "export.txt", "w") as f:
            for out in self.outcomes:
                if self.export and out.decode is not None and out.export is not None:
                    f.write(f"{out.seq:x} " + " ".join(f"{b:x}" for b in out.export) + "\n")
        with open(folder / "hd.txt", "w") as f, open(folder / "passes.txt", "w") as g:
            for out in self.outcomes:
                if out.decode is None:
                    continue
                code = out.table.code
                for t, hd in out.decode.hd_trace:
                    cols = " ".join(f"{c:x}" for c in cm.column_words(hd, code.z, code.nb))
                    f.write(f"{out.seq:x} {t} {cols}\n")
                for kind, t, offset in out.decode.passes:
                    g.write(f"{out.seq:x} {kind} {t} {offset}\n")
        with open(folder / "decodes.txt", "w") as f:
            if self.exact_d0:
                f.write("".join(line + "\n" for line in self.d0_lines))
        summary = cases.summarize(self.outcomes, self.notes)
        summary += "".join(f"bank {o.bank} seq {o.seq:x}\n" for o in self.outcomes)
        summary += f"swaps refused {self.state.refused}\n"
        (folder / "summary.txt").write_text(summary)
        return summary


def write_case(folder, defn, build):
    return Writer(folder, defn, build).write()
