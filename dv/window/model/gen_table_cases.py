"""Cases of the geometry registers and the commit tables, written by gen_cases.py."""

import numpy as np

from .frontend import (ERROR_BITS, REG, STATUS_BITS, TABLE_MAX, TYPES, Entry, Geometry,
                       geometry_registers, listed, merged, table_address)
from .gen_cases import (Case, DecoderPlan, TIMEOUT, config_commands, enable_commands, experiment_tusers,
                        final_commands, random_columns, random_rounds, random_table, wait_idle)

OKAY = 0
SLVERR = 2
ALL = 0xFFFFFFFF
FULL = 0xF
WRITE_REFUSED = 1 << ERROR_BITS["WRITE_REFUSED"]
ENABLE_REFUSED = 1 << ERROR_BITS["ENABLE_REFUSED"]
ENABLED = 1 << STATUS_BITS["ENABLED"]
CHECKING = 1 << STATUS_BITS["CHECKING"]
ENTRIES = [(t, i) for t in TYPES for i in range(TABLE_MAX)]
G_NAMES = ("GEOMETRY", "MODES", "TABLE_LEN")
# watchdog cycles per host command
COMMAND_CYCLES = 40


class Shadow:
    """What the geometry registers and commit tables hold, from the writes the block accepts."""

    def __init__(self):
        self.registers = geometry_registers()
        self.reset()

    def reset(self):
        self.values = {addr: value for addr, (_, value) in self.registers.items()}

    def write(self, addr, data, strobes=FULL):
        self.values[addr] = merged(self.values[addr], data, strobes, self.registers[addr][0])

    def value(self, addr):
        return self.values[addr]

    def read(self, addr):
        return ["read", addr, self.values[addr], ALL]


def write(shadow, addr, data, strobes=FULL):
    """The host command of an accepted write, applied to the shadow."""
    shadow.write(addr, data, strobes)
    if strobes == FULL:
        return ["write", addr, data]
    return ["write_strobe", addr, data, strobes]


def burst(gaps, writes=(), reads=()):
    """gaps: AW gap, W gap, B stall, AR gap, R stall. writes: (addr, data, strobes, resp).
    reads: (addr, value, mask, resp); a mask of 0 leaves the value to the register check."""
    return ["burst", list(gaps), [list(w) for w in writes], [list(r) for r in reads]]


def table_reads(shadow, order=None):
    return [shadow.read(table_address(t, i)) for t, i in (order or ENTRIES)]


def geometry_reads(shadow):
    return [shadow.read(REG[name]) for name in G_NAMES]


def patterns(rng, count=len(ENTRIES)):
    """Distinct 21-bit entry values, none of them zero."""
    return [int(v) + 1 for v in rng.choice((1 << 21) - 1, size=count, replace=False)]


def junk(rng):
    """Random bits for the unused top of an entry."""
    return int(rng.integers(0, 1 << 11)) << 21


def fill(rng, shadow, order=None):
    """Full-word writes of a distinct pattern into every entry, each read back at once."""
    order = order or ENTRIES
    cmds = []
    for (t, i), value in zip(order, patterns(rng, len(order))):
        addr = table_address(t, i)
        cmds += [write(shadow, addr, value | junk(rng)), shadow.read(addr)]
    return cmds


def idle_case(name, purpose, seed):
    """A case without rounds, for register traffic alone."""
    rng = np.random.default_rng(seed)
    return rng, Case(name, purpose, seed), Geometry(), DecoderPlan(rng, lambda k, i, w: ([0] * 24, 1))


def add_segment(case, geom, plan, host, reset=None, complete=True, rounds=(), gaps=None):
    """A segment plus watchdog time for its host script."""
    case.cycles += COMMAND_CYCLES * sum(1 + len(c[2]) + len(c[3]) if c[0] == "burst" else 1 for c in host)
    return case.segment(geom, list(rounds), plan, host, reset=reset, complete=complete, gaps=gaps)


