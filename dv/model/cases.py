"""Case generator: expands the definitions in dv/tests/cases/ into case folders for the testbench.

Usage: python3 -m dv.model.cases --out build/cases/default [--only NAME] [--build default|minimal]
"""

import argparse
import functools
import fnmatch
import json
import math
import sys
from pathlib import Path

import numpy as np

from . import cbp_model as cm
from . import codes, tables

CASE_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"
BANK = 1  # loads go to bank 1, which the swap then makes active

REG = {
    "ID": 0x00, "CAPABILITY": 0x04, "CONTROL": 0x08, "STATUS": 0x0C, "ERROR": 0x10,
    "IRQ_ENABLE": 0x14, "LOAD_RESULT": 0x18, "SLOT_CODES": 0x1C, "BUDGET": 0x20, "QUEUE_SHARE": 0x24,
    "ITER_FIRST": 0x28, "ITER_NEXT": 0x2C, "LEGS": 0x30, "SOLUTIONS": 0x34, "ALPHA": 0x38,
    "TAG_STATUS": 0x3C, "CNT_SYNDROMES": 0x40, "CNT_CORRECTIONS": 0x44, "CNT_CONVERGED": 0x48,
    "CNT_REJECTED": 0x4C, "CNT_SEQ_GAP": 0x50, "CNT_LATE": 0x54, "CNT_EXPORT_SKIP": 0x58,
    "CNT_SWAP_REFUSED": 0x5C, "CNT_CUTOFF": 0x60, "CNT_ITERATIONS": 0x64,
}
SETTING_REGS = [("budget", "BUDGET"), ("queue_share", "QUEUE_SHARE"), ("iter_first", "ITER_FIRST"),
                ("iter_next", "ITER_NEXT"), ("legs", "LEGS"), ("solutions", "SOLUTIONS"),
                ("alpha", "ALPHA")]
ID_VALUE = 0x43425031

# A register write from host.txt takes effect between 1 and WRITE_SPAN cycles after the host
# starts it, depending on the AXI4-Lite handshake of the design. Later writes of a group shift
# by as much.
WRITE_SPAN = 12
WRITE_MIN = 2
# a reset command lands within this many cycles of its nominal traffic cycle
RESET_MARGIN = 40


def capability(relay, export):
    legs = 8 if relay else 1
    return int(relay) | int(export) << 1 | legs << 4 | 64 << 8 | 24 << 16 | 12 << 24


class Host:
    def __init__(self):
        self.lines = []

    def write(self, reg, value):
        self.lines.append(f"write {REG[reg]:02x} {value & 0xFFFFFFFF:x}")

    def read(self, reg, value, mask=0xFFFFFFFF):
        self.lines.append(f"read {REG[reg]:02x} {value & 0xFFFFFFFF:x} {mask & 0xFFFFFFFF:x}")

    def cmd(self, text):
        self.lines.append(text)

    def text(self):
        return "\n".join(self.lines) + "\n"


# slot tables

def make_priors(spec, rng):
    priors = rng.integers(-128, 128, tables.QUBITS)  # idle qubits carry junk
    if "p" in spec:
        value = int(round(spec.get("scale", 2.0) * math.log((1 - spec["p"]) / spec["p"])))
        base = np.full(tables.QUBITS, min(127, value))
    else:
        base = rng.integers(spec["low"], spec["high"] + 1, tables.QUBITS)
    flip = rng.random(tables.QUBITS) < spec.get("negative", 0.0)
    base = np.where(flip, -base, base)
    return base, priors


@functools.lru_cache(maxsize=None)
def _conflict_free(blocks, z, mb, nb, seed):
    code = codes.BaseCode(z, mb, nb, list(blocks))
    return tables.conflict_free_layout(code, seed)


