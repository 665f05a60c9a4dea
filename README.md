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
make lint test elab
```

`make lint` runs Verilator and slang on the default and the minimal build, `make test` runs
the model's own tests, the unit testbenches and every top-level case on both builds, and
`make elab` has Yosys read the whole design. Verilator 5, slang, Yosys with read_slang, Python 3
with NumPy, galois and pytest are needed. `.ci/run` installs the Python packages and runs the
same command.

## Measured results

No figure has been measured yet.