def case_reset_values():
    rng, case, geom, plan = idle_case(
        "tables_reset_values", "Every TABLE_X and TABLE_Z entry reads 0 and the geometry registers read their "
        "reset values after the power-on reset and after two resets that follow a fill of every entry with a "
        "distinct pattern; a table write in the first cycle after a reset is refused, and strobed writes "
        "after a reset merge with zeros.", 2101)
    shadow = Shadow()
    host = geometry_reads(shadow) + table_reads(shadow) + wait_idle() + table_reads(shadow)
    host += fill(rng, shadow) + [write(shadow, REG["GEOMETRY"], 0x00230C35), write(shadow, REG["TABLE_LEN"], 0x4A31)]
    host += geometry_reads(shadow) + table_reads(shadow) + [["wait_done"]]
    add_segment(case, geom, plan, host)

    for seg, cycles in ((1, 1), (2, 3)):
        shadow.reset()
        # The first write goes out in the first cycle after the reset and is refused if its
        # response comes before the flush packet's last beat. Response latency is free, so its
        # read and the ERROR read are left to the register check, which sees both cycles.
        early = table_address("z", 7)
        host = [["write", early, 0x1ABCDE], ["read", early, 0, 0], ["read", REG["ERROR"], 0, ~WRITE_REFUSED & ALL]]
        host += [["read", REG["CONTROL"], 0, ALL]] + geometry_reads(shadow)
        host += [r for r in table_reads(shadow) if r[1] != early] + wait_idle()
        host += [["read", early, 0, 0], ["write", REG["ERROR"], WRITE_REFUSED], ["read", REG["ERROR"], 0, ALL]]
        if seg == 1:
            # The entries still hold the patterns of the first segment wherever the design keeps
            # them, and a strobed write must merge with the reset value instead.
            for t, i in ENTRIES:
                addr = table_address(t, i)
                strobes = 1 + (3 * i + TYPES.index(t)) % 15
                host += [write(shadow, addr, int(rng.integers(0, 1 << 32)), strobes), shadow.read(addr)]
            host += table_reads(shadow) + fill(rng, shadow, list(reversed(ENTRIES))) + table_reads(shadow)
        host += [["wait_done"]]
        add_segment(case, geom, plan, host, reset={"cycles": cycles, "at": "host_done", "access": None})
    return case.finish()


