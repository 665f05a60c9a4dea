"""Expected traffic of the front end joined to the real decoder, with the decoder's model in the loop.

The window codes of the toric pair go into the decoder's X and Z slots, and every window packet
the front-end model produces is decoded by the decoder's bit-exact model. A decode result must
not depend on when the packet reaches the decoder, so every decode is repeated with the decoder
busy for a while and with the other type's packet queued behind it, and the case is built only
if all of these agree. The first experiment has random X outcomes and all-zero Z outcomes, so
its X windows do not converge while an all-zero Z window waits behind them.
"""

import math

import numpy as np

from dv.model import cbp_model as cm
from dv.model import tables

from . import codes, player
from .frontend import KIND_BOUNDARY, KIND_FRAME, TIMEOUT_MIN, TYPES, Answer, Entry, FrontEnd, Geometry, Round
from .gen_cases import GENERATOR, Case, config_commands, enable_commands, final_commands, hex64, wait_idle

W, C, Z = 4, 2, 7
P_DATA = 0.01
SEED = 4242
DECODER_CONTROL = 0x08
BUSY_DELAYS = (0, 150, 400)
QUEUE_GAPS = (12, 40)
SLOTS = {"x": 0, "z": 1}

WR1_SEED = 7101
WR1_LENGTHS = (9, 6, 11, 8)
WR1_COMMIT_READY = 10
DECODER_ITER_FIRST = 0x28
ITER_MAX = 255


def llr(p):
    return min(127, int(round(2.0 * math.log((1 - p) / p))))


def slot_table(wcode, slot, p, rng):
    code = wcode.code
    priors = rng.integers(-128, 128, tables.QUBITS)
    grid = priors.reshape(24, 64)
    grid[:code.nb, :code.z] = llr(p)
    strengths = rng.integers(0, 16, (tables.LEGS, tables.QUBITS))
    strengths[0] = 5
    return tables.make_table(code, priors, strengths, slot=slot, layout="spread", seed=slot + 1)


def padded_table(wcode, rng, length=96):
    """The commit table, filled to 96 entries with pairs of equal entries that cancel."""
    table = list(wcode.commit_table())
    while len(table) + 2 <= length:
        entry = Entry(int(rng.integers(wcode.code.nb)), int(rng.integers(C)), int(rng.integers(wcode.z)),
                      KIND_FRAME, int(rng.integers(24)))
        table += [entry, entry]
    return table


def cancelling_pairs(wcode, rng, length=96):
    """The commit table padded with frame and boundary pairs that cancel, all in shuffled order."""
    table = list(wcode.commit_table())
    rb = wcode.rb
    while len(table) + 2 <= length:
        source = int(rng.integers(wcode.code.nb))
        shift = int(rng.integers(wcode.z))
        committed = int(rng.integers(C))
        if rng.integers(2):
            entry = Entry(source, committed, shift, KIND_FRAME, int(rng.integers(24)))
        else:
            entry = Entry(source, committed, shift, KIND_BOUNDARY, int(rng.integers(C * rb, W * rb)))
        table += [entry, entry]
    order = rng.permutation(len(table))
    return [table[i] for i in order]


class DecoderInLoop:
    def __init__(self, slot_tables, settings):
        self.settings = settings
        self.cores = {t: {relay: cm.Core(slot_tables[t], relay=relay) for relay in (True, False)} for t in TYPES}
        self.results = {t: [] for t in TYPES}
        self.timing = {t: {} for t in TYPES}
        self.fragile = []

    def decode(self, kind, syn):
        st = self.settings
        if not syn.any():
            return [0] * 24, 1, None
        outcomes = set()
        runs = []
        for relay, core in self.cores[kind].items():
            for busy in BUSY_DELAYS:
                for queued in (None,) + tuple((gap, st) for gap in QUEUE_GAPS):
                    res = core.decode(syn, st, d0=1 + busy, arrival=0, queued=queued)
                    g = core.g
                    outcomes.add((tuple(cm.column_words(res.hd, g.z, g.nb)), int(res.converged)))
                    runs.append(res)
        if len(outcomes) != 1:
            self.fragile.append(kind)
        # The first run found the decoder idle. With the output ready its status beat leaves
        # 25 beats after the handoff.
        idle = runs[0]
        timing = {"cutoff": all(r.cutoff for r in runs), "iterations": idle.iterations,
                  "age": idle.stop_e + cm.D_FIN + cm.COR_BEATS}
        columns, converged = sorted(outcomes)[0]
        return list(columns), converged, timing

    def __call__(self, kind, index, window):
        g = self.cores[kind][True].g
        syn = cm.syndrome_vector(window.beats, g.z, g.mb)
        columns, converged, timing = self.decode(kind, syn)
        if timing:
            self.timing[kind][index] = timing
        self.results[kind].append({"columns": [hex64(c) for c in columns], "converged": converged})
        return Answer(columns, converged)


