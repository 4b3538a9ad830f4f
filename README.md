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
| Decoding core | Iteration scheduler, syndrome update path (set memories, 16 lanes of five stages, two request stages and a group acceptance cycle, syndrome queues with two ports) and window memory (delay line, flip map with two-port tail-merging queues, output merge, catch-up). In `acf_top`. The core with the syndrome generator matches the reference model in every cycle on every output in the `dec_core_*` tests, at error ratios up to 2e-3, with row bursts, W changes, loss of frame and soft reset |
| Receive output | Deframer (descrambler, overhead, channelization rules, loss of multiframe, 512-byte GCC FIFO) and client adapter, both for one or two row pairs a cycle, with directed tests of their own. End to end through the line, the aligner and the decoder, client words, tdest, tuser, GCC bytes and the counters match the model for W = 2 to 6, every channelization, error ratios up to 2e-3, row bursts of 16, 96 and 640 bits and a change of W from 6 to 2 (`rx_clean_*`, `rx_ratio_*`, `rx_burst_*`, `rx_w_change_6_2`). Re-lock and GCC overflow do not match yet, see Known issues |
| Monitor and control | APB4 registers with shadow copies, transmit mode sequencer, counters, interrupts. Checked by a control-unit testbench that reads its offsets and fields from `sw/acf_regs.h` |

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
| Receive latency at the ports, line word to client word | `make test` (`rx_clean_w*`, `rx_ratio_*`, `rx_burst_*`) | 320 W + 58 to 320 W + 59 cycles for W = 2 to 6 (698 to 1,979), by the position of the word in the frame, the same with and without errors and bursts | at most W x 320 + 64, identical under any error pattern |
| Window latency, generator write to window output | `make test` (`dec_core_clean_w*`) | 320 W + 46 cycles for every row pair, RTL and model | |
| Transmit latency L_TX, constant for every slot | `make test` (`tx_*`) | 10 cycles | at most 32, constant |
| Aligner lock, all 1,280 offsets | `make test` (`frame_aligner_offsets`) | second marker, at most 332 words after reset release | within 4 frames |
| Aligner hold at an input error ratio of 1e-2 | `make test` (`frame_aligner_noisy`) | 2,000 frames, 0 bad markers, 0 losses | holds lock |
| Decoder lane latency | `make test` (`dec_lane_*`) | 5 cycles | with the request stages and acceptance, fits the 13-cycle slot gap |
| W sequences 6-2, 6-2-6, 6-5-6, 4-2-3, 2-6-2 in the model | `make test` (`rx_model_wseq_*`) | the table of the architecture document, no row pair lost or repeated | no word lost or repeated |

| Unit | Target | Cells | Flops | Worst slack at 3.0 ns (ps) |
|---|---|---|---|---|
| acf_ctl | `make unit-synth` | 4,645 | 811 | 1,656 |
| acf_tx_framer | `make unit-synth` | 32,338 | 7,901 | 2,312 |
| acf_line_stage | `make unit-synth` | 60,750 | 5,674 | 1,346 |
| acf_client_tx | `make unit-synth` | 87,889 | 15,485 | 2,389 |
| acf_stc_encoder | `make unit-synth` | 315,455 | 48,914 | 2,276 |
| acf_syn_gen | `make unit-synth` | 319,662 | 46,441 | 2,316 |
| acf_frame_aligner | `make unit-synth` | 194,274 | 9,159 | 1,724 |
| acf_dec_lane, five stages | `make unit-synth` | 19,571 | 387 | 1,680 |
| acf_fm_bank, one of 80, with its RAM macro (`ACF_ASAP7_MACROS=1`) | `make unit-synth` | 14,418 | 1,467 | 2,199 |

The lane had 20,206 cells, 534 flops and 1,821 ps of slack with seven
stages. Its slowest stage now holds the inverse table and two
multiplications.

Decoding in the model after the acceptance was pipelined, three frames per
case, residual bits and deferred lanes before and after (`make test`,
`rx_model_ratio_*`). Row bursts of 16, 96 and 640 bits, a 16-row column burst
and an error at every 1,280th line bit are corrected completely with no
deferred lane at every W (`rx_model_burst_*`, `rx_model_column_16`,
`rx_model_period_1280`).

