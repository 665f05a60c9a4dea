"""Cycle rules of the block model on hand-worked traffic."""

import numpy as np

from dv.model import cbp_model as cm
from dv.model import codes, tables

from . import constants as k
from .block import Block, Events
from .test_job import EXAMPLE_BLOCKS, EXAMPLE_POST


class Bench:
    """Drives the model cycle by cycle from per-cycle stimulus, m_cor_tready always high."""

    def __init__(self, lanes=64):
        self.block = Block(lanes)
        self.x = 0
        self.cfg, self.syn, self.cor, self.post = [], [], [], []
        self.cor_at, self.post_at = {}, {}
        self.writes, self.reads = {}, {}
        self.read_data = {}
        self.m_cor = []
        self.valid_cycles = []
        self.m_cor_ready = lambda x: 1
        self.step(rst=0)

    def step(self, rst=1):
        x, blk = self.x, self.block
        out = blk.outputs(x, rst)
        ev = Events()
        if rst:
            if self.cfg and out.s_cfg_tready:
                ev.s_cfg = self.cfg.pop(0)
            if self.syn and out.s_syn_tready:
                ev.s_syn = self.syn.pop(0)
            if out.m_syn_tvalid:
                ev.m_syn = out.m_syn_beat
            ev.s_cor = self.cor_at.pop(x, None)
            ev.s_post = self.post_at.pop(x, None)
            if out.m_cor_tvalid:
                self.valid_cycles.append(x)
                if self.m_cor_ready(x):
                    ev.m_cor = out.m_cor_beat
                    self.m_cor.append((x, out.m_cor_beat))
            ev.write = self.writes.pop(x, None)
            if x in self.reads:
                self.read_data[x] = blk.register(self.reads.pop(x), x)
        self.out = out
        blk.advance(x, rst, ev)
        self.x += 1
        return out

    def run_until(self, cond, limit=20000):
        while not cond():
            assert self.x < limit
            self.step()

    def load(self, beats):
        self.cfg = [(b, int(n == len(beats) - 1)) for n, b in enumerate(beats)]
        self.run_until(lambda: not self.cfg)
        for _ in range(10):
            self.step()


def example_table():
    code = codes.BaseCode(4, 2, 3, EXAMPLE_BLOCKS)
    return tables.make_table(code, np.full(tables.QUBITS, 9), np.full((8, tables.QUBITS), 5),
                             slot=1)


def send_syndrome(bench, seq, rows, slot=1, beats=12):
    for r in range(beats):
        bench.syn.append((rows[r] if r < 12 else 0, int(r == beats - 1), seq | slot << 16))
    bench.run_until(lambda: not bench.syn)
    bench.step()


def correction(bench, first, seq, columns, status):
    for c in range(24):
        bench.cor_at[first + c] = (columns[c], 0, seq)
    bench.cor_at[first + 24] = (status, 1, seq | 1 << 16)
    return first + 24


def export(bench, first, seq, post, z, nb, beats=216):
    words = cm.export_beats(post, z, nb)
    for b in range(beats):
        bench.post_at[first + b] = (words[b], int(b == 215), seq)


def test_converged_correction_at_an_idle_block():
    bench = Bench()
    table = example_table()
    bench.load(tables.build_image(table))
    assert bench.block.slots[(0, 1)].code == k.CODE_OK
    send_syndrome(bench, 7, [1, 2] + [0] * 10)
    status = 7 | 1 << 16 | 1 << 18
    a = correction(bench, bench.x + 5, 7, [0] * 24, status)
    bench.run_until(lambda: len(bench.m_cor) == 25)
    assert bench.valid_cycles[0] == a + 3
    assert [x for x, _ in bench.m_cor] == list(range(a + 3, a + 28))
    last = bench.m_cor[-1][1]
    assert last == (status, 1, 7 | 1 << 16 | k.PASSED << 17)
    assert bench.block.counters[k.PASSED] == 1
    assert bench.block.syn_in_use(bench.x) == 0


