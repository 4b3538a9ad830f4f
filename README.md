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

## What works

| Part | State |
|---|---|
| Transmit path | Client adapter (two-word FIFO per channel, slot mux for 1x400G, 2x200G and 4x100G, fill words and underrun counts, inactive-channel drops, flush at a channelization change), framer (marker, frame counter, mode ID with the in-band announcement, BDI, BEI, up to 256 GCC bytes a frame, scrambler), staircase encoder (two rows a cycle, no block storage, FEC bypass) and line stage (PRBS31, error insertion by gap and by burst, line loopback). Checked bit for bit at the top level against the reference model |
| Receive front end | Frame aligner (search at all 1,280 offsets, hunt, presync, sync and loss with programmable T, N_LOCK and N_LOSS), syndrome generator with the primer block, PRBS checker. Checked by unit testbenches and at the top level |
| Receive output | Deframer (descrambler, overhead, channelization rules, loss of multiframe, 512-byte GCC FIFO) and client adapter, both for one or two row pairs a cycle. The deframer has directed tests of its own; at the top level they carry only client loopback, see Known issues |
| Decoding core | Decoder lane checked against the galois vectors and the model. Iteration scheduler, syndrome update path and window memory are written and lint clean but not yet in the top level, see Known issues |
| Monitor and control | APB4 registers with shadow copies, transmit mode sequencer, counters, interrupts |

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

## Results

Each figure names the make target that measured it. Timing figures are
before placement, at the slow corner with an ideal clock.

| Figure | Target | Measured | Target of the requirements |
|---|---|---|---|
| Transmit latency L_TX, constant for every slot | `make test` (`tx_*`) | 10 cycles | at most 32, constant |
| Aligner lock, all 1,280 offsets | `make test` (`frame_aligner_offsets`) | second marker, at most 332 words after reset release | within 4 frames |
| Aligner hold at an input error ratio of 1e-2 | `make test` (`frame_aligner_noisy`) | 2,000 frames, 0 bad markers, 0 losses | holds lock |
| Decoder lane latency | `make test` (`dec_lane_*`) | 7 cycles | fits the 13-cycle slot gap |
| Window output latency in the model, generator write to output | `make test` (`rx_model_timing`) | 320 W + 46 cycles | with the front end, at most W x 320 + 64 |
| W sequences 6-2, 6-2-6, 6-5-6, 4-2-3, 2-6-2 in the model | `make test` (`rx_model_wseq_*`) | the table of the architecture document, no row pair lost or repeated | no word lost or repeated |

| Unit | Target | Cells | Flops | Worst slack at 3.0 ns (ps) |
|---|---|---|---|---|
| acf_ctl | `make unit-synth` | 4,645 | 811 | 1,656 |
| acf_tx_framer | `make unit-synth` | 32,338 | 7,901 | 2,312 |
| acf_line_stage | `make unit-synth` | 60,750 | 5,674 | 1,346 |
| acf_client_tx | `make unit-synth` | 87,889 | 15,485 | 2,389 |
| acf_stc_encoder | `make unit-synth` | 315,455 | 48,914 | 2,276 |
| acf_syn_gen | `make unit-synth` | 319,662 | 46,441 | 2,316 |
| acf_dec_lane | `make unit-synth` | 20,206 | 534 | 1,821 |

Residual errors in the model after decoding, three frames per case
(`make test`, `rx_model_ratio_*`):

| Input error ratio | W = 2 | W = 3 | W = 4 | W = 5 | W = 6 |
|---|---|---|---|---|---|
| 1e-4 | 0 | 0 | 0 | 0 | 0 |
| 1e-3 | 4 | 0 | 0 | 0 | 0 |
| 2e-3 | 190 | 48 | 6 | 2 | 0 |
| 4e-3 | 3,687 | 3,416 | 3,228 | 3,187 | 3,033 |

## Known issues

| Issue | Reason |
|---|---|
| The iteration scheduler, syndrome update path and window memory are not instantiated in `acf_top` and have no committed test | They were written this round and passed only throwaway smoke benches. Until they are in, the receive path produces no decoded frame, so `m_client` carries only client loopback, `m_gcc` stays empty, and the receive latency, end-to-end client and GCC tests, tuser and the corrected counts are not measured on the RTL |
| Design review cases DR-1, DR-2, DR-3, DR-5, SR-3, SR-4 and SR-5 have no RTL test yet | Their rules are in the architecture document and the model, and their tests need the decoding core at the top level. `doc/design_review.rst` marks each one |
| Receive register writes made while the receiver is in frame do not take effect at the top level | Receive shadows load at output frame starts, and no frame is output until the decoding core is in |
| The update path's single-cycle acceptance over 208 queues is expected to miss 3.0 ns, and its 128 syndrome queues come to about 1.35 million cells | Found by reasoning and a one-queue synthesis, not yet timed. A split after the lane decisions with forwarding of pending entries is the likely fix and changes the schedule in the architecture document |
| `acf_frame_aligner` has no synthesis figure | Its synthesis did not finish within 40 minutes on a loaded machine |
| At W = 2 the specified schedule leaves 1 to 4 bits per three frames at 1e-3, and two row bursts in adjacent blocks leave their crossing bit | Measured on the model (`rx_model_ratio_1e-3`, row bursts). The column half of each set gets one useful decode at W = 2 |
| Coverage, formal proofs, `make synth` of the full design and `make pnr` are not built | They join once every unit runs at the top level |
| Only the transmit units' mutants run in CI (`dv/mutants/active_units.txt`) | A first run of some of the others, before this landing, caught M25, M27 and M29 but left M30 and M31 (loss of multiframe in the deframer) alive, because no deframer test checks loss of multiframe. The aligner, decoder lane, control and deframer shares join once that test exists and their full run is seen. The receive client adapter's mutants need the decoding core at the top level |
| M26 and M28 are waived as equivalent by reasoning, not by eqy or mcy | `dv/mutants/waived.tsv` gives each reason |
| `.ci/run` takes about 15 minutes on 8 cores (14 min 43 s measured), against the aim of ten | Lint of the decoding core, elaboration and the compiles of the top-level and aligner testbenches take several minutes each |
