"""Reset cases: traffic cut by resets at exact cycles, with the register state read back after each."""

import numpy as np

from . import cbp_model as cm
from . import tables
from .cases import (BANK, ID_VALUE, REG, SETTING_REGS, Host, build_slot_table, capability,
                    draw_packets, final_reads, fmt_packet, summarize, write_code_file,
                    write_settings)

IRQ_ENABLE = 0x14
LOAD_DONE = 1 << 8
ERROR_TABLE = 1 << 1
ERROR_TAG = 1 << 2
STATUS_VALID = 8
ACCESS_IRQ = 0x3F

# every readable register after reset, IRQ_ENABLE included
RESET_VALUES = {
    "ID": ID_VALUE, "CONTROL": 0, "STATUS": 0, "ERROR": 0, "IRQ_ENABLE": 0, "LOAD_RESULT": 0,
    "SLOT_CODES": 0xFFFF, "BUDGET": 1150, "QUEUE_SHARE": 256, "ITER_FIRST": 20, "ITER_NEXT": 10,
    "LEGS": 1, "SOLUTIONS": 1, "ALPHA": 12, "TAG_STATUS": 0, "CNT_SYNDROMES": 0,
    "CNT_CORRECTIONS": 0, "CNT_CONVERGED": 0, "CNT_REJECTED": 0, "CNT_SEQ_GAP": 0,
    "CNT_LATE": 0, "CNT_EXPORT_SKIP": 0, "CNT_SWAP_REFUSED": 0, "CNT_CUTOFF": 0,
    "CNT_ITERATIONS": 0,
}


def offset_of(name):
    return IRQ_ENABLE if name == "IRQ_ENABLE" else REG[name]


def slot_code_shift(slot):
    return 4 * (2 * BANK + slot)