def case_full_word():
    rng, case, geom, plan = idle_case(
        "tables_full_word", "Full-word writes of a distinct pattern, with the unused bits set, into every entry "
        "of both tables, each read back at once and again after the other writes, twice in different orders "
        "with the geometry registers written in between.", 2102)
    shadow = Shadow()
    host = wait_idle() + fill(rng, shadow) + table_reads(shadow)
    order = [ENTRIES[k] for k in rng.permutation(len(ENTRIES))]
    for k, (t, i) in enumerate(order):
        addr = table_address(t, i)
        host += [write(shadow, addr, int(rng.integers(0, 1 << 32))), shadow.read(addr)]
        if k % 48 == 0:
            name = G_NAMES[(k // 48) % len(G_NAMES)]
            host += [write(shadow, REG[name], int(rng.integers(0, 1 << 32))), shadow.read(REG[name])]
    host += table_reads(shadow, list(reversed(ENTRIES))) + geometry_reads(shadow) + [["wait_done"]]
    add_segment(case, geom, plan, host)
    return case.finish()


def case_strobes():
    rng, case, geom, plan = idle_case(
        "tables_strobes", "Byte-strobe writes: every strobe pattern on entries never written since reset, "
        "which merge with zeros, then all 16 patterns in turn on entries that hold a pattern, and on the "
        "geometry registers; the unused bits stay zero.", 2103)
    shadow = Shadow()
    host = wait_idle()
    for t, i in ENTRIES:
        addr = table_address(t, i)
        strobes = (i + 7 * TYPES.index(t)) % 16
        host += [write(shadow, addr, int(rng.integers(0, 1 << 32)), strobes), shadow.read(addr)]
    host += table_reads(shadow)
    chosen = [ENTRIES[k] for k in rng.choice(len(ENTRIES), size=24, replace=False)]
    for t, i in chosen:
        addr = table_address(t, i)
        host += [write(shadow, addr, int(rng.integers(0, 1 << 32))), shadow.read(addr)]
        for strobes in rng.permutation(16):
            host += [write(shadow, addr, int(rng.integers(0, 1 << 32)), int(strobes)), shadow.read(addr)]
    for name in G_NAMES:
        for strobes in range(16):
            host += [write(shadow, REG[name], int(rng.integers(0, 1 << 32)), strobes), shadow.read(REG[name])]
    host += table_reads(shadow) + [["wait_done"]]
    add_segment(case, geom, plan, host)
    return case.finish()


def unlisted_offsets():
    """Table offsets past entry 95, gaps of the map and unaligned offsets."""
    past = [table_address(t, i) for t in TYPES for i in range(TABLE_MAX, 128)]
    past += [0x600, 0x604, 0x680, 0x700, 0x780, 0x7FC, 0xA00, 0xA80, 0xB00, 0xBFC, 0xC00, 0xC04, 0xD7C, 0xE00,
             0xFFC]
    gaps = [0x034, 0x038, 0x03C, 0x068, 0x06C, 0x080, 0x100, 0x200, 0x3F8, 0x3FC]
    unaligned = [0x401, 0x402, 0x403, 0x57F, 0x801, 0x97E, 0x57D, 0x015, 0x01D, 0x01E]
    offsets = past + gaps + unaligned
    assert not any(listed(a) for a in offsets)
    return offsets


def case_address_map():
    rng, case, geom, plan = idle_case(
        "tables_address_map", "Writes and reads of the table offsets past entry 95, of the gaps of the map and "
        "of unaligned offsets get SLVERR with read data 0 and change nothing, with full and partial strobes "
        "and back to back, while every entry holds a distinct pattern.", 2104)
    shadow = Shadow()
    host = wait_idle() + fill(rng, shadow)
    host += [write(shadow, REG["GEOMETRY"], 0x00401235), write(shadow, REG["TABLE_LEN"], 0x0C11)]
    offsets = unlisted_offsets()
    values = patterns(rng, len(offsets))
    for addr, value in zip(offsets, values):
        host += [["write_err", addr, value | junk(rng)], ["read_err", addr]]
    # partial writes, four to a burst
    for k in range(0, len(offsets), 4):
        group = offsets[k:k + 4]
        writes = [(a, int(rng.integers(0, 1 << 32)), int(rng.integers(1, 16)), SLVERR) for a in group]
        reads = [(a, 0, ALL, SLVERR) for a in reversed(group)]
        host.append(burst((0, 0, 0, 0, 0), writes, reads))
    host += [["read", REG["ERROR"], 0, ALL]] + table_reads(shadow) + geometry_reads(shadow)
    host += [shadow.read(table_address("x", 95)), shadow.read(table_address("z", 95)), ["wait_done"]]
    add_segment(case, geom, plan, host)
    return case.finish()


def case_axi_stalls():
    rng, case, geom, plan = idle_case(
        "tables_axi_stalls", "Table writes and reads back to back on the AXI4-Lite channels, without stalls and "
        "with gaps on AW, W and AR and bready or rready held low for several cycles, writes and reads in "
        "flight together, and a write and a read of the same entry issued together at several offsets.", 2105)
    shadow = Shadow()
    host = wait_idle() + fill(rng, shadow)
    configs = [(0, 0, 0, 0, 0), (4, 0, 0, 0, 0), (0, 4, 0, 0, 0), (0, 0, 6, 0, 0), (0, 0, 0, 4, 0),
               (0, 0, 0, 0, 6), (2, 1, 5, 1, 7), (1, 3, 0, 2, 0), (0, 0, 3, 0, 3)]
    for gaps in configs:
        chosen = [ENTRIES[k] for k in rng.choice(len(ENTRIES), size=16, replace=False)]
        written, other = chosen[:8], chosen[8:]
        writes = []
        for t, i in written:
            strobes = FULL if rng.random() < 0.6 else int(rng.integers(1, 16))
            writes.append((table_address(t, i), int(rng.integers(0, 1 << 32)), strobes, OKAY))
        # the reads go to entries that the burst does not write, so their values are fixed
        reads = [(table_address(t, i), shadow.value(table_address(t, i)), ALL, OKAY) for t, i in other]
        host.append(burst(gaps, writes, reads))
        for addr, data, strobes, _ in writes:
            shadow.write(addr, data, strobes)
        host.append(burst(gaps, (), [(a, shadow.value(a), ALL, OKAY) for a, _, _, _ in writes]))

    # write and read of one entry together
    for aw, w, ar in ((0, 0, 0), (0, 0, 1), (0, 0, 2), (0, 0, 3), (1, 1, 0), (2, 2, 0), (0, 3, 0), (3, 0, 1),
                      (0, 0, 5), (0, 2, 2)):
        t, i = ENTRIES[int(rng.integers(len(ENTRIES)))]
        addr = table_address(t, i)
        data = int(rng.integers(0, 1 << 32))
        host.append(burst((aw, w, 0, ar, 0), [(addr, data, FULL, OKAY)], [(addr, 0, 0, OKAY)]))
        shadow.write(addr, data)
        host.append(shadow.read(addr))

    # one entry written twice with B held
    t, i = ENTRIES[int(rng.integers(len(ENTRIES)))]
    addr = table_address(t, i)
    first, second = int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32))
    host.append(burst((0, 0, 3, 0, 0), [(addr, first, FULL, OKAY), (addr, second, 0x6, OKAY)], [(addr, 0, 0, OKAY)]))
    shadow.write(addr, first)
    shadow.write(addr, second, 0x6)
    host.append(shadow.read(addr))
    chosen = [ENTRIES[k] for k in rng.choice(len(ENTRIES), size=6, replace=False)]
    writes = [(table_address(t, i), int(rng.integers(0, 1 << 32)), FULL, OKAY) for t, i in chosen]
    reads = [(table_address(t, i), 0, 0, OKAY) for t, i in chosen for _ in range(2)]
    host.append(burst((0, 0, 1, 0, 2), writes, reads))
    for addr, data, strobes, _ in writes:
        shadow.write(addr, data, strobes)

    # strobed writes to one or two entries back to back, with reads of other entries along
    for gaps in ((0, 0, 0, 0, 0), (0, 0, 2, 0, 1), (1, 0, 0, 0, 0)):
        chosen = [table_address(t, i) for t, i in (ENTRIES[k] for k in rng.choice(len(ENTRIES), size=6,
                                                                                   replace=False))]
        targets, other = chosen[:2], chosen[2:]
        writes = [(targets[k % 2 if gaps[2] else 0], int(rng.integers(0, 1 << 32)), strobes, OKAY)
                  for k, strobes in enumerate((0x1, 0x2, 0x4, 0x3, 0x6, 0x5, 0x1, 0x4))]
        reads = [(a, shadow.value(a), ALL, OKAY) for a in other]
        host.append(burst(gaps, writes, reads))
        for addr, data, strobes, _ in writes:
            shadow.write(addr, data, strobes)
        host += [shadow.read(a) for a in targets]
    host += table_reads(shadow) + [["wait_done"]]
    add_segment(case, geom, plan, host)
    return case.finish()