def junk_experiment(rng, rounds=4):
    """Random X outcomes and all-zero Z outcomes."""
    out = []
    for r in range(rounds):
        x = [int(rng.integers(0, 1 << Z)) for _ in range(2)]
        out.append(Round(x + [0, 0], (1 if r == 0 else 0) | (2 if r == rounds - 1 else 0)))
    return out


def window_codes(rng):
    css = codes.toric_pair(z=Z)
    wcodes = codes.css_window_codes(css, W, C, rng)
    for wc in wcodes.values():
        wc.check()
    slot_tables = {t: slot_table(wcodes[t], SLOTS[t], P_DATA, rng) for t in TYPES}
    return css, wcodes, slot_tables


def memory_rounds(css, lengths, rng):
    rounds = []
    truths = []
    for n in lengths:
        r, t = player.memory_experiment(css.hx, css.hz, n, P_DATA, rng, basis="z")
        rounds += r
        truths.append(t)
    return rounds, truths


def logical_failures(css, front, truths):
    """Logical failures of the Z type, which sees the X errors and is measured in the final round."""
    failures = 0
    h_checks = css.hz.matrix()
    for e, truth in enumerate(truths):
        if truth is None:
            continue
        frame = [0] * 24
        for win in front.windows["z"]:
            if win.experiment == e:
                frame = [a ^ b for a, b in zip(frame, win.frame)]
        failures += player.score(frame, truth, "z", h_checks, css.lz, Z, css.hz.nb)
    return failures


def joined_case(name, purpose, seed, commit_ready, geom, rounds, front, decoder, wcodes, images, writes,
                logical):
    case = Case(name, purpose, seed, 100, commit_ready)
    case.data["kind"] = "joined"

    def host(fe):
        return wait_idle() + config_commands(geom) + enable_commands() + final_commands(fe, 0x3FF)

    gaps = [0] * len(rounds)
    seg = {
        "reset": {"cycles": 4, "at": None, "access": None},
        "host": host(front),
        "rounds": [{"gap": g, "tuser": r.tuser, "beats": [hex64(b) for b in r.beats]} for g, r in zip(gaps, rounds)],
        "expect": Case.expect(front),
        "complete": True,
    }
    case.data["segments"].append(seg)
    case.data["decoder_setup"] = {"writes": [list(w) for w in writes],
                                  "images": [[hex64(b) for b in img] for img in images]}
    case.data["codes"] = {t: {"z": wcodes[t].code.z, "mb": wcodes[t].code.mb, "nb": wcodes[t].code.nb,
                              "blocks": [list(b) for b in wcodes[t].code.blocks]} for t in TYPES}
    case.data["corrections"] = decoder.results
    case.data["logical"] = logical
    windows = sum(len(v) for v in front.windows.values())
    case.data["max_cycles"] = 40000 + windows * 3000
    assert case.data["generator"] == GENERATOR
    return case.data