class StepCase:
    """Walks the steps of one definition and collects the case files."""

    def __init__(self, folder, defn, build, stall=None):
        self.folder = folder
        self.defn = defn
        self.relay = self.export = build == "default"
        self.seed = defn.get("seed", 1)
        self.rng = np.random.default_rng(self.seed)
        self.traffic = {"cor_ready": "always", "post_ready": "always", "seed": self.seed,
                        "max_cycles": 400000, "check_bound": 0}
        self.traffic.update({k: v for k, v in defn.get("traffic", {}).items()})
        if self.traffic["cor_ready"] != "always":
            raise ValueError("reset cases need exact timing, cor_ready always")
        ready = self.traffic["post_ready"]
        self.post_ready = 100 if ready == "always" else int(ready)
        self.stall = stall
        if stall is not None:
            self.traffic["cor_stall"] = f"{stall[0]} {stall[1]}"
        self.host = Host()
        self.slot_tables = {}
        self.settings = cm.Settings()
        self.seq = defn.get("seq_start", 0x100)
        self.prev_seq = None
        self.ready = False  # tables loaded and swapped since the last reset
        self.loaded = ()  # slots loaded by the access after the last reset
        self.expected = []
        self.counted = []
        self.traced = []
        self.all_packets = []
        self.batches = []  # syndrome lines per started batch
        self.d0_lines = []
        self.notes = []
        self.batch_outcomes = []  # (step index, outcomes) for the stall search

    # tables and setup

    def build_tables(self):
        for spec in self.defn["slots"]:
            slot = spec["slot"]
            table, _ = build_slot_table(spec, slot, self.seed * 16 + slot)
            self.slot_tables[slot] = table
            tables.write_image(self.folder / f"slot{slot}.txt", tables.build_image(table))
            write_code_file(self.folder / f"code_{BANK}_{slot}.txt", table.code)
        self.bank_tables = {(BANK, s): t for s, t in self.slot_tables.items()}

    def read(self, name, value, mask=0xFFFFFFFF):
        self.host.cmd(f"read {offset_of(name):02x} {value & 0xFFFFFFFF:x} {mask & 0xFFFFFFFF:x}")

    def setup(self):
        stored = self.settings.stored(self.relay)
        write_settings(self.host, self.settings, stored, [key for key, _ in SETTING_REGS])
        for slot in sorted(self.slot_tables):
            if slot in self.loaded:
                continue
            self.host.cmd(f"load slot{slot}.txt")
            self.host.cmd("wait_load")
            self.read("LOAD_RESULT", LOAD_DONE | BANK << 5 | slot << 4 | tables.OK, 0x13F)
        codes_expected = 0xFFFF
        for slot in self.slot_tables:
            codes_expected &= ~(0xF << slot_code_shift(slot))
        self.read("SLOT_CODES", codes_expected)
        self.host.write("CONTROL", 1)
        valid = sum(1 << (STATUS_VALID + 2 * BANK + s) for s in self.slot_tables)
        self.read("STATUS", BANK | valid)
        self.ready = True

    # traffic

    def system(self, bank_tables, active, settings):
        return cm.System(bank_tables, active, settings, self.relay, self.export, (), self.stall,
                         self.post_ready, self.prev_seq, export_exact=True)

    def add_batch(self, packets, outcomes):
        self.all_packets += packets
        self.traced += outcomes
        self.batches.append([fmt_packet(p) for p in packets])
        self.d0_lines += [f"{o.seq:x} {o.d0}" for o in outcomes]
        if packets:
            self.prev_seq = cm.first_beat_seq(packets[-1])

    def draw(self, items):
        packets, notes, self.seq = draw_packets(items, self.seq, self.slot_tables, self.settings,
                                                self.relay, self.rng)
        self.notes += notes
        return packets

    def status_accept(self, out):
        return out.arrival + out.last_beat_age

    def export_window(self, out):
        """Earliest and latest cycle of the last export beat, or None without an export."""
        if out.decode is None or out.export is None or not self.export:
            return None
        first = out.decode.stop_e + cm.EXPORT_FIRST
        low, high = cm.drain_bounds(self.post_ready)
        return first + low - 1, first + high - 1

    def cut_at(self, outcomes, cut):
        """Outputs that leave completely before the reset in cycle cut."""
        kept = []
        for out in outcomes:
            if self.status_accept(out) >= cut:
                continue
            window = self.export_window(out)
            if window is not None:
                if window[0] < cut <= window[1]:
                    raise cm.AmbiguousTiming(f"export {out.seq:x} may or may not end before "
                                             f"the reset in cycle {cut}")
                if window[1] >= cut:
                    out.export = None
            kept.append(out)
        return kept

    def reset_cycle(self, spec, packets, outcomes, system):
        """Traffic cycle of a reset given by a point of the batch."""
        if "packet" in spec:
            k = spec["packet"]
            out, pkt = outcomes[k], packets[k]
            first = out.arrival - pkt.beats + 1
            if "offset" in spec:
                return out.arrival + spec["offset"]
            if "held" in spec:
                present = pkt.gap if k == 0 else outcomes[k - 1].arrival + 1 + pkt.gap
                cut = present + spec["held"]
                if not present <= cut < first:
                    raise ValueError(f"packet {k} is not held at cycle {cut}")
                return cut
            return first + spec["beat"]
        if "correction" in spec:
            out = outcomes[spec["correction"]]
            offer = out.handoff + 1
            for _ in range(spec["beat"]):
                offer = system.cor_accept(offer) + 1
            return offer + spec.get("plus", 0)
        if "export" in spec:
            out = outcomes[spec["export"]]
            if out.export is None:
                raise ValueError(f"packet {spec['export']} has no export")
            return out.decode.stop_e + cm.EXPORT_FIRST + spec["beat"]
        if "cycle" in spec:
            return spec["cycle"]
        raise ValueError(f"unknown reset point {spec}")

    def run_batch(self, batch, reset=None, packets=None):
        changed = dict(batch.get("settings", {}))
        self.settings = cm.Settings(**{**vars(self.settings), **changed})
        if not self.ready:
            self.setup()
        elif changed:
            write_settings(self.host, self.settings, self.settings.stored(self.relay), changed)
        if "irq_enable" in batch:
            self.host.cmd(f"write {IRQ_ENABLE:02x} {batch['irq_enable']:x}")
        if packets is None:
            packets = self.draw(batch["syndromes"])
        system = self.system(self.bank_tables, BANK, self.settings)
        outcomes = system.run(packets)
        self.batch_outcomes.append(outcomes)
        carried = None
        if reset is not None and reset.get("carry", False):
            carried = packets[reset["packet"]]
            self.host.cmd(f"carry {carried.seq:x}")
        self.host.cmd("start")
        self.during(batch.get("during", []))
        waiting = any("load_start" in op for op in batch.get("during", []))
        if waiting and (reset is None or reset.get("after") == "done"):
            raise ValueError("an image of load_start needs a reset that cuts its batch")
        if reset is None or reset.get("after") == "done":
            self.host.cmd("wait_done")
            if "irq" in batch:
                self.host.cmd(f"irq {batch['irq']}")
            self.expected += outcomes
            self.counted += outcomes
            self.add_batch(packets, outcomes)
            if reset is not None:
                self.host.cmd(f"reset_at now {reset.get('cycles', 2)}")
                self.after_reset(reset)
            return outcomes
        cut = self.reset_cycle(reset, packets, outcomes, system)
        if cut < 0:
            raise ValueError(f"reset before the traffic starts ({cut})")
        if waiting and any(out.handoff <= cut for out in outcomes):
            # the image waits at the port only while a syndrome bound to the old bank is in
            # flight, so every handoff of the batch must come after the reset
            raise ValueError(f"a handoff before the reset in cycle {cut} may let the image in")
        self.host.cmd(f"reset_at {cut} {reset.get('cycles', 2)}")
        self.expected += self.cut_at(outcomes, cut)
        self.add_batch(packets, outcomes)
        tail = None
        if carried is not None:
            tail = self.tail_of(carried, reset, cut + reset.get("cycles", 2))
        self.after_reset(reset, tail)
        if waiting:
            self.host.cmd("load_cut 0")
        return outcomes

    @staticmethod
    def tail_of(pkt, spec, first):
        """The rest of a packet cut by a reset, sent from cycle first. The design sees it as
        a packet of its own, whose first beat is the one on the bus during the reset."""
        if pkt.change != -1:
            raise ValueError("a carried packet keeps its tuser")
        if "beat" in spec:
            start = spec["beat"]
        elif "held" in spec:
            start = 0
        else:
            raise ValueError("a carried packet is cut at one of its beats or while it is held")
        rows = [pkt.rows[b] if b < 12 else 0 for b in range(start, start + 12)]
        return cm.Packet(pkt.seq, pkt.slot, first, pkt.beats - start, -1, rows)

    def during(self, operations):
        """Host commands made while the batch runs. The model leaves them out, so they must not
        change what the batch sends before its reset."""
        for op in operations:
            if "load" in op:
                self.host.cmd(f"load slot{op['load']}.txt")
                self.host.cmd("wait_load")
            elif "load_start" in op:
                self.host.cmd(f"load_start slot{op['load_start']}.txt")
            elif "swap" in op:
                self.host.write("CONTROL", 1)
            elif "read" in op:
                name, value, mask = op["read"]
                self.read(name, value, mask)
            else:
                raise ValueError(f"unknown operation {op}")

    # after a reset

    def after_reset(self, spec, tail=None, changed=None):
        self.ready = False
        self.settings = cm.Settings()
        self.prev_seq = None
        self.counted = []
        values = dict(RESET_VALUES)
        values["CAPABILITY"] = capability(self.relay, self.export)
        values.update(changed or {})
        self.loaded = ()
        if spec.get("access", False):
            self.loaded = (min(self.slot_tables),)
            values.update(self.access(self.loaded[0], tail))
        elif tail is not None:
            raise ValueError("a carried packet needs the access after its reset")
        for name, value in values.items():
            self.read(name, value)
        self.host.cmd(f"irq {int(values['ERROR'] & values['IRQ_ENABLE'] != 0)}")

    def access(self, slot, tail=None):
        """A write, a read, the first image beat and a syndrome beat in the first cycle.

        The syndrome finds no valid slot and is rejected. With tail, the syndrome is the rest
        of a packet that the readout controller carries across the reset. Returns the
        registers it changes.
        """
        if tail is None:
            packets = self.draw([{"type": "random", "slot": 0, "p": 0.01}])
            outcomes = self.system({}, 0, self.settings).run(packets)
            self.host.cmd("start")
        else:
            # the readout controller is still sending the carried tail, which is the
            # syndrome of the access
            outcomes = self.system({}, 0, self.settings).run([tail])
        self.host.cmd(f"access {IRQ_ENABLE:02x} {ACCESS_IRQ:x} {IRQ_ENABLE:02x} 0 ffffffff "
                      f"slot{slot}.txt")
        self.host.cmd("wait_load")
        self.host.cmd("wait_done")
        self.expected += outcomes
        self.counted += outcomes
        if tail is None:
            self.add_batch(packets, outcomes)
        else:
            self.traced += outcomes
            self.d0_lines += [f"{o.seq:x} {o.d0}" for o in outcomes]
            self.prev_seq = cm.first_beat_seq(tail)
        (out,) = outcomes
        if not out.rejected & cm.TAG_SLOT_INVALID:
            raise ValueError("the syndrome after reset should find no valid slot")
        return {
            "IRQ_ENABLE": ACCESS_IRQ,
            "LOAD_RESULT": LOAD_DONE | BANK << 5 | slot << 4 | tables.OK,
            "SLOT_CODES": 0xFFFF & ~(0xF << slot_code_shift(slot)),
            "STATUS": 1 << (STATUS_VALID + 2 * BANK + slot),
            "ERROR": ERROR_TAG,
            "TAG_STATUS": out.rejected,
            "CNT_SYNDROMES": 1,
            "CNT_CORRECTIONS": 1,
            "CNT_REJECTED": 1,
        }

    def load_reset(self, spec):
        slot = spec.get("slot", min(self.slot_tables))
        beats = spec["beats"]
        if not 1 <= beats <= tables.IMAGE_BEATS:
            raise ValueError(f"load_reset needs 1 to {tables.IMAGE_BEATS} beats")
        self.host.cmd(f"load_reset slot{slot}.txt {beats} {spec.get('cycles', 2)}")
        self.after_reset(spec)

    def load_carry(self, spec):
        """An image cut by a reset and carried on after it. The rest of the image is a
        packet of its own, which fails FRAME and names the slot in bit 16 of its first beat."""
        slot = spec.get("slot", min(self.slot_tables))
        beats = spec["beats"]
        image = tables.build_image(self.slot_tables[slot])
        if not 1 <= beats < tables.IMAGE_BEATS:
            raise ValueError(f"load_carry needs 1 to {tables.IMAGE_BEATS - 1} beats")
        tail = image[beats:]
        code = tables.check_image(tail)
        target = (tail[0] >> 16) & 1
        self.host.cmd(f"load_carry slot{slot}.txt {beats} {spec.get('cycles', 2)}")
        self.host.cmd("wait_load")
        self.notes.append(f"carried image: {len(tail)} beats into slot {target}, code {code}")
        self.after_reset({}, changed={
            "LOAD_RESULT": LOAD_DONE | BANK << 5 | target << 4 | code,
            "SLOT_CODES": 0xFFFF & ~(0xF << slot_code_shift(target)) | code << slot_code_shift(target),
            "ERROR": ERROR_TABLE if code != tables.OK else 0,
        })

    def swap_reset(self, spec):
        """A bank swap write with a reset in the cycle it takes effect, moved by offset. With
        image, the first beat of that image is offered in the first reset cycle."""
        if not self.ready:
            self.setup()
        inactive = 1 - BANK
        valid = sum(1 << (STATUS_VALID + 2 * BANK + s) for s in self.slot_tables)
        if "load" in spec:
            # a slot in the inactive bank, so that the swap would be accepted without the reset
            slot = spec["load"]
            self.host.cmd(f"load slot{slot}.txt")
            self.host.cmd("wait_load")
            self.read("LOAD_RESULT", LOAD_DONE | inactive << 5 | slot << 4 | tables.OK, 0x13F)
            valid |= 1 << (STATUS_VALID + 2 * inactive + slot)
        self.read("STATUS", BANK | valid, 0xF1F)
        image = spec.get("image")
        name = "-" if image is None else f"slot{image}.txt"
        self.host.cmd(f"reset_swap {name} {spec.get('offset', 0)} {spec.get('cycles', 2)}")
        self.after_reset(spec)

    # sweep

    def sweep(self, spec, index):
        """One decode cut by a reset at each of its phases, a fresh setup in between."""
        self.settings = cm.Settings(**{**vars(self.settings), **spec.get("settings", {})})
        table = self.slot_tables[spec["syndrome"].get("slot", 0)]
        probe = self.find_syndrome(spec, table)
        template = cm.Packet(0, spec["syndrome"].get("slot", 0), 0, 12, -1, probe)
        out = self.system(self.bank_tables, BANK, self.settings).run([template])[0]
        cuts = sorted(set(spec.get("cycles_at", [])) | set(phase_cycles(out, self.export)))
        lengths = spec.get("lengths", [1, 2, 3])
        self.notes.append(f"sweep {index}: {len(cuts)} resets at {' '.join(map(str, cuts))}")
        for n, cut in enumerate(cuts):
            packet = cm.Packet(self.seq, template.slot, 0, 12, -1, list(probe))
            self.seq = (self.seq + 1) & 0xFFFF
            reset = {"cycle": cut, "cycles": lengths[n % len(lengths)],
                     "access": spec.get("access", True)}
            self.run_batch({"settings": spec.get("settings", {})}, reset, [packet])

    def find_syndrome(self, spec, table):
        item = spec["syndrome"]
        code = table.code
        h = code.matrix().astype(np.int64)
        stored = self.settings.stored(self.relay)
        stored.budget = 65535
        need = spec.get("need", {})
        for _ in range(item.get("tries", 400)):
            err = (self.rng.random(code.n) < item.get("p", 0.01)).astype(np.int64)
            syn = h @ err % 2
            if not syn.any():
                continue
            res = cm.Core(table, self.relay).decode(syn, stored, d0=0)
            if res.converged != need.get("converged", True):
                continue
            if res.iterations < need.get("iterations", 1):
                continue
            if res.restarts < need.get("restarts", 0) or res.legs < need.get("legs", 0):
                continue
            self.notes.append(f"sweep decode: {res.iterations} iterations, {res.legs} legs, "
                              f"{res.restarts} restarts, converged {int(res.converged)}")
            return cm.rows_from_vector(syn, code.z, code.mb)
        raise RuntimeError(f"no syndrome found for {need}")

    # files

    def run(self):
        self.build_tables()
        self.read("ID", ID_VALUE)
        self.read("CAPABILITY", capability(self.relay, self.export))
        for index, step in enumerate(self.defn["steps"]):
            if "reset" in step and "batch" not in step:
                reset = step["reset"]
                if "half" in reset:
                    # the stale half would turn the access write into a write of another value
                    # or register
                    stale = {"aw": REG["BUDGET"], "w": 0x15}[reset["half"]]
                    self.host.cmd("reset_at now 1")
                    self.host.cmd(f"reset_half {reset['half']} {stale:x} "
                                  f"{reset.get('cycles', 2)}")
                elif reset.get("pending", False):
                    self.host.cmd(f"reset_pending {IRQ_ENABLE:02x} {ACCESS_IRQ:x} "
                                  f"{REG['STATUS']:02x} {reset.get('cycles', 2)}")
                else:
                    self.host.cmd(f"reset_at now {reset.get('cycles', 2)}")
                self.after_reset(reset)
            elif "load_reset" in step:
                self.load_reset(step["load_reset"])
            elif "load_carry" in step:
                self.load_carry(step["load_carry"])
            elif "swap_reset" in step:
                self.swap_reset(step["swap_reset"])
            elif "sweep" in step:
                self.sweep(step["sweep"], index)
            elif "batch" in step:
                self.run_batch(step["batch"], step.get("reset"))
            else:
                raise ValueError(f"unknown step {step}")
        stored = self.settings.stored(self.relay)
        final_reads(self.host, self.counted, stored, True, self.export)
        self.write_files()
        return summarize(self.expected, self.notes)

    def write_files(self):
        folder = self.folder
        for out in self.expected:
            if self.traffic["check_bound"] and out.last_beat_age > out.settings.budget:
                raise ValueError(f"model misses the bound for {out.seq:x}")
        (folder / "host.txt").write_text(self.host.text())
        lines = []
        for n, batch in enumerate(self.batches):
            if n:
                lines.append("batch")
            lines += batch
        (folder / "syndromes.txt").write_text("\n".join(lines) + "\n")
        keys = dict(self.traffic)
        keys.pop("cor_stall", None)
        if self.stall is not None:
            keys["cor_stall"] = f"{self.stall[0]} {self.stall[1]}"
        keys["exact_d0"] = 1
        keys["export_exact"] = 1
        (folder / "settings.txt").write_text("".join(f"{k} {v}\n" for k, v in keys.items()))
        with open(folder / "expected.txt", "w") as f:
            for out in self.expected:
                cols = " ".join(f"{c:x}" for c in out.columns)
                f.write(f"{out.seq:x} {out.status:x} {out.mask:x} {cols}\n")
        with open(folder / "export.txt", "w") as f:
            for out in self.expected:
                if self.export and out.decode is not None and out.export is not None:
                    f.write(f"{out.seq:x} " + " ".join(f"{b:x}" for b in out.export) + "\n")
        slots_by_seq = {cm.first_beat_seq(p): p.slot for p in self.all_packets}
        with open(folder / "hd.txt", "w") as f, open(folder / "passes.txt", "w") as g:
            for out in self.traced:
                if out.decode is None:
                    continue
                code = self.slot_tables[slots_by_seq[out.seq]].code
                for t, hd in out.decode.hd_trace:
                    cols = " ".join(f"{c:x}" for c in cm.column_words(hd, code.z, code.nb))
                    f.write(f"{out.seq:x} {t} {cols}\n")
                for kind, t, offset in out.decode.passes:
                    g.write(f"{out.seq:x} {kind} {t} {offset}\n")
        (folder / "decodes.txt").write_text("".join(line + "\n" for line in self.d0_lines))
        (folder / "summary.txt").write_text(summarize(self.expected, self.notes))