def build_slot_table(spec, slot, seed):
    rng = np.random.default_rng(seed)
    m0, m1, css = codes.get_code(spec["code"])
    code = m1 if slot == 1 else m0
    base, junk = make_priors(spec.get("prior", {"p": 0.01}), rng)
    used = np.zeros(tables.QUBITS, bool).reshape(24, 64)
    used[:code.nb, :code.z] = True
    used = used.reshape(-1)
    priors = np.where(used, base, junk)
    for column, value in spec.get("column_priors", {}).items():
        priors.reshape(24, 64)[int(column), :code.z] = value
    strengths = rng.integers(0, 16, (tables.LEGS, tables.QUBITS))
    strengths[0] = np.where(used, spec.get("g0", 5), strengths[0])
    layout = spec.get("layout", "free")
    if layout == "free":
        # the search is seeded by the code alone, so every case gets the same layout
        found = _conflict_free(tuple(code.blocks), code.z, code.mb, code.nb, 1)
        if found is None:
            layout = "spread"
        else:
            colmap, ordering = found
            table = tables.Table(code, colmap, ordering, np.asarray(priors, int),
                                 np.asarray(strengths, int), slot)
            return table, css
    table = tables.make_table(code, priors, strengths, slot=slot, layout=layout, seed=seed)
    return table, css


def write_code_file(path, code):
    lines = [f"Z {code.z} {code.mb} {code.nb}"] + [f"{r} {c} {s}" for r, c, s in code.blocks]
    path.write_text("\n".join(lines) + "\n")


# syndromes

def junk_rows(rows, code, rng):
    rows = list(rows)
    for r in range(12):
        idle = ((1 << 64) - 1) if r >= code.mb else ((1 << 64) - 1) ^ ((1 << code.z) - 1)
        rows[r] |= int(rng.integers(0, 1 << 63)) * 2 & idle
    return rows


def draw_packets(items, seq, slot_tables, settings, relay, rng):
    packets = []
    notes = []
    for item in items:
        for _ in range(item.get("count", 1)):
            seq = (seq + item.get("seq_skip", 0)) & 0xFFFF
            slot = item.get("slot", 0)
            gap = item.get("gap", 0)
            if "gap_max" in item:
                gap = int(rng.integers(gap, item["gap_max"] + 1))
            pkt = cm.Packet(seq, slot, gap, item.get("beats", 12), item.get("change", -1))
            kind = item.get("type", "random")
            # a packet to an unloaded slot borrows the rows of a loaded one
            table = slot_tables.get(slot) or next(iter(slot_tables.values()))
            if kind == "random":
                pkt.rows, note = random_rows(item, table, settings, relay, rng)
                notes.append(note)
            elif kind == "zero":
                pkt.rows = [0] * 12
            elif kind == "ones":
                pkt.rows = [int(rng.integers(0, 1 << 63)) for _ in range(12)]
            if item.get("junk"):
                pkt.rows = junk_rows(pkt.rows, table.code, rng)
            packets.append(pkt)
            seq = (seq + 1) & 0xFFFF
    return packets, [n for n in notes if n], seq


def wanted(want, res, probe):
    if want == "never":
        return not res.converged and res.iterations >= probe.iter_first
    if want == "restart":
        return res.converged and res.restarts >= 1
    if want == "multi":
        return res.found >= 2
    if want == "cap":
        return res.cap_converged
    if want == "weight_choice":
        return res.weight_choice
    if want == "all_legs":
        return not res.converged and res.legs == probe.legs
    if want == "iter1":
        return res.converged and res.iterations == 1 and res.candidates == 2
    if want == "unconverged":
        return not res.converged
    if want == "trapping":
        if res.converged or not res.sat_msg or not res.sat_post:
            return False
        trace = res.hd_trace
        flips = sum(1 for (_, h0), (_, h1) in zip(trace, trace[1:]) if (h0 != h1).any())
        period2 = any((trace[k][1] == trace[k - 2][1]).all() and (trace[k][1] != trace[k - 1][1]).any()
                      for k in range(2, len(trace)))
        return period2 and flips * 2 >= len(trace)
    raise ValueError(f"unknown want {want}")