def build_case(seed=SEED, lengths=(10, 9, 12, 8, 11, 10, 9, 12, 10, 7)):
    rng = np.random.default_rng(seed)
    css, wcodes, slot_tables = window_codes(rng)
    images = [tables.build_image(slot_tables["x"]), tables.build_image(slot_tables["z"])]
    first, final = player.modes_for("z")
    geom = Geometry(w=W, c=C, rb={"x": 2, "z": 2}, z=Z, first_mask=first, final_mask=final, slot=SLOTS,
                    tables={t: padded_table(wcodes[t], rng) for t in TYPES}, timeout=2048)

    rounds = junk_experiment(rng)
    memory, truths = memory_rounds(css, lengths, rng)
    rounds += memory
    truths = [None] + truths

    decoder = DecoderInLoop(slot_tables, cm.Settings())
    front = FrontEnd(geom).run(rounds, decoder)
    if decoder.fragile:
        raise RuntimeError(f"decodes that depend on timing: {decoder.fragile}")
    first_x = decoder.results["x"][0]
    assert not first_x["converged"], "the first X window must not converge"
    assert not any(int(c, 16) for c in decoder.results["z"][0]["columns"])

    logical = {"experiments": len(lengths), "failures": int(logical_failures(css, front, truths)), "scored": "z"}
    purpose = ("The front end joined to cbp_top on the toric window codes (W = 4, C = 2, "
               "Z = 7): a non-converging X window with an all-zero Z window behind it, 96-entry commit "
               "tables and m_commit back-pressured, then ten Z-basis memory experiments at p = 0.01 "
               "decoded by the real decoder.")
    return joined_case("joined_decoder", purpose, seed, 35, geom, rounds, front, decoder, wcodes, images,
                       [[DECODER_CONTROL, 1]], logical)


def build_wr1(seed=WR1_SEED, lengths=WR1_LENGTHS):
    """X windows cut off at the deadline, each with an all-zero Z window right behind it."""
    rng = np.random.default_rng(seed)
    css, wcodes, slot_tables = window_codes(rng)
    images = [tables.build_image(slot_tables["x"]), tables.build_image(slot_tables["z"])]
    first, final = player.modes_for("z")
    geom = Geometry(w=W, c=C, rb={"x": 2, "z": 2}, z=Z, first_mask=first, final_mask=final, slot=SLOTS,
                    tables={t: cancelling_pairs(wcodes[t], rng) for t in TYPES}, timeout=TIMEOUT_MIN)

    rounds = junk_experiment(rng)
    memory, truths = memory_rounds(css, lengths, rng)
    rounds += memory
    truths = [None] + truths

    settings = cm.Settings(iter_first=ITER_MAX)
    decoder = DecoderInLoop(slot_tables, settings)
    front = FrontEnd(geom).run(rounds, decoder)
    if decoder.fragile:
        raise RuntimeError(f"decodes that depend on timing: {decoder.fragile}")
    cut = decoder.timing["x"].get(0)
    assert cut and cut["cutoff"], "the first X window must run to the cut-off"
    assert not decoder.results["x"][0]["converged"]
    assert not any(int(c, 16) for c in decoder.results["z"][0]["columns"])
    assert all(len(t) == 96 for t in geom.tables.values()) and not geom.problems()
    assert all(w.answer.fate == "applied" for t in TYPES for w in front.windows[t])

    logical = {"experiments": len(lengths), "failures": int(logical_failures(css, front, truths)), "scored": "z"}
    purpose = ("The front end joined to cbp_top with ITER_FIRST at 255 and TIMEOUT at its floor: an X window "
               f"cut off at the deadline (the model's last beat at age {cut['age']}) with an all-zero Z "
               f"window right behind it, 96-entry commit tables, m_commit ready {WR1_COMMIT_READY}% of "
               f"cycles, then {len(lengths)} Z-basis memory experiments at p = 0.01.")
    writes = [[DECODER_ITER_FIRST, ITER_MAX], [DECODER_CONTROL, 1]]
    return joined_case("joined_wr1", purpose, seed, WR1_COMMIT_READY, geom, rounds, front, decoder, wcodes,
                       images, writes, logical)


def build_cases():
    return [build_case(), build_wr1()]


if __name__ == "__main__":
    for data in build_cases():
        print(data["name"], data["logical"], {t: len(data["segments"][0]["expect"]["syn"][t]) for t in TYPES})