def phase_cycles(out, export):
    """Reset cycles that land in every phase of one decode, from the specified timing."""
    a, d0 = out.arrival, out.d0
    cuts = {a - 6, a, d0, d0 + 1, d0 + 2, d0 + 3, d0 + 6}
    if out.decode is None:
        return sorted(cuts)
    res = out.decode
    length = {}
    starts = [(kind, t, d0 + offset) for kind, t, offset in res.passes]
    for n, (kind, t, start) in enumerate(starts):
        # a pass runs until the next one starts, or until the stop
        end = starts[n + 1][2] if n + 1 < len(starts) else res.stop_e + 1
        length[(kind, t)] = end - start
        cuts |= {start, start + 1, start + (end - start) // 2, end - 1}
    for label, offset, allowed in res.decisions:
        if label.startswith("restart") and allowed:
            e = d0 + offset - cm.L_CHK
            cuts |= {e + cm.L_CHK, e + 8, e + 9, e + 10, e + 13}
    e = res.stop_e
    h = out.handoff
    cuts |= {e + cm.L_CHK, e + 8, e + 9, e + 12, e + cm.D_FIN - 1}
    cuts |= {h, h + 1, h + 2, h + 13, h + cm.COR_BEATS, h + cm.COR_BEATS + 1}
    if export and out.export is not None:
        first = e + cm.EXPORT_FIRST
        cuts |= {first, first + 1, first + 100, first + cm.EXPORT_BEATS - 1,
                 first + cm.EXPORT_BEATS}
    return sorted(c for c in cuts if c >= 0)


def stall_of(spec, outcomes):
    out = outcomes[spec["packet"]]
    return out.handoff + 1 + spec["beat"], spec["length"]


def write_steps_case(folder, defn, build):
    folder.mkdir(parents=True, exist_ok=True)
    stall = None
    spec = defn.get("cor_stall")
    if spec is not None:
        # the stall window comes from a run without it, which is exact up to the window
        probe = StepCase(folder, defn, build)
        probe.run()
        stall = stall_of(spec, probe.batch_outcomes[spec["batch"]])
    return StepCase(folder, defn, build, stall).run()