def random_rows(item, table, settings, relay, rng):
    code = table.code
    h = code.matrix().astype(np.int64)
    want = item.get("want")
    wants = [] if not want else [want] if isinstance(want, str) else list(want)
    for _ in range(item.get("tries", 400)):
        if "weight" in item:
            err = np.zeros(code.n, dtype=np.int64)
            err[rng.choice(code.n, item["weight"], replace=False)] = 1
        else:
            err = (rng.random(code.n) < item.get("p", 0.01)).astype(np.int64)
        syn = h @ err % 2
        if not wants:
            return cm.rows_from_vector(syn, code.z, code.mb), None
        if not syn.any():
            continue
        core = cm.Core(table, relay)
        probe = settings.stored(relay)
        probe.budget = 65535
        res = core.decode(syn, probe, d0=0)
        if all(wanted(w, res, probe) for w in wants):
            rows = cm.rows_from_vector(syn, code.z, code.mb)
            if "trapping" in wants:
                return rows, (f"trapping: {res.sat_msg} saturated v2c, {res.sat_post} saturated "
                              f"posteriors in {len(res.hd_trace) - 1} passes")
            return rows, ("never converges" if "never" in wants else None)
    raise RuntimeError(f"no syndrome found for {want}")


def decision_targets(items):
    """Packet index and decision kind of every item that gives before_decision."""
    targets = {}
    index = 0
    for item in items:
        for _ in range(item.get("count", 1)):
            if "before_decision" in item:
                targets[index] = item["before_decision"]
            index += 1
    return targets


def fit_decision_gaps(packets, targets, system):
    """Moves the gap of every targeted packet until its last beat is accepted in the cycle before
    the first decision of its kind (open, iter or restart) in the decode ahead. That decode is
    placed without the packet, because a syndrome accepted in that cycle changes no decision up
    to and including it."""
    for k in sorted(targets):
        if k == 0:
            raise ValueError("before_decision needs a packet before it")
        ahead = system().run(packets[:k])[k - 1]
        if ahead.decode is None:
            raise ValueError(f"packet {k - 1} is not decoded")
        cycles = [ahead.d0 + offset for label, offset, _ in ahead.decode.decisions
                  if label.startswith(targets[k])]
        if not cycles:
            raise ValueError(f"packet {k - 1} makes no {targets[k]} decision")
        packets[k].gap = cycles[0] - 1 - (ahead.arrival + 1) - (packets[k].beats - 1)
        if packets[k].gap < 0:
            raise ValueError(f"packet {k} cannot end before the {targets[k]} decision")
    outcomes = system().run(packets)
    for k in sorted(targets):
        ahead = outcomes[k - 1]
        cycles = [ahead.d0 + offset for label, offset, _ in ahead.decode.decisions
                  if label.startswith(targets[k])]
        if not cycles or outcomes[k].arrival != cycles[0] - 1:
            raise ValueError(f"packet {k} does not end in the cycle before the {targets[k]} "
                             f"decision of packet {k - 1}")
    return outcomes


# host script

def setup_script(host, settings, stored, slot_tables):
    write_settings(host, settings, stored, [key for key, _ in SETTING_REGS])
    for slot in sorted(slot_tables):
        host.cmd(f"load slot{slot}.txt")
        host.cmd("wait_load")
        host.read("LOAD_RESULT", 1 << 8 | BANK << 5 | slot << 4 | tables.OK, 0x13F)
    codes_expected = 0xFFFF
    for slot in slot_tables:
        shift = 4 * (2 * BANK + slot)
        codes_expected &= ~(0xF << shift)
    host.read("SLOT_CODES", codes_expected, 0xFF00 | 0xFF)
    host.write("CONTROL", 1)
    valid = sum(1 << (8 + 2 * BANK + s) for s in slot_tables)
    host.read("STATUS", BANK | valid, 0xF1F)


def write_settings(host, settings, stored, keys):
    for key, reg in SETTING_REGS:
        if key in keys:
            host.write(reg, getattr(settings, key))
            host.read(reg, getattr(stored, key))