def test_example_job_timing_and_patch():
    """The specification's example: export complete at a + 190, start a + 191, first beat a + 408."""
    bench = Bench()
    table = example_table()
    bench.load(tables.build_image(table))
    send_syndrome(bench, 9, [0b0001, 0b0010] + [0] * 10)
    first = bench.x + 40
    a = correction(bench, first, 9, [0] * 24, 9 | 1 << 16 | 123 << 47)
    export(bench, a + 190 - 215, 9, np.array(EXAMPLE_POST), 4, 3)
    bench.run_until(lambda: len(bench.m_cor) == 25)
    start = [entry for entry in bench.block.log if entry[1] == "start"][0]
    assert start[0] == a + 191
    assert bench.valid_cycles[0] == a + 408
    columns = [beat[0] for _, beat in bench.m_cor[:24]]
    assert columns[1] == 0b0010 and sum(columns) == 0b0010
    status, last, user = bench.m_cor[-1][1]
    assert last == 1 and user >> 17 == k.SOLVED
    assert status & (1 << 18) and status & (1 << 23)
    assert status >> 47 == 9
    assert status & 0xFFFF == 9


def test_deadline_cut_and_pass_through():
    bench = Bench()
    table = example_table()
    bench.load(tables.build_image(table))
    bench.block.post_budget = 200
    send_syndrome(bench, 3, [1, 2] + [0] * 10)
    send_syndrome(bench, 4, [1, 2] + [0] * 10)
    first = bench.x + 10
    a3 = correction(bench, first, 3, [0] * 24, 3 | 1 << 16)
    a4 = correction(bench, first + 25, 4, [0] * 24, 4 | 1 << 16)
    # 3 gets its export at a3 + 190 and would end at a3 + 407 > a3 + 200
    export(bench, a3 + 190 - 215, 3, np.array(EXAMPLE_POST), 4, 3)
    bench.run_until(lambda: len(bench.m_cor) == 50)
    first_beats = [x for x, beat in bench.m_cor if beat[1]]
    outcomes = [beat[2] >> 17 for _, beat in bench.m_cor if beat[1]]
    assert outcomes == [k.DEADLINE, k.DEADLINE]
    # 3 never started: passed through when it became the oldest entry at D
    assert bench.m_cor[0][0] == a3 + 200 + 1
    # 4 waits for its export until its own deadline, right behind 3
    assert bench.m_cor[25][0] == max(a4 + 200, first_beats[0]) + 1


def test_registers_and_counters():
    bench = Bench()
    blk = bench.block
    x = bench.x
    bench.writes[x] = (k.REG_POST_BUDGET, 10, 0xF)
    bench.reads[x] = k.REG_POST_BUDGET
    bench.reads[x + 1] = k.REG_POST_BUDGET
    bench.writes[x + 2] = (k.REG_POST_BUDGET, 0x3FF, 0x2)
    bench.reads[x + 3] = k.REG_POST_BUDGET
    bench.writes[x + 4] = (k.REG_IRQ_ENABLE, 0xFFFFFFFF, 0xF)
    bench.reads[x + 5] = k.REG_IRQ_ENABLE
    bench.reads[x + 6] = 0x28
    bench.reads[x + 7] = k.REG_CAPABILITY
    for _ in range(10):
        bench.step()
    assert bench.read_data[x] == (1000, 0)
    assert bench.read_data[x + 1] == (64, 0)
    assert bench.read_data[x + 3] == ((0x3FF & 0xFF00) | 64, 0)
    assert bench.read_data[x + 5] == (0x3FFF, 0)
    assert bench.read_data[x + 6] == (0, 2)
    assert bench.read_data[x + 7] == (0x40402040, 0)
    assert Block(2).capability() == 0x40402002
    assert blk.write_response(0x3C) == 2 and blk.write_response(0x84) == 0


def test_error_set_wins_over_clear_and_clear_wins_over_count():
    bench = Bench()
    table = example_table()
    bench.load(tables.build_image(table))
    blk = bench.block
    # a correction of an empty slot is TABLE_INVALID and sets ERROR bit 5 when it leaves
    send_syndrome(bench, 5, [1] + [0] * 11, slot=0)
    a = correction(bench, bench.x + 3, 5, [0] * 24, 5)
    leave = a + 3 + 24
    bench.writes[leave] = (k.REG_ERROR, 1 << 5, 0xF)
    bench.writes[leave + 5] = (k.REG_CONTROL, 1 << 8, 0xF)
    bench.run_until(lambda: len(bench.m_cor) == 25)
    assert bench.m_cor[-1][0] == leave
    assert blk.error == 1 << 5
    assert blk.counters[k.TABLE_INVALID] == 1
    for _ in range(6):
        bench.step()
    assert blk.counters[k.TABLE_INVALID] == 0
    assert blk.control == 0
    bench.writes[bench.x] = (k.REG_ERROR, 1 << 5, 0xF)
    bench.step()
    assert blk.error == 0