def valid_tables(rng, geom, length=TABLE_MAX):
    return {t: random_table(rng, geom, geom.rb[t], length) for t in TYPES}


def case_reset_mid_write():
    rng, case, _, plan = idle_case(
        "tables_reset_mid_write", "Resets of the front end alone at every phase of a table write with stalls on "
        "every channel and while the enable check reads two full tables; after each reset every entry reads 0 "
        "and the geometry registers, CONTROL and ERROR read their reset values, and the enable check "
        "takes an entry not written since the reset as zero.", 2106)
    geom = Geometry(w=4, c=2, rb={"x": 2, "z": 3}, z=40, timeout=TIMEOUT)
    geom.tables = valid_tables(rng, geom)
    shadow = Shadow()
    points = [("write", d) for d in (0, 1, 2, 3, 4, 6, 9)] + [("enable", d) for d in (6, 40, 100, 160)]

    def after_reset():
        shadow.reset()
        return (geometry_reads(shadow) + [["read", REG["CONTROL"], 0, ALL], ["read", REG["ERROR"], 0, ALL],
                                          ["read", REG["STATUS"], 0, ENABLED | CHECKING]]
                + table_reads(shadow))

    def setup():
        cmds = wait_idle()
        for t in TYPES:
            for i, entry in enumerate(geom.tables[t]):
                cmds.append(write(shadow, table_address(t, i), entry.word() | junk(rng)))
        for name, word in (("GEOMETRY", geom.geometry_word()), ("MODES", geom.modes_word()),
                           ("TABLE_LEN", geom.table_len_word())):
            cmds.append(write(shadow, REG[name], word))
        return cmds + table_reads(shadow)

    reset = None
    for seg, (kind, plus) in enumerate(points):
        host = (after_reset() if seg else []) + setup()
        if kind == "write":
            host.append(burst((1, 2, 6, 0, 0), [(table_address("x", 40), 0x15555, FULL, OKAY),
                                                 (table_address("z", 41), 0xAAAAAA, 0x5, OKAY)]))
        else:
            host.append(["write", REG["CONTROL"], 1])
        cut = len(host) - 1
        if kind == "enable":
            # STATUS reads until the reset, for the trace: they show whether the check was running
            host += [["read", REG["STATUS"], 0, 0]] * 60
        add_segment(case, Geometry(), plan, host, reset=reset, complete=False)
        reset = {"cycles": 2 + seg % 3, "at": {"host": cut, "plus": plus}, "access": None}
        case.cycles += 2000

    # Every used entry but the last Z one is written again after the reset. That one reads 0, a
    # boundary entry with TARGET 0, which is out of range, so the check must refuse the enable
    # until it is written.
    host = after_reset() + wait_idle() + fill(rng, shadow, ENTRIES[::17])
    last = table_address("z", TABLE_MAX - 1)
    for t in TYPES:
        for i, entry in enumerate(geom.tables[t]):
            if table_address(t, i) != last:
                host.append(write(shadow, table_address(t, i), entry.word()))
    for name, word in (("GEOMETRY", geom.geometry_word()), ("MODES", geom.modes_word()),
                       ("TABLE_LEN", geom.table_len_word())):
        host.append(write(shadow, REG[name], word))
    host += [shadow.read(last), ["write", REG["CONTROL"], 1],
             ["wait_reg", REG["ERROR"], ENABLE_REFUSED, ENABLE_REFUSED, 4000], ["wait_status", 0, 3, 4000],
             ["write", REG["ERROR"], ENABLE_REFUSED], ["write", REG["CONTROL"], 0],
             write(shadow, last, geom.tables["z"][-1].word()), ["write", REG["CONTROL"], 1],
             ["wait_status", 1, 3, 4000], ["read", REG["ERROR"], 0, ALL], ["write", REG["CONTROL"], 0],
             ["wait_status", 0, 3, 4000]]
    host += table_reads(shadow) + [["wait_done"]]
    add_segment(case, Geometry(), plan, host, reset=reset)
    return case.finish()