def table_check_script(host, folder, table):
    images = dict(tables.failing_images(table))
    images.update(tables.order_failure_images())
    for name, (beats, code) in images.items():
        tables.write_image(folder / f"bad_{name}.txt", beats)
        host.cmd(f"load bad_{name}.txt")
        host.cmd("wait_load")
        # the target slot is bit 16 of beat 0, also for a FRAME failure
        slot = (beats[0] >> 16) & 1
        host.read("LOAD_RESULT", 1 << 8 | BANK << 5 | slot << 4 | code, 0x13F)
        shift = 4 * (2 * BANK + slot)
        host.read("SLOT_CODES", code << shift, 0xF << shift)
        host.read("ERROR", 1 << 1, 1 << 1)
        host.read("STATUS", 0, 1 << (8 + 2 * BANK + slot))
    host.write("ERROR", 1 << 1)
    host.read("ERROR", 0, 1 << 1)


def register_script(host, relay, export):
    """Every register read at reset, written and read back, and unlisted offsets."""
    reset = cm.Settings()
    for name, offset in REG.items():
        if name in ("ID", "CAPABILITY"):
            continue
        host.read(name, {"SLOT_CODES": 0xFFFF, **{reg: getattr(reset, key)
                                                for key, reg in SETTING_REGS}}.get(name, 0))
    # read-only registers and CONTROL keep their values, counters are cleared anyway
    for name in REG:
        if name in ("ERROR", "IRQ_ENABLE") or any(name == reg for _, reg in SETTING_REGS):
            continue
        host.write(name, 0xFFFFFFFE if name == "CONTROL" else 0xFFFFFFFF)
        expected = {"ID": ID_VALUE, "CAPABILITY": capability(relay, export),
                    "SLOT_CODES": 0xFFFF}.get(name, 0)
        host.read(name, expected)
    host.write("IRQ_ENABLE", 0xFFFFFFFF)
    host.read("IRQ_ENABLE", 0x3F)
    host.write("IRQ_ENABLE", 0)
    host.read("IRQ_ENABLE", 0)
    host.write("ERROR", 0xFFFFFFFF)
    host.read("ERROR", 0)
    # a swap with no valid slot in the inactive bank is refused
    host.write("CONTROL", 1)
    host.cmd("idle 4")
    host.read("ERROR", 1 << 0)
    host.read("CNT_SWAP_REFUSED", 1)
    host.read("STATUS", 0)
    host.write("ERROR", 1 << 0)
    host.read("ERROR", 0)
    host.write("CONTROL", 1 << 1)
    host.read("CNT_SWAP_REFUSED", 0)
    # settings are clamped on write
    for values in ({"budget": 0x12345, "queue_share": 5, "iter_first": 0, "iter_next": 0x1FF,
                    "legs": 0, "solutions": 0, "alpha": 31},
                   {"budget": 0, "queue_share": 0xFFFF, "iter_first": 255, "iter_next": 1,
                    "legs": 15, "solutions": 12, "alpha": 16}):
        written = cm.Settings(**{**vars(reset), **values})
        stored = written.stored(relay)
        for key, reg in SETTING_REGS:
            host.write(reg, getattr(written, key))
            host.read(reg, getattr(stored, key))
    for offset in (0x68, 0x80, 0xFC, 0x02, 0x05, 0x23):
        host.cmd(f"write_err {offset:02x} ffffffff")
        host.cmd(f"read_err {offset:02x}")
    host.read("ERROR", 0)
    host.read("BUDGET", 0)


def swap_refused_script(host):
    """A refused swap is flagged and counted by the first read after its write response."""
    host.write("CONTROL", 1)
    host.read("ERROR", 1 << 0, 1 << 0)
    host.write("CONTROL", 1)
    host.read("CNT_SWAP_REFUSED", 2)
    host.write("ERROR", 1 << 0)
    host.write("CONTROL", 1 << 1)


def register_overlap_script(host):
    """Each second write or read is offered while the first response is held back."""
    irq_enable = REG["IRQ_ENABLE"]
    for stall in (1, 3):
        host.cmd(f"write_pair {irq_enable:02x} 15 {irq_enable:02x} ffffffea {stall}")
        host.cmd(f"read_pair {irq_enable:02x} 2a ffffffff {REG['ID']:02x} {ID_VALUE:x} ffffffff "
                 f"{stall}")
        host.cmd(f"write_pair {REG['ERROR']:02x} ffffffff {irq_enable:02x} 0 {stall}")
        host.cmd(f"read_pair {irq_enable:02x} 0 ffffffff {REG['BUDGET']:02x} "
                 f"{cm.Settings().budget:x} ffffffff {stall}")


