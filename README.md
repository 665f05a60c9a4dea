# calamander-bp

calamander-bp is a real-time belief-propagation decoder for quasi-cyclic quantum LDPC codes,
written in synthesizable SystemVerilog. It decodes CSS codes of up to 1,536 qubits and 768
checks with flooding normalized min-sum, memory strengths and relay legs, moving 512 edge
messages per cycle, and it returns a correction within a hard deadline for every syndrome.

```
 s_axil ─► cbp_csr          s_cfg ─► cbp_bank_mgr (2 banks x 2 slots)
                                          │ tables
 s_syn ─► cbp_ingress ─► cbp_iter_ctrl ───┼──────────────────────────────┐
                              │           ▼                              ▼
                              │   cbp_vn_array ◄──► cbp_msg_store ◄──► cbp_cn_array
                              ▼           │ posteriors
                        cbp_relay_sel ◄───┘
                              ▼
                         cbp_egress ─► m_cor (corrections), m_post (posteriors)
```

## Features

- Codes of up to 12 x 24 circulant blocks, circulant size up to 64, 96 blocks, column weight 6.
- Two table banks of two slots (X and Z), loaded over a 64-bit configuration stream with
  integrity checks and CRC-32, swapped atomically while decoding.
- 6-bit messages, 9-bit saturating posteriors, normalization factor from a register.
- Memory strengths and up to eight relay legs (build option `RELAY`).
- Posterior export stream (build option `POSTERIOR_EXPORT`).
- Deadline controller: a correction leaves within `BUDGET` cycles (1,150 by default) of the
  last syndrome beat while the output is ready.

The specification is [doc/interface.rst](doc/interface.rst), the microarchitecture is
[doc/architecture.rst](doc/architecture.rst) and the design review is
[doc/design_review.rst](doc/design_review.rst). Open problems are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Layout

| folder | content |
| --- | --- |
| `rtl/` | design sources, `rtl/cbp.f` lists them, `rtl/cbp_chk.f` the bound checkers |
| `dv/` | Python reference model, case definitions, SystemVerilog testbenches |
| `doc/` | specification and design documents |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | register header `cbp_regs.h` |

## Running

The test command is:

```
make lint test elab mutants-ci
```

`make lint` runs Verilator and slang on the default and the minimal build, `make test` runs
the model's own tests, the unit testbenches and every top-level case on both builds,
`make elab` has Yosys read the whole design, and `make mutants-ci` runs the rows of the mutant
table (deliberate one-line faults on copies of the RTL, `dv/mutants/`) whose tests already
catch them. Verilator 5, slang, Yosys with read_slang, Python 3
with NumPy, galois and pytest are needed. `.ci/run` installs the Python packages and runs the
same command.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| top-level cases, unit testbenches and model tests | all pass | 37 passed, 0 failed (default and minimal build) | `make test` |
| median latency of converged decodes, maximum code (1,536 qubits), independent errors at 1 %, output ready held high | at most 350 cycles | 119 cycles over 60 decodes, RTL simulation (case `latency_max`) | `make test` |
| logical failures of the bit-exact model against the float64 model, 20,000 fixed-seed samples at 1 % | ratio at most 1.25 | 72 against 78, ratio 0.92 | `make accuracy` |
| last correction beat after the last syndrome beat, never-converging decodes with every beat stalled | at most 1,150 cycles | 1,120 cycles at most in `deadline_all_stall` (RTL simulation), the bound checked on every correction | `make test` |
| mutant table, 30 one-line faults on copies of the RTL | every fault caught or proved equivalent, at most two waived | 18 caught, 1 proved equivalent, 1 waived, 10 not caught yet | `make mutants` |
| clock on ASAP7 | 575 MHz | not measured yet | `make synth` |

The accuracy figure comes from the reference model, which the RTL matches bit for bit in every
top-level case. Open items are in [doc/known_issues.rst](doc/known_issues.rst).