def test_syndrome_queue_full_holds_s_syn():
    bench = Bench()
    for seq in range(k.SYN_QUEUE):
        send_syndrome(bench, seq, [1] + [0] * 11)
    assert bench.block.syn_in_use(bench.x) == k.SYN_QUEUE
    out = bench.step()
    assert out.s_syn_tready == 0
    # a bad copy: thirteen beats
    assert bench.block.counters[k.CNT_SYN_BAD] == 0


def test_cut_packets_are_counted_once_per_cycle():
    bench = Bench()
    blk = bench.block
    x = bench.x + 2
    for c in range(10):
        bench.cor_at[x + c] = (c, 0, 0x20)
    # a one-beat packet with a new number and tlast cuts the open one and is cut itself
    bench.cor_at[x + 10] = (0, 1, 0x21 | 1 << 16)
    for _ in range(15):
        bench.step()
    assert blk.counters[k.CNT_COR_CUT] == 1
    assert blk.error == 1 << k.ERR_COR_CUT
    assert blk.cor_in_use(bench.x) == 0


def test_stray_released_after_a_restarted_numbering():
    bench = Bench()
    blk = bench.block
    table = example_table()
    bench.load(tables.build_image(table))
    post = np.array(EXAMPLE_POST)
    export(bench, bench.x + 2, 0x6000, post, 4, 3)
    bench.run_until(lambda: blk.buffers[0].state == "complete")
    a = correction(bench, bench.x + 5, 1, [0] * 24, 1 | 1 << 16 | 1 << 18)
    bench.run_until(lambda: bench.x == a + 1)
    assert blk.buffers[0].state == "complete"
    bench.step()
    assert blk.buffers[0].state == "free" and blk.buffers[0].freed == a + 1
    assert blk.counters[k.CNT_EXPORT_FREED] == 1


def test_repeated_number_leaves_the_running_job_buffer():
    bench = Bench()
    blk = bench.block
    table = example_table()
    bench.load(tables.build_image(table))
    send_syndrome(bench, 9, [0b0001, 0b0010] + [0] * 10)
    first = bench.x + 40
    a = correction(bench, first, 9, [0] * 24, 9 | 1 << 16)
    export(bench, a + 190 - 215, 9, np.array(EXAMPLE_POST), 4, 3)
    # the same number again, converged, while the job runs
    repeat = correction(bench, a + 250, 9, [0] * 24, 9 | 1 << 16 | 1 << 18)
    export(bench, repeat + 30, 9 + 100, np.full(12, 255), 4, 3)
    bench.run_until(lambda: len(bench.m_cor) == 50)
    job = blk.finished[0]
    assert job.start == a + 191 and job.start < repeat < job.taken
    assert job.outcome == k.SOLVED and bench.valid_cycles[0] == a + 408
    assert blk.finished[1].outcome == k.PASSED
    # the later export took the other buffer and is left to rule (c)
    bench.run_until(lambda: bench.x == repeat + 30 + 217)
    assert blk.buffers[1].seq == 9 + 100 and blk.buffers[1].state == "complete"


def test_cut_packet_carries_its_number_up_to_the_cut():
    bench = Bench()
    blk = bench.block
    table = example_table()
    bench.load(tables.build_image(table))
    x = bench.x + 2
    export(bench, x, 0x41, np.array(EXAMPLE_POST), 4, 3)
    a = correction(bench, x + 5, 0x50, [0] * 24, 0x50 | 1 << 16 | 1 << 18)
    for c in range(4):
        bench.cor_at[a + 1 + c] = (0, 0, 0x41)
    cut = x + 300
    correction(bench, cut, 0x42, [0] * 24, 0x42 | 1 << 16 | 1 << 18)
    bench.run_until(lambda: bench.x == cut + 1)
    assert blk.buffers[0].state == "complete" and blk.counters[k.CNT_COR_CUT] == 1
    bench.step()
    assert blk.buffers[0].freed == cut + 1
    assert blk.counters[k.CNT_EXPORT_FREED] == 1