def final_reads(host, outcomes, final, exact, export):
    decoded = [o for o in outcomes if o.decode is not None]
    host.read("CNT_SYNDROMES", len(outcomes))
    host.read("CNT_CORRECTIONS", len(outcomes))
    host.read("CNT_CONVERGED", sum(1 for o in outcomes if o.status >> cm.ST_CONVERGED & 1))
    host.read("CNT_REJECTED", sum(1 for o in outcomes if o.rejected))
    host.read("CNT_SEQ_GAP", sum(1 for o in outcomes if o.seq_gap))
    host.read("CNT_ITERATIONS", sum(o.decode.iterations for o in decoded))
    host.read("CNT_CUTOFF", sum(1 for o in decoded if o.decode.cutoff))
    error = (int(any(o.rejected for o in outcomes)) << 2 | int(any(o.seq_gap for o in outcomes)) << 3)
    mask = 1 << 2 | 1 << 3 | 1
    if exact:
        late = sum(1 for o in outcomes if o.late)
        skipped = sum(1 for o in outcomes if o.export_skipped)
        host.read("CNT_LATE", late)
        host.read("CNT_EXPORT_SKIP", skipped)
        error |= int(late > 0) << 4 | int(skipped > 0) << 5
        mask |= 1 << 4 | 1 << 5
    elif not export:
        host.read("CNT_EXPORT_SKIP", 0)
        mask |= 1 << 5
    host.read("ERROR", error, mask)
    rejected = [o for o in outcomes if o.rejected]
    if rejected:
        host.read("TAG_STATUS", rejected[-1].rejected, 7)
    for key, reg in SETTING_REGS:
        host.read(reg, getattr(final, key))


# batches

def batches_of(defn):
    if "batches" in defn:
        return defn["batches"]
    return [{"settings": defn.get("settings", {}), "syndromes": defn["syndromes"],
             "writes": defn.get("writes", [])}]


def write_windows(writes, relay, base):
    """Host lines and (earliest, latest, Settings) windows of register writes during traffic."""
    lines = []
    windows = []
    cursor = 0
    early = late = 0
    current = cm.Settings(**vars(base))
    for group in writes:
        at = group["at"]
        if at < cursor:
            raise ValueError("write groups must be in traffic order")
        lines.append(f"idle {at - cursor}")
        for n, (key, value) in enumerate(group["settings"].items()):
            setattr(current, key, value)
            reg = dict(SETTING_REGS)[key]
            lines.append(f"write {REG[reg]:02x} {value & 0xFFFFFFFF:x}")
            windows.append((at + early + 1 + WRITE_MIN * n, at + late + WRITE_SPAN * (n + 1),
                            cm.Settings(**vars(current))))
        count = len(group["settings"])
        early += WRITE_MIN * count
        late += WRITE_SPAN * count
        cursor = at
    return lines, windows, current


