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
| `dv/` | Python reference model, case definitions, SystemVerilog testbenches, formal harnesses (`dv/formal`), coverage report (`dv/cov`), mutant table (`dv/mutants`), gate-level testbench (`dv/gate`) |
| `doc/` | specification, architecture, design review, test plan, formal notes, known issues |
| `syn/` | elaboration, synthesis and layout scripts, one flow config and one SDC |
| `sw/` | register header `cbp_regs.h` |

## Running

The test command is:

```
make COVERAGE=1 lint test elab coverage formal mutants
```

`make lint` runs Verilator and slang on the default and the minimal build. `make test` runs the
model's own tests, the unit testbenches and every top-level case on both builds, and with
`COVERAGE=1` it runs them from the coverage-instrumented build, so `make coverage` only has to
merge and report that run (without `COVERAGE=1`, `make coverage` runs the suite itself).
`make elab` has Yosys read the whole design. `make formal` runs the SymbiYosys proofs of
`doc/formal.rst`. `make mutants` runs every row of the mutant table (deliberate one-line faults
on copies of the RTL, `dv/mutants/`). `python3 dv/run_tests.py --cases <names>` runs selected
cases. Verilator 5, slang, Yosys with read_slang, SymbiYosys and eqy with yices and bitwuzla,
ccache, Python 3 with NumPy, galois and pytest are needed, and `.ci/run` installs what apt and
pip provide and runs the same command.

`make synth` (full block) and `make synth-unit UNIT=<unit>`, `make pnr` and `make gate` run the
OpenROAD flow on ASAP7 outside CI and are described in `syn/README.rst`.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| top-level cases, unit testbenches and model tests | all pass | 93 passed, 0 failed (model tests, two unit testbenches, every case on both builds) | `make test` |
| line and branch coverage of the shipped RTL, both builds | 90 % each, every cover point hit | lines 99.9 %, branches 99.7 %, 117 of 117 cover points hit | `make coverage` |
| SymbiYosys proofs (order and completeness, deadline decisions, step lengths, bank ownership) | all pass | 4 of 4 pass, the step proof bounded at 64 cycles | `make formal` |
| mutant table, 30 one-line faults on copies of the RTL | every fault caught or proved equivalent, at most two waived | 23 caught, 5 proved equivalent, 2 waived | `make mutants` |
| median latency of converged decodes, maximum code (1,536 qubits), independent errors at 1 %, output ready held high | at most 350 cycles | 119 cycles over 60 decodes, RTL simulation (case `latency_max`) | `make test` |
| logical failures of the bit-exact model against the float64 model, 20,000 fixed-seed samples at 1 % | ratio at most 1.25 | 72 against 78, ratio 0.92 | `make accuracy` |
| last correction beat after the last syndrome beat, never-converging decodes with every beat stalled | at most 1,150 cycles | 1,120 cycles at most in `deadline_all_stall` (RTL simulation), the bound checked on every correction | `make test` |
| clock on ASAP7, slow corner, before placement | 575 MHz | every unit synthesized on its own meets it (worst slack +154 ps, configuration loader); the whole block has not finished synthesis | `make synth-unit` |
| layout at 575 MHz, both corners | routed, no DRC, no negative slack | register file only: 2,834 cells, setup +542 ps (WC), hold +11.8 ps (WC), 0 unrouted, 0 DRC; other units not laid out | `make pnr` |
| gate-level check of the top level | passes one test from X | not run; the test passes on the 8-lane RTL (`make gate-rtl`) | `make gate` |

The accuracy figure comes from the reference model, which the RTL matches bit for bit in every
top-level case. Open items are in [doc/known_issues.rst](doc/known_issues.rst).