def traffic_geometry(rng):
    geom = Geometry(w=3, c=2, rb={"x": 2, "z": 2}, z=16, timeout=TIMEOUT)
    geom.tables = valid_tables(rng, geom, 24)
    return geom


def out_of_range(entry):
    """The entry with TARGET 31, which is out of range for either kind."""
    return Entry(entry.source, entry.round, entry.shift, entry.kind, 31)


def case_refused():
    seed = 2107
    rng = np.random.default_rng(seed)
    case = Case("tables_refused", "Table writes around an ENABLE write and while the block is enabled or busy: "
                "an out-of-range entry written just before ENABLE is refused by the check, a table write issued "
                "right behind ENABLE is refused, writes with any strobes while enabled and while a window is in "
                "flight are refused, reads of other entries run along and during the check, and the traffic then "
                "commits with the tables as first written.", seed, 90, 80)
    geom = traffic_geometry(rng)
    tusers = experiment_tusers([10])
    rounds = random_rounds(rng, geom, len(tusers), tuser=tusers)

    def fates(kind, index, window):
        return "normal", {"delay": 900 if (kind, index) == ("x", 1) else int(rng.integers(20, 400))}

    plan = DecoderPlan(rng, lambda k, i, w: (random_columns(rng, 16, 24, 0.3), 1), fates)
    shadow = Shadow()
    x_len, z_len = len(geom.tables["x"]), len(geom.tables["z"])

    def entry_addr(t, i):
        return table_address(t, i)

    def refused_write(addr, data, strobes=FULL):
        return ["write", addr, data] if strobes == FULL else ["write_strobe", addr, data, strobes]

    def clear(flags):
        return [["write", REG["ERROR"], flags], ["read", REG["ERROR"], 0, flags]]

    def refused_enable():
        return [["wait_reg", REG["ERROR"], ENABLE_REFUSED, ENABLE_REFUSED, 4000], ["wait_status", 0, 3, 4000],
                ["read", REG["CONTROL"], 0, ALL]] + clear(ENABLE_REFUSED) + [["write", REG["CONTROL"], 0]]

    def host(front):
        cmds = wait_idle() + [["write", REG["IRQ_ENABLE"], 0x3FF]]
        for command in config_commands(geom):
            if command[1] != REG["TIMEOUT"]:
                shadow.write(command[1], command[2])
            cmds.append(command)

        # out-of-range entry right before ENABLE
        bad = out_of_range(geom.tables["x"][3]).word()
        cmds.append(burst((0, 0, 0, 0, 0), [(entry_addr("x", 3), bad, FULL, OKAY), (REG["CONTROL"], 1, FULL, OKAY)]))
        shadow.write(entry_addr("x", 3), bad)
        cmds += refused_enable() + [shadow.read(entry_addr("x", 3))]

        # last used Z entry, B held
        good = geom.tables["x"][3].word()
        last = entry_addr("z", z_len - 1)
        bad = out_of_range(geom.tables["z"][-1]).word()
        cmds.append(burst((0, 0, 4, 0, 0), [(entry_addr("x", 3), good, FULL, OKAY), (last, bad, FULL, OKAY),
                                            (REG["CONTROL"], 1, FULL, OKAY)]))
        shadow.write(entry_addr("x", 3), good)
        shadow.write(last, bad)
        cmds += refused_enable() + [shadow.read(last), shadow.read(entry_addr("x", 3))]
        # TARGET is in byte 2, so one strobed byte restores the entry
        cmds += [write(shadow, last, geom.tables["z"][-1].word() | 0xA5 << 24, 0x4), shadow.read(last)]

        # first and last used entries, some with the bad byte alone right before ENABLE
        for t, i, strobes in (("x", 0, 0x4), ("z", 0, FULL), ("x", x_len - 1, 0x4), ("z", 1, 0x4)):
            addr = entry_addr(t, i)
            bad = out_of_range(geom.tables[t][i]).word()
            cmds.append(burst((0, 0, 0, 0, 0), [(addr, bad, strobes, OKAY), (REG["CONTROL"], 1, FULL, OKAY)]))
            shadow.write(addr, bad, strobes)
            cmds += refused_enable() + [shadow.read(addr), write(shadow, addr, geom.tables[t][i].word()),
                                        shadow.read(addr)]

        # unused entry before ENABLE, writes behind it
        unused = entry_addr("x", x_len)
        stray = out_of_range(geom.tables["x"][0]).word() | 0x1F
        behind = [(entry_addr("x", 5), 0x1ABCDE, FULL, OKAY), (REG["GEOMETRY"], 0x00100143, FULL, OKAY),
                  (REG["TABLE_LEN"], 0x0101, 0x3, OKAY), (entry_addr("z", 0), 0x0, 0x0, OKAY)]
        # reads of other entries go along with the writes and then run while the check reads the
        # tables, and no write can change them
        along = [(entry_addr("x", i), shadow.value(entry_addr("x", i)), ALL, OKAY) for i in (0, 1, 2, 3, 4, 6, 7)]
        cmds.append(burst((0, 0, 0, 0, 0), [(unused, stray, FULL, OKAY), (REG["CONTROL"], 1, FULL, OKAY)] + behind,
                          along))
        shadow.write(unused, stray)
        during = [(table_address(t, i), shadow.value(table_address(t, i)), ALL, OKAY)
                  for t in TYPES for i in range(24)]
        cmds.append(burst((0, 0, 0, 0, 0), (), during))
        cmds += [["wait_status", 1, 3, 4000], shadow.read(unused), shadow.read(entry_addr("x", 5)),
                 shadow.read(entry_addr("z", 0)), ["read", REG["ERROR"], WRITE_REFUSED, ALL]]
        cmds += geometry_reads(shadow) + clear(WRITE_REFUSED)

        # refused with any strobes while enabled
        cmds += [["wait_syn", "x", 0]]
        for addr, data, strobes in ((entry_addr("z", 2), 0xFFFFFF, 0x2), (entry_addr("x", 1), 0x1FFFFF, 0x0),
                                    (entry_addr("x", 95), 0x1FFFFF, FULL), (REG["MODES"], 0x0F, 0x1)):
            cmds += [refused_write(addr, data, strobes), ["read", REG["ERROR"], WRITE_REFUSED, WRITE_REFUSED],
                     shadow.read(addr)] + clear(WRITE_REFUSED)

        # refused while a window is in flight
        cmds += [["wait_syn", "x", 1],
                 burst((0, 0, 0, 0, 0), [(REG["CONTROL"], 0, FULL, OKAY), (entry_addr("x", 0), 0x0, FULL, OKAY)]),
                 ["read", REG["ERROR"], WRITE_REFUSED, WRITE_REFUSED], shadow.read(entry_addr("x", 0))]
        cmds += clear(WRITE_REFUSED) + [refused_write(entry_addr("z", 1), 0x123, 0x1),
                                        ["read", REG["ERROR"], WRITE_REFUSED, WRITE_REFUSED],
                                        shadow.read(entry_addr("z", 1))] + clear(WRITE_REFUSED)
        cmds += [["wait_commit", "x", 1]] + wait_idle() + enable_commands()
        return cmds + final_commands(front, 0x3FF) + table_reads(shadow)

    front = case.segment(geom, rounds, plan, host)
    case.cycles += COMMAND_CYCLES * 400
    assert not front.g.problems()
    return case.finish()