def register_at(reg, t, outcomes, earlier):
    """Value of a counter, ERROR, TAG_STATUS or the STATUS bits BUSY and QUEUED read in traffic
    cycle t, from the cycle in which each changes after its port event. earlier holds the
    outcomes of the batches before this one since the last reset, all of them complete."""
    def status_accept(o):
        return o.arrival + o.last_beat_age

    def stop(o):
        return o.decode.stop_e + cm.L_CHK

    events = {
        "CNT_SYNDROMES": lambda o: (True, o.arrival),
        "CNT_SEQ_GAP": lambda o: (o.seq_gap, o.arrival),
        "CNT_CORRECTIONS": lambda o: (True, status_accept(o)),
        "CNT_CONVERGED": lambda o: (bool(o.status >> cm.ST_CONVERGED & 1), status_accept(o)),
        "CNT_REJECTED": lambda o: (bool(o.rejected), status_accept(o)),
        "CNT_LATE": lambda o: (o.late, status_accept(o)),
        "CNT_EXPORT_SKIP": lambda o: (o.export_skipped, o.handoff),
        "CNT_CUTOFF": lambda o: (o.decode is not None and o.decode.cutoff,
                                 stop(o) if o.decode is not None else 0),
    }
    done = [(o, True) for o in earlier] + [(o, False) for o in outcomes]

    def happened(kind, o, old):
        hit, cycle = events[kind](o)
        return hit and (old or cycle < t)

    if reg in events:
        return sum(1 for o, old in done if happened(reg, o, old))
    if reg == "CNT_ITERATIONS":
        return sum(o.decode.iterations for o, old in done
                   if o.decode is not None and (old or stop(o) < t))
    if reg == "ERROR":
        error = int(any(o.rejected and (old or o.arrival < t) for o, old in done)) << 2
        error |= int(any(happened("CNT_SEQ_GAP", o, old) for o, old in done)) << 3
        error |= int(any(happened("CNT_LATE", o, old) for o, old in done)) << 4
        error |= int(any(happened("CNT_EXPORT_SKIP", o, old) for o, old in done)) << 5
        return error
    if reg == "TAG_STATUS":
        tags = [o.rejected for o, old in done if o.rejected and (old or o.arrival < t)]
        return tags[-1] if tags else 0
    if reg == "STATUS":
        busy = any(o.d0 <= t <= o.handoff for o in outcomes)
        queued = any(o.arrival < t <= o.d0 for o in outcomes)
        return int(busy) << 3 | int(queued) << 4
    raise ValueError(f"no timing rule for {reg}")


READ_MASK = {"STATUS": 0x18, "ERROR": 0x3C, "TAG_STATUS": 0x7}


def stall_window(spec, outcomes):
    if isinstance(spec, list):
        return tuple(spec)
    out = outcomes[spec["packet"]]
    return out.handoff + 1 + spec["beat"], spec["length"]


# writing

def fmt_packet(p):
    rows = " ".join(f"{r:x}" for r in p.rows)
    return f"{p.seq:x} {p.slot:x} {p.gap} {p.beats} {p.change} {rows}"


