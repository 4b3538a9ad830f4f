# Arcata-FEC

Arcata-FEC is a 400 Gb/s optical-transport framer with an iterative
hard-decision staircase FEC, written in SystemVerilog for one clock at
333.33 MHz in ASAP7. It carries a 400 Gb/s client in a 426.67 Gb/s line with
5.61% FEC overhead. The code is a staircase code of 640 x 640-bit blocks built
from a shortened BCH(2047, 2014) component code over GF(2^11) with t = 3 and an
overall parity bit.

```
 s_client ─► client adapter TX ─► TX framer ─► staircase encoder ─► line stage ─► tx_line_data
 s_gcc ──────────────────────────────┘  ▲ BDI/BEI                  (PRBS, errors, loopback)
                                         │
 rx_line_data ─► line stage ─► frame aligner ─┬─► syndrome generator ─► decoding core
                                              │                         (16 lanes, update path,
                                              │                          iteration scheduler)
                                              └─► window memory ─► RX deframer ─► client adapter RX ─► m_client
                                                                        └──► m_gcc
 APB4 ◄──► monitor and control (registers, shadows, mode sequencer, counters) ──► irq
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, frame and code format, scrambler, channelization, registers, resets |
| `doc/architecture.rst` | Microarchitecture, including the exact decoding schedule |
| `doc/design_review.rst` | Faults found in the plan, their fixes and the tests that cover them |
| `sw/acf_regs.h` | Register header for software |

## Running the checks

You need Verilator 5.052, Yosys with `read_slang`, slang, GNU make and
Python 3 with galois and NumPy. `.ci/run` installs the Python packages and
runs everything that CI runs.

| Command | What it does |
|---|---|
| `make test` | Builds every testbench and runs the test list `dv/tests/tests.txt` with fixed seeds, assertions on and random initial state |
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | Applies the one-line faults of `dv/mutants/table.tsv` of the units in `dv/mutants/active_units.txt` to copies and runs each against its test |
| `make vectors` | Regenerates the galois vectors in `dv/tests/cases/` |

The test command is `make test`.