def byte_writes(rng, addr, value):
    """Writes that leave value in an entry, each with junk in the lanes it does not strobe.

    The entry is first either left at its reset value, written whole with junk, or written whole with
    one byte wrong. Strobe 0 and the unused top byte are mixed in and must change nothing.
    """
    lanes = [(value >> (8 * k)) & 0xFF for k in range(4)]
    how = rng.choice(["fresh", "junk", "one_byte"])
    out = []
    if how == "junk":
        out.append((int(rng.integers(0, 1 << 32)), FULL))
        todo = [0, 1, 2]
    elif how == "one_byte":
        lane = int(rng.integers(3))
        out.append((value ^ (1 << (8 * lane + int(rng.integers(8)))), FULL))
        todo = [lane]
    else:
        # only the nonzero bytes are written, so the rest must come from the reset value
        todo = [k for k in range(3) if lanes[k]]
    order = [int(k) for k in rng.permutation(todo)]
    while order:
        take = order[:int(rng.integers(1, len(order) + 1))]
        order = order[len(take):]
        strobes = sum(1 << k for k in take)
        data = int(rng.integers(0, 1 << 32))
        for k in take:
            data = (data & ~(0xFF << (8 * k))) | (lanes[k] << (8 * k))
        out.append((data, strobes))
        if rng.random() < 0.2:
            out.append((int(rng.integers(0, 1 << 32)), int(rng.choice([0, 0x8]))))
    return [(addr, data, strobes) for data, strobes in out]