def write_case(folder, defn, build):
    if defn.get("host") == "swap":
        # the swap cases load both banks and script the swaps themselves
        from . import swap_cases
        return swap_cases.write_case(folder, defn, build)
    if defn.get("host") == "soak":
        # random soak runs draw their whole stimulus from the seed
        from . import soak_cases
        return soak_cases.write_case(folder, defn, build)
    if "steps" in defn:
        # cases built from steps cut their traffic by resets
        from .reset_cases import write_steps_case
        return write_steps_case(folder, defn, build)
    relay = export = build == "default"
    folder.mkdir(parents=True, exist_ok=True)
    seed = defn.get("seed", 1)
    rng = np.random.default_rng(seed)
    traffic = {"cor_ready": "always", "post_ready": "always", "seed": seed, "max_cycles": 200000,
               "check_bound": 0}
    traffic.update({k: v for k, v in defn.get("traffic", {}).items() if k != "cor_stall"})
    exact = traffic["cor_ready"] == "always"
    post_ready = 100 if traffic["post_ready"] == "always" else int(traffic["post_ready"])
    stall_spec = defn.get("traffic", {}).get("cor_stall")
    batches = batches_of(defn)
    if stall_spec is not None and len(batches) != 1:
        raise ValueError("cor_stall needs a single batch")

    slot_tables = {}
    for spec in defn["slots"]:
        slot = spec["slot"]
        table, _ = build_slot_table(spec, slot, seed * 16 + slot)
        slot_tables[slot] = table
        tables.write_image(folder / f"slot{slot}.txt", tables.build_image(table))
        write_code_file(folder / f"code_{BANK}_{slot}.txt", table.code)
    bank_tables = {(BANK, s): t for s, t in slot_tables.items()}

    host = Host()
    host.read("ID", ID_VALUE)
    host.read("CAPABILITY", capability(relay, export))
    script = defn.get("host", "standard")
    if script == "table_checks":
        table_check_script(host, folder, slot_tables[0])
    elif script == "registers":
        register_script(host, relay, export)
    elif script == "swap_refused":
        swap_refused_script(host)
    elif script == "register_overlap":
        register_overlap_script(host)

    reset = defn.get("reset")
    settings = cm.Settings()
    all_packets = []
    expected = []  # outcomes whose corrections leave, in output order
    counted = []  # outcomes since the last reset
    traced = []
    notes = []
    seq = defn.get("seq_start", 0x100)
    prev_seq = None
    syndrome_lines = []
    d0_lines = []
    for index, batch in enumerate(batches):
        first_after_reset = index == 0 or (reset is not None and index == reset["after_batch"] + 1)
        changed = dict(batch.get("settings", {}))
        settings = cm.Settings(**{**vars(settings), **changed})
        stored = settings.stored(relay)
        if first_after_reset:
            setup_script(host, settings, stored, slot_tables)
            prev_seq = None
        else:
            write_settings(host, settings, stored, changed)
        packets, batch_notes, seq = draw_packets(batch["syndromes"], seq, slot_tables, settings,
                                                 relay, rng)
        notes += batch_notes
        lines, windows, settings_after = write_windows(batch.get("writes", []), relay, settings)

        def system(stall=None):
            return cm.System(bank_tables, BANK, settings, relay, export, windows,
                             stall, post_ready, prev_seq, export_exact=exact)

        targets = decision_targets(batch["syndromes"])
        if targets:
            fit_decision_gaps(packets, targets, system)
        outcomes = system().run(packets)
        if stall_spec is not None:
            stall = stall_window(stall_spec, outcomes)
            traffic["cor_stall"] = f"{stall[0]} {stall[1]}"
            outcomes = system(stall).run(packets)
        prev_seq = cm.first_beat_seq(packets[-1]) if packets else prev_seq

        host.cmd("start")
        for line in lines:
            host.cmd(line)
        reads = batch.get("reads", [])
        if reads and lines:
            raise ValueError("timed reads need a batch without register writes")
        for reg, t in reads:
            value = register_at(reg, t, outcomes, counted)
            host.cmd(f"read_at {t} {REG[reg]:02x} {value:x} {READ_MASK.get(reg, 0xFFFFFFFF):x}")
        if reset is not None and index == reset["after_batch"]:
            cut = reset["idle"]
            host.cmd(f"idle {cut}")
            host.cmd(f"reset {reset.get('cycles', 4)}")
            host.read("ID", ID_VALUE)
            host.read("STATUS", 0, 0xF1F)
            host.read("SLOT_CODES", 0xFFFF)
            host.read("BUDGET", 1150)
            for out in outcomes:
                last = out.handoff + cm.COR_BEATS
                if abs(last - cut) < RESET_MARGIN:
                    raise ValueError(f"correction {out.seq:x} ends too close to the reset")
                if out.export is not None:
                    end = out.decode.stop_e + cm.EXPORT_FIRST + cm.EXPORT_BEATS - 1
                    if abs(end - cut) < RESET_MARGIN:
                        raise ValueError(f"export {out.seq:x} ends too close to the reset")
                    if end > cut:
                        out.export = None
                if last < cut:
                    expected += [out]
            # counters, error flags and settings restart at the reset
            counted = []
            settings = cm.Settings()
        else:
            host.cmd("wait_done")
            expected += outcomes
            counted += outcomes
            settings = settings_after
        all_packets += packets
        traced += outcomes
        if index:
            syndrome_lines.append("batch")
        syndrome_lines += [fmt_packet(p) for p in packets]
        d0_lines += [f"{o.seq:x} {o.d0}" for o in outcomes]

    stored_final = settings.stored(relay)
    for out in expected:
        if not exact:
            out.mask &= ~cm.TIMING_MASK & ~(1 << cm.ST_EXPORT_SKIPPED)
        if out.decode is not None and not exact and out.decode.max_age_margin < 20000:
            raise ValueError("a deadline decision is close under random backpressure")
        if traffic["check_bound"] and exact and out.last_beat_age > out.settings.budget:
            raise ValueError(f"model misses the bound for {out.seq:x}")
    final_reads(host, counted, stored_final, exact, export)

    (folder / "host.txt").write_text(host.text())
    (folder / "syndromes.txt").write_text("\n".join(syndrome_lines) + "\n")
    keys = dict(traffic)
    keys["exact_d0"] = int(exact)
    # without exact timing the export skips are not predictable, so every export line is optional
    # and expected exactly when its status beat has EXPORT_SKIPPED clear
    keys["export_exact"] = int(exact)
    (folder / "settings.txt").write_text("".join(f"{k} {v}\n" for k, v in keys.items()))
    with open(folder / "expected.txt", "w") as f:
        for out in expected:
            cols = " ".join(f"{c:x}" for c in out.columns)
            f.write(f"{out.seq:x} {out.status:x} {out.mask:x} {cols}\n")
    with open(folder / "export.txt", "w") as f:
        for out in expected:
            if export and out.decode is not None and out.export is not None:
                f.write(f"{out.seq:x} " + " ".join(f"{b:x}" for b in out.export) + "\n")
    slots_by_seq = {cm.first_beat_seq(p): p.slot for p in all_packets}
    with open(folder / "hd.txt", "w") as f, open(folder / "passes.txt", "w") as g:
        for out in traced:
            if out.decode is None:
                continue
            code = slot_tables[slots_by_seq[out.seq]].code
            for t, hd in out.decode.hd_trace:
                cols = " ".join(f"{c:x}" for c in cm.column_words(hd, code.z, code.nb))
                f.write(f"{out.seq:x} {t} {cols}\n")
            for kind, t, offset in out.decode.passes:
                g.write(f"{out.seq:x} {kind} {t} {offset}\n")
    with open(folder / "decodes.txt", "w") as f:
        if exact:
            f.write("".join(line + "\n" for line in d0_lines))
    summary = summarize(expected, notes)
    (folder / "summary.txt").write_text(summary)
    return summary