| Input error ratio | W = 2 | W = 3 | W = 4 | W = 5 | W = 6 |
|---|---|---|---|---|---|
| 1e-4, old and new | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 |
| 1e-3, old | 4 / 0 | 0 / 0 | 0 / 0 | 0 / 0 | 0 / 0 |
| 1e-3, new | 4 / 6 | 0 / 6 | 0 / 6 | 0 / 7 | 0 / 7 |
| 2e-3, old | 190 / 3 | 48 / 2 | 6 / 2 | 2 / 2 | 0 / 2 |
| 2e-3, new | 190 / 19 | 48 / 19 | 6 / 26 | 2 / 29 | 0 / 33 |
| 4e-3, old | 3,687 / 0 | 3,416 / 0 | 3,228 / 0 | 3,187 / 0 | 3,033 / 0 |
| 4e-3, new | 3,690 / 9 | 3,416 / 9 | 3,229 / 11 | 3,188 / 12 | 3,037 / 13 |

Nearly every new deferral comes from the limit of two groups per syndrome
queue and cycle.

## Known issues

| Issue | Reason |
|---|---|
| Four end-to-end tests through the decoder fail and are flagged known: `rx_relock_1e-3`, `rx_relock_2e-3`, `rx_gcc_e2e` and `rx_ratio_1e-3_w3` | At a loss of frame and re-lock the RTL gives one client word more and four fewer than the model around the re-lock, and RX_FRAMES reads one more. In `rx_gcc_e2e` the GCC bytes lost to the full 512-byte FIFO (997) disagree with GCC_DROP (768). In `rx_ratio_1e-3_w3` the RTL matches the model in every word, but one word leaves with a residual error that the model also leaves, and the testbench's check that every client word was sent does not allow for that. Which side is wrong against the specification is not decided for the first two |
| Design review cases DR-2 (directed W = 2 case against the model), DR-6 in receive bypass, SR-3, SR-4, AR-6 and the top-level form of DR-4 have no passing RTL test | `doc/design_review.rst` marks each one. DR-1 and DR-5 pass at the top level (`rx_burst_*`, `rx_w_change_6_2`), and DR-3 and DR-4 at the core level (`dec_core_*`) |
| The acceptance and syndrome queues have no synthesis figure, and the flip-map queues miss the area aim | Yosys did not finish the acceptance wrapper (`syn/acf_accept_unit.sv`) within 64 minutes on a loaded machine, and a second run was still in progress after 45 minutes at this landing, so its timing at 3.0 ns and its cells are not measured; about 47,000 flops are estimated. One flip-map bank with its queue is 14,418 cells, so the 80 come to about 1.15 million cells against an aim of 500,000 for acceptance and queues together, before the read-side selection of the flip map. Keeping the queue masks in a narrower form is the next step |
| The first invariant (stored syndromes equal those of the corrected data) is checked in the reference model only, not by a bound assertion on the RTL | The RTL's outputs match the model in every cycle in `dec_core_*`, which checks it there, but a checker that recomputes the syndromes of the RTL's corrected blocks is not written |
| Lanes of slot 0 deferred into B_(a_m - 1) lose their flips (AR-6) | The block closes after slot 0, so later slots drop the retry. No model run has shown such a deferral |
| At W = 2 the specified schedule leaves 1 to 4 bits per three frames at 1e-3, and two row bursts in adjacent blocks leave their crossing bit | Measured on the model (`rx_model_ratio_1e-3`, row bursts). The column half of each set gets one useful decode at W = 2 |
| Coverage, formal proofs, `make synth` of the full design and `make pnr` are not built | Not started |
| Only the transmit units' mutants run in CI (`dv/mutants/active_units.txt`), and the table holds 29 rows | The aligner, control and deframer rows were run once outside CI (`make mutants` with those units listed). M25, M27, M29, M30, M35, M36, M39 and M41 were caught, M31 survived, and M42, M49, M53 and M55 were not run before this landing, so the three units stay out of CI. M31 sets the reset value of the deframer's reference-lost flag to 0, which the flag's own out-of-frame branch overwrites in the first cycle after reset, so it looks equivalent, but both waivers are used and no eqy proof exists yet. The lane's rows wait for a run against the five-stage lane. M45 left the table because its line was rewritten to fix N_LOCK, and no replacement row has been drawn, because `dv/scripts/mutants.sh draw` only draws a new table |
| M26 and M28 are waived as equivalent by reasoning, not by eqy or mcy | `dv/mutants/waived.tsv` gives each reason |
| `.ci/run` takes about 17 minutes on 8 cores (994 s measured from a clean clone with an empty HOME, with one other job sharing the machine), against the aim of ten | `make elab` of the design with the decoding core takes about 12 minutes and 7 GB, and every transmit mutant now rebuilds the top-level testbench with the decoding core in it |