def case_end_to_end():
    seed = 2108
    rng = np.random.default_rng(seed)
    case = Case("tables_end_to_end", "After a fill of every entry with junk and a reset, 96-entry tables of both "
                "types written entry by entry with partial strobes "
                "(fresh entries, entries over junk and entries with one wrong byte put right), in shuffled order, "
                "then two experiments with dense corrections, so a wrong stored bit changes a commit; the "
                "tables are read back while the commits run and at the end.", seed, 85, 75)
    geom = Geometry(w=4, c=2, rb={"x": 3, "z": 2}, z=64, timeout=TIMEOUT,
                    first_mask={"x": 1, "z": 0}, final_mask={"x": 1, "z": 0})
    geom.tables = valid_tables(rng, geom)
    tusers = experiment_tusers([9, 6])
    rounds = random_rounds(rng, geom, len(tusers), density=0.15, tuser=tusers)
    plan = DecoderPlan(rng, lambda k, i, w: (random_columns(rng, 64, 24, 0.3, junk=False), int(rng.integers(2))))
    shadow = Shadow()

    # the writes of each entry stay in order, but the entries interleave
    queues = [byte_writes(rng, table_address(t, i), e.word()) for t in TYPES for i, e in enumerate(geom.tables[t])]
    queues.append([(REG["GEOMETRY"], geom.geometry_word(), 0x1), (REG["GEOMETRY"], geom.geometry_word() | 0xFF000000,
                                                                 0xE)])
    queues.append([(REG["TABLE_LEN"], geom.table_len_word() | 0xFFFF0000, 0x2),
                   (REG["TABLE_LEN"], geom.table_len_word(), 0x1)])
    queues.append([(REG["MODES"], geom.modes_word(), FULL), (REG["TIMEOUT"], geom.timeout, FULL)])
    writes = []
    while any(queues):
        live = [q for q in queues if q]
        writes.append(live[int(rng.integers(len(live)))].pop(0))
    commands = [write(shadow, addr, data, strobes) if addr != REG["TIMEOUT"] else ["write", addr, data]
                for addr, data, strobes in writes]
    for t in TYPES:
        for i, entry in enumerate(geom.tables[t]):
            assert shadow.value(table_address(t, i)) == entry.word(), (t, i)
    assert shadow.value(REG["GEOMETRY"]) == geom.geometry_word()
    assert shadow.value(REG["TABLE_LEN"]) == geom.table_len_word()

    def host(front):
        # the tables are read while the commit engine walks them
        return (wait_idle() + [["write", REG["IRQ_ENABLE"], 0x3FF]] + commands + enable_commands()
                + table_reads(shadow) * 4 + final_commands(front, 0x3FF) + table_reads(shadow))

    # junk in every entry first, so a fresh entry that kept it after the reset would change commits
    stale = Shadow()
    junk_fill = wait_idle() + [write(stale, table_address(t, i), int(rng.integers(0, 1 << 32))) for t, i in ENTRIES]
    add_segment(case, Geometry(), DecoderPlan(rng, lambda k, i, w: ([0] * 24, 1)), junk_fill + [["wait_done"]])
    case.segment(geom, rounds, plan, host, reset={"cycles": 2, "at": "host_done", "access": None})
    case.cycles += COMMAND_CYCLES * (len(commands) + 5 * len(ENTRIES))
    return case.finish()


def table_cases():
    return [case_reset_values(), case_full_word(), case_strobes(), case_address_map(), case_axi_stalls(),
            case_reset_mid_write(), case_refused(), case_end_to_end()]