def summarize(outcomes, notes):
    decoded = [o for o in outcomes if o.decode is not None]
    conv = [o for o in decoded if o.decode.converged]
    lines = [f"syndromes {len(outcomes)}", f"decoded {len(decoded)}", f"converged {len(conv)}",
             f"rejected {sum(1 for o in outcomes if o.rejected)}",
             f"all_zero {sum(1 for o in outcomes if o.all_zero)}",
             f"cutoff {sum(1 for o in decoded if o.decode.cutoff)}",
             f"restarts {sum(o.decode.restarts for o in decoded)}",
             f"export_skipped {sum(1 for o in outcomes if o.export_skipped)}",
             f"late {sum(1 for o in outcomes if o.late)}",
             f"max_last_beat_age {max((o.last_beat_age for o in outcomes), default=0)}",
             f"sat_msg {sum(o.decode.sat_msg for o in decoded)}",
             f"sat_post {sum(o.decode.sat_post for o in decoded)}"]
    if conv:
        lat = sorted(o.handoff + cm.COR_BEATS - o.arrival for o in conv)
        lines.append(f"median_converged_latency {lat[len(lat) // 2]}")
    lines += notes
    return "\n".join(lines) + "\n"


def load_definitions():
    defs = {}
    for path in sorted(CASE_DIR.glob("*.json")):
        defs[path.stem] = json.loads(path.read_text())
    return defs


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--only")
    parser.add_argument("--build", default="default", choices=["default", "minimal"])
    args = parser.parse_args(argv)
    defs = load_definitions()
    if args.only:
        patterns = args.only.split(",")
        defs = {name: defn for name, defn in defs.items()
                if any(fnmatch.fnmatch(name, pattern) for pattern in patterns)}
        if not defs:
            sys.exit(f"no case definition matches {args.only}")
    written = 0
    for name, defn in defs.items():
        if args.build not in defn.get("builds", ["default"]):
            continue
        summary = write_case(Path(args.out) / name, defn, args.build)
        print(f"{name}: " + ", ".join(summary.strip().splitlines()), flush=True)
        written += 1
    if not written and not args.only:
        sys.exit("no case written")


if __name__ == "__main__":
    main()
