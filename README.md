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
| Decoding core | Iteration scheduler, syndrome update path (set memories, 16 lanes of five stages, two request stages and a group acceptance cycle, syndrome queues with two ports) and window memory (delay line, flip map with two-port tail-merging queues, output merge, catch-up). In `acf_top`. The core with the syndrome generator matches the reference model in every cycle on every output in the `dec_core_*` tests, at error ratios up to 2e-3, with row bursts, W changes, loss of frame and soft reset. A bound checker keeps its own copy of the window's blocks and asserts in every slot that the stored syndromes equal those of the corrected data |
| Receive output | Deframer (descrambler, overhead, channelization rules, loss of multiframe, 512-byte GCC FIFO) and client adapter, both for one or two row pairs a cycle, with directed tests of their own. End to end through the line, the aligner and the decoder, client words, tdest, tuser, GCC bytes and the counters match the model for W = 2 to 6, every channelization, error ratios up to 2e-3, row bursts of 16, 96 and 640 bits and changes of W, loss of frame and re-lock, GCC overflow with GCC_DROP, and the first delivered frame after each lock (`rx_clean_*`, `rx_ratio_*`, `rx_burst_*`, `rx_w_change_*`, `rx_relock_*`, `rx_gcc_e2e`, `rx_first_frame`) |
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
| `make unit-synth UNIT=... UNIT_LIST=...` | Synthesizes one unit for ASAP7 at the slow corner and times it at 3.0 ns |
| `make synth` | Synthesizes every unit once for ASAP7 with the SRAM macros, then the top with the units as black boxes, and times it at 3.0 ns. Outside CI |

The test command is `make test`.

## Results

Each figure names the make target that measured it. Timing figures are
before placement, at the slow corner with an ideal clock.

| Figure | Target | Measured | Target of the requirements |
|---|---|---|---|
| Receive latency at the ports, line word to client word | `make test` (`rx_clean_w*`, `rx_ratio_*`, `rx_burst_*`, `rx_w_change_*`) | 320 W + 58 to 320 W + 59 cycles for W = 2 to 6 (698 to 1,979), by the position of the word in the frame, the same with and without errors and bursts, through the transmitter and receiver at ratios up to 4e-3, and never above the highest W's figure across a change of W | at most W x 320 + 64, identical under any error pattern |
| Window latency, generator write to window output | `make test` (`dec_core_clean_w*`) | 320 W + 46 cycles for every row pair, RTL and model | |
| Transmit latency L_TX, constant for every slot | `make test` (`tx_*`) | 10 cycles | at most 32, constant |
| Aligner lock, all 1,280 offsets | `make test` (`frame_aligner_offsets`) | second marker, at most 332 words after reset release | within 4 frames |
| Aligner hold at an input error ratio of 1e-2 | `make test` (`frame_aligner_noisy`) | 2,000 frames, 0 bad markers, 0 losses | holds lock |
| Decoder lane latency | `make test` (`dec_lane_*`) | 5 cycles | with the request stages and acceptance, fits the 13-cycle slot gap |
| W sequences 6-2, 6-2-6, 6-5-6, 4-2-3, 2-6-2 in the model | `make test` (`rx_model_wseq_*`) | the table of the architecture document, no row pair lost or repeated | no word lost or repeated |
| W changes 6-2, 2-6, 6-5-6, 4-2-3 and a random sequence end to end | `make test` (`rx_w_change_*`) | every client word delivered once, bit for bit equal to the model, catch-up at the specified rate | no word lost or repeated |

| Unit | Target | Instances | Cells | Flops | Macros | Worst slack at 3.0 ns (ps) |
|---|---|---|---|---|---|---|
| acf_ctl | `make synth` | 1 | 4,688 | 805 | 0 | 1,686 |
| acf_client_tx | `make synth` | 1 | 87,952 | 15,485 | 0 | 2,358 |
| acf_tx_framer | `make synth` | 1 | 31,956 | 7,902 | 0 | 2,288 |
| acf_stc_encoder | `make synth` | 1 | 315,455 | 48,914 | 0 | 2,276 |
| acf_line_stage | `make synth` | 1 | 62,135 | 5,940 | 0 | 1,346 |
| acf_frame_aligner | `make synth` | 1 | 194,274 | 9,159 | 0 | 1,724 |
| acf_syn_gen | `make synth` | 1 | 319,662 | 46,441 | 0 | 2,316 |
| acf_iter_sched | `make synth` | 1 | 509 | 71 | 0 | 2,196 |
| acf_set_mem | `make synth` | 7 | 164,723 | 23,040 | 0 | 2,402 |
| acf_lane_read_mux | `make synth` | 1 | 3,886 | 551 | 0 | 2,626 |
| acf_dec_lane, five stages | `make synth` | 16 | 19,597 | 377 | 0 | 1,693 |
| acf_accept_group | `make unit-synth` | 1 | 239,650 | 6,086 | 0 | 1,884 |
| acf_accept_rank, acf_accept | `make synth` | 1 each | not finished | | | |
| acf_syn_queue | `make synth` | 128 | 737 | 155 | 0 | 2,572 |
| acf_gen_buffer | `make synth` | 1 | 30,277 | 5,376 | 0 | 2,434 |
| acf_retire_scan | `make synth` | 1 | 6,070 | 15 | 0 | 850 |
| acf_block_table | `make synth` | 1 | 686 | 126 | 0 | 2,521 |
| acf_out_seq | `make synth` | 1 | 778 | 104 | 0 | 2,261 |
| acf_delay_line | `make synth` | 1 | 38,206 | 6,434 | 40 | 1,748 |
| acf_fm_bank, with its RAM macro | `make unit-synth` (`ACF_ASAP7_MACROS=1`) | 80 | 10,500 | 1,467 | 1 | 2,265 |
| acf_out_merge | `make synth` | 1 | 71,467 | 17,463 | 0 | 1,559 |
| acf_window_mem, as a hierarchy with its 80 banks (before the bank was rebuilt) | `make synth` | 1 | 2,052,817 | 144,071 | 120 | 1,474 |
| acf_rx_deframer | `make synth` | 1 | 63,192 | 13,696 | 0 | 1,956 |
| acf_client_rx | `make synth` | 1 | 79,273 | 5,077 | 0 | 2,119 |

Each unit is timed on its own with its ports at zero delay, so a path that
crosses units is not in these figures. The slowest unit, the retire scan,
starts at an input port that a scheduler flop drives, so its slack at the top
will be lower. The window memory's own logic outside the banks, mostly the
read-side selection of the flip map, is about 788,000 cells.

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
| Seven top-level tests fail and are flagged known: `rx_random_resets`, `ln_rx_srst`, `ln_rst_n`, `ln_rst_n_random_state`, `ln_err_1e-4`, `ln_err_1e-3` and `ln_prbs_burst` | BEI_ACC and IRQ_STATUS bit 8 are counted by the RTL when row pair 0 of a frame is output, also for a frame cut short later, which is what the interface specification now states, but the receive model still counts them when the frame finishes output (`rx_random_resets`, `ln_rst_n`, `ln_rst_n_random_state`, and the BEI part of `ln_rx_srst`). In `ln_rx_srst`, `s_client_tready` stays low through RX_SRST while the transmit path runs (seed 61, cycles 3663 to 3761), which looks like an RTL fault that is not yet found. In `ln_err_1e-3` and `ln_err_1e-4` the error groups start about one frame later than the specification's origin, so the ones and zeros split and PRE_FEC differ by one flip. In `ln_prbs_burst` `tx_line_data` leaves the PRBS31 reference at word 160 of the frame after three setting writes, and no flip appears before it. The line stage alone meets the specification in a unit check, so the settings path through the control unit is suspected |
| Design review cases SR-3, SR-4 and AR-6 have no RTL test | `doc/design_review.rst` marks each one |
| Lanes of slot 0 deferred into B_(a_m - 1) lose their flips (AR-6) | The block closes after slot 0, so later slots drop the retry. No model run has shown such a deferral |
| At W = 2 the specified schedule leaves 1 to 4 bits per three frames at 1e-3, and two row bursts in adjacent blocks leave their crossing bit | Measured on the model (`rx_model_ratio_1e-3`, row bursts). The column half of each set gets one useful decode at W = 2 |
| The acceptance and the 208 queues miss the area aim of 500,000 cells | Measured parts: the first request stage (`acf_accept_group`) 239,650 cells, the 128 syndrome queues 94,336 and the 80 flip-map banks 840,000, so at least 1.17 million before the ranking stage and the decision cycle. Two attempts were made: the pipelined acceptance, and a rebuilt flip-map bank (14,418 to 10,500 cells, newest entry held apart from a ring of three). About 8,000 cells a bank is the floor under the specified rule, because every bank holds four 256-bit masks and forwards them to the output read. Reaching the aim needs a change of the rule, for example a queue depth of 2 (6,424 cells a bank) or no forwarding from queued entries (which would push the receive latency to about 320 W + 69). The window memory's read-side selection adds about 788,000 cells outside this aim |
| `make synth` has not finished, so there is no top-level timing | The ranking stage (`acf_accept_rank`) ran in ABC for over an hour without finishing, and so did the whole acceptance wrapper (`syn/acf_accept_unit.sv`, three runs, the longest over 70 minutes), and the top-level run needs more than an hour and over 12 GB. Every unit that finished has positive slack on its own, the lowest 850 ps in the retire scan. Paths between units are not timed |
| Coverage, formal proofs and `make pnr` are not built | Not started |
| The update-path, scheduler and window-memory checkers are bound in the decoding-core testbench only | Binding them in the top-level testbench as well would lengthen its build, which is already the longest of the suite |
| `make elab` does not flag an undriven `logic` variable | `read_slang` gives it a constant value. Verilator's lint reports it |
| M26 and M28 are waived as equivalent by reasoning, not by eqy or mcy | `dv/mutants/waived.tsv` gives each reason |
| `.ci/run` takes about 45 minutes on 8 cores (2,692 s measured from a clean clone with an empty HOME, 125 tests passed, 7 known failures, 28 mutants killed and 2 waived), against the aim of half an hour | The single top-level testbench takes about 10 minutes to build, `make test` runs about 130 tests, and `make mutants` verilates a testbench for every row. On a machine with 2 cores the run may come close to the two-hour limit |
