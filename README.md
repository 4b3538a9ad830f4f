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
| Decoding core | Iteration scheduler, syndrome update path (set memories, 16 lanes of five stages, two request stages and a group acceptance cycle, syndrome queues with two ports) and window memory (delay line, flip map with two-port tail-merging queues, output merge, catch-up). In `acf_top`. The core with the syndrome generator matches the reference model in every cycle on every output in the `dec_core_*` tests, at error ratios up to 2e-3, with row bursts, W changes, loss of frame and soft reset. Directed corner tests cover a 6 to 2 change with uncorrectable blocks dropped at once, slot-0 flips during a catch-up, full queues and port limits, bursts in adjacent blocks and miscorrection into parity columns (`dec_core_shrink_fail_6-2`, `dec_core_catchup_6-4`, `dec_core_accept_w2`, `dec_core_burst_16_adjacent_w2`, `dec_core_miscorrect_w2`). A bound checker keeps its own copy of the window's blocks and asserts in every slot that the stored syndromes equal those of the corrected data. It and the other core checkers are bound in the decoding-core testbench and in every top-level test, where a further checker rebuilds the schedule from the generator writes and W and asserts that every slot issues and drains on time and that `m_client_tvalid` is high in exactly the cycles of the slot map |
| Receive output | Deframer (descrambler, overhead, channelization rules, loss of multiframe, 512-byte GCC FIFO) and client adapter, both for one or two row pairs a cycle, with directed tests of their own. End to end through the line, the aligner and the decoder, client words, tdest, tuser, GCC bytes and the counters match the model for W = 2 to 6, every channelization, error ratios up to 2e-3, row bursts of 16, 96 and 640 bits and changes of W, loss of frame and re-lock, GCC overflow with GCC_DROP, and the first delivered frame after each lock (`rx_clean_*`, `rx_ratio_*`, `rx_burst_*`, `rx_w_change_*`, `rx_relock_*`, `rx_gcc_e2e`, `rx_first_frame`). A marker across the word boundary at offset 1,279 and marker errors while locked are decoded end to end (`cn_marker_1279`, `cn_marker_errors`) |
| Line side and resets | PRBS31 and error insertion by ratio and by burst through line loopback with PRE_FEC, CORR_ONES and CORR_ZEROS against the model (`ln_err_*`, `ln_prbs_burst`), line and client loopback switched on and off with traffic on the other side, GCC at 256 bytes a frame in both directions with m_gcc backpressure and drops, and BDI and BEI read back from a far end (`gl_*`). rst_n, TX_SRST and RX_SRST alone, in mid-traffic with errors and a mode change under way, from random initial state, with every port watched in every cycle and an access on every port in the first cycle allowed after the reset (`ln_*_srst`, `ln_rst_n*`, `rs_*`) |
| Monitor and control | APB4 registers with shadow copies, transmit mode sequencer, counters, interrupts. Checked by a control-unit testbench and at the top level, where every counter is read at random times against the model, including reads in the cycle of an increment and saturation from a deposited value, and every interrupt with its mask and write-one-to-clear (`mn_*`). Both testbenches take the register offsets and fields from `sw/acf_regs.h`, and every top-level test compares the header with the registers first |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, frame and code format, scrambler, channelization, registers, resets |
| `doc/architecture.rst` | Microarchitecture, including the exact decoding schedule |
| `doc/design_review.rst` | Faults found in the plan, their fixes and the tests that cover them |
| `sw/acf_regs.h` | Register header for software |

## Running the checks

You need Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys, GNU
make, ccache and Python 3 with galois and NumPy. `.ci/run` installs ccache
and the Python packages and runs everything that CI runs.

| Command | What it does |
|---|---|
| `make test` | Builds every testbench with line, branch and covergroup coverage and runs the test list `dv/tests/tests.txt` with fixed seeds, assertions on and random initial state |
| `make coverage` | Merges the coverage of the last `make test` and checks 90% of the RTL's lines and branches, with the exclusions of `dv/coverage/exclusions.txt` (see `dv/coverage/README.md`). It also reports every cover property and covergroup bin with the tests that hit it |
| `make cover-points` | The same as `make coverage`, and fails on a cover property or bin that no test hit and no exclusion names. Outside CI for now |
| `make formal` | Proves with SymbiYosys that the syndrome queue, the client channel FIFO and the receive and transmit GCC buffers pass every entry once, in order, and within their depth, that a syndrome queue fed only in phases 8 to 47 of each slot is empty in phase 52 (unbounded), and that a flip-map bank applies every accepted and merged mask to its word exactly once, keeps its entries in order and within its depth, and gives its RAM port to the output read, the in-flight write and the head read in that order (k-induction of depth 2). Each property is also a concurrent assertion in simulation |
| `make formal-faults` | Plants the faults of `dv/formal/faults.tsv` (deliberate test bugs, each in a scratch copy) and checks that each proof fails on its fault. Outside CI |
| `make durations` | Writes the test times of the last `make test` to `dv/tests/durations.txt`, by which `make test` runs the longest tests first and the mutants the shortest catching test first |
| `make regress` | Runs the long tests of `dv/tests/regress.txt`, outside CI: lock from all 1,280 offsets at the top level and lock held at 1e-2 for 210 frames |
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | Applies the one-line faults of `dv/mutants/table.tsv` of the units in `dv/mutants/active_units.txt` to copies and runs each against its test |
| `make mutant-equiv` | Proves each mutant of `dv/mutants/waived.tsv` equivalent to the original RTL with a SymbiYosys miter. Outside CI, and it fails for M26 so far |
| `make vectors` | Regenerates the galois vectors in `dv/tests/cases/` |
| `make unit-synth UNIT=... UNIT_LIST=...` | Synthesizes one unit for ASAP7 at the slow corner and times it at 3.0 ns |
| `make synth` | Synthesizes every unit once for ASAP7 with the SRAM macros and times it on its own at 3.0 ns, then maps the top with the units as black boxes and times it over a model of each unit's port paths. It prints the table of units and the worst endpoint groups of the top, and fails if a timing log is missing or unparsed or a slack is negative. Outside CI |
| `make synth-flat` | Times the whole flat hierarchy at the top from the netlists of `make synth`. It needs about 20.5 GB. Outside CI |
| `make gls` | Gate-level checks of the unit netlists of `make synth`, outside CI. The whole netlist (5.6 million cells) does not fit in a simulator here, so each unit of `GLS_UNITS` is checked on its own. Icarus runs the unit netlist with the PDK's cell models from X, asserts and releases `rst_n` with random inputs, and checks that the outputs listed in `dv/scripts/run_gls.sh` are never X and that `pready`, the ready and valid outputs and `irq` are low in reset. Verilator then runs `rx_clean_w2` with that one unit's netlist in place of its RTL in the top, with cell models written from the Liberty files. `GLS_STEPS=x` runs the X checks only |
| `make pnr UNIT=...` | Places and routes one unit with the OpenROAD flow in `build/pnr/<unit>/`. Without `UNIT` it runs the Makefile's list of units and prints the layout table. Needs OpenROAD-flow-scripts in `$FLOW_HOME`. Outside CI |

The test command is `make test`.

## Results

Each figure names the make target that measured it. Timing figures are
before placement, at the slow corner with an ideal clock.

| Figure | Target | Measured | Target of the requirements |
|---|---|---|---|
| Receive latency at the ports, line word to client word | `make test` (`rx_clean_w*`, `rx_ratio_*`, `rx_burst_*`, `rx_w_change_*`) | 320 W + 58 to 320 W + 59 cycles for W = 2 to 6 (698 to 1,979), by the position of the word in the frame, the same with and without errors and bursts, through the transmitter and receiver at ratios up to 4e-3, and never above the highest W's figure across a change of W. The bound timing checker asserts the limit for every client word of every top-level test | at most W x 320 + 64, identical under any error pattern |
| Full line rate | `make test` (every top-level test, `acf_rx_timing_chk`) | every slot of every epoch issues its 40 cycles, is accepted 8 cycles later and drains by S_j + 52, and `m_client_tvalid` is high in exactly the cycles of the slot map, in every mode and across W changes and resets | every slot on time, no gap on m_client beyond the slot map |
| Window latency, generator write to window output | `make test` (`dec_core_clean_w*`) | 320 W + 46 cycles for every row pair, RTL and model | |
| Transmit latency L_TX, constant for every slot | `make test` (`tx_*`) | 10 cycles | at most 32, constant |
| Aligner lock, all 1,280 offsets | `make test` (`frame_aligner_offsets`) | second marker, at most 332 words after reset release | within 4 frames |
| Aligner hold at an input error ratio of 1e-2 | `make test` (`frame_aligner_noisy`) | 2,000 frames, 0 bad markers, 0 losses | holds lock |
| Aligner hold at 1e-2 at the top level | `make regress` (`cn_lock_hold_1e-2`) | 210 frames with 859,410 line errors, never out of frame, LOF_EVENTS 0 | holds lock |
| GCC at 256 bytes a frame with m_gcc backpressure | `make test` (`gl_gcc_full`) | 256 bytes in every transmit frame, 5,610 bytes received, 4,802 delivered in order and 808 dropped and counted in GCC_DROP, as the FIFO model gives | every byte delivered or counted |
| RTL line and branch coverage | `make coverage` after `make test` | 99.9% of 2,497 line points and 99.7% of 686 branch points, after 18 exclusions of constant-table functions and one arm that `acf_top` cannot reach | 90% |
| Decoder lane latency | `make test` (`dec_lane_*`) | 5 cycles | with the request stages and acceptance, fits the 13-cycle slot gap |
| W sequences 6-2, 6-2-6, 6-5-6, 4-2-3, 2-6-2 in the model | `make test` (`rx_model_wseq_*`) | the table of the architecture document, no row pair lost or repeated | no word lost or repeated |
| W changes 6-2, 2-6, 6-5-6, 4-2-3 and a random sequence end to end | `make test` (`rx_w_change_*`) | every client word delivered once, bit for bit equal to the model, catch-up at the specified rate | no word lost or repeated |

PRE_FEC as an estimate of the input error ratio, over 64 frames (26,214,400
line bits) through line loopback (`make test`, `ln_err_*`). PRE_FEC counts the
bits that the decoder corrected, so it follows the input ratio only while the
decoder corrects every frame. At 1e-2 the decoder is beyond its limit.

| Injected ratio | Injection | PRE_FEC | Estimate |
|---|---|---|---|
| 1e-5 | random channel errors | 256 | 9.77e-6 |
| 1e-4 | ERR_GAP 10,000 | 2,621 | 1.00e-4 |
| 1e-3 | ERR_GAP 1,000 | 26,214 | 1.00e-3 |
| 1e-2 | ERR_GAP 100 | 1,330 | 5.07e-5, not an estimate, 78 frames uncorrectable |

| Unit | Target | Instances | Cells | Flops | Macros | Worst slack at 3.0 ns (ps) |
|---|---|---|---|---|---|---|
| acf_ctl | `make synth` | 1 | 4,678 | 806 | 0 | 1,679 |
| acf_client_tx | `make synth` | 1 | 91,878 | 15,492 | 0 | 2,391 |
| acf_tx_framer | `make synth` | 1 | 32,344 | 7,902 | 0 | 2,146 |
| acf_stc_encoder | `make synth` | 1 | 314,998 | 48,950 | 0 | 2,238 |
| acf_line_stage | `make synth` | 1 | 63,272 | 5,999 | 0 | 1,246 |
| acf_frame_aligner | `make synth` | 1 | 196,403 | 9,160 | 0 | 1,694 |
| acf_syn_gen | `make synth` | 1 | 317,524 | 46,464 | 0 | 2,253 |
| acf_iter_sched | `make synth` | 1 | 525 | 71 | 0 | 2,178 |
| acf_set_mem | `make synth` | 7 | 164,685 | 23,040 | 0 | 2,400 |
| acf_lane_read_mux | `make synth` | 1 | 3,880 | 551 | 0 | 2,610 |
| acf_dec_lane, five stages | `make synth` | 16 | 19,946 | 377 | 0 | 1,672 |
| acf_accept_group | `make synth` | 1 | 229,885 | 6,134 | 0 | 1,942 |
| acf_accept_rank, without its port selections | `make synth` | 1 | about 161,000 | 20,257 | 0 | 1,507 |
| acf_accept_syn_mux | `make synth` | 256 | 1,144 | 0 | 0 | 2,703 |
| acf_accept_fm_mux | `make synth` | 160 | 457 | 0 | 0 | 2,720 |
| acf_accept, without its port selections | `make synth` | 1 | about 87,000 | 0 | 0 | 1,114 |
| acf_accept_word_mask | `make synth` | 40 | 1,431 | 0 | 0 | 2,717 |
| acf_accept_fm_port | `make synth` | 160 | 366 | 0 | 0 | 2,737 |
| acf_syn_queue | `make synth` | 128 | 751 | 155 | 0 | 2,552 |
| acf_gen_buffer | `make synth` | 1 | 29,797 | 5,376 | 0 | 2,445 |
| acf_set_write | `make synth` | 1 | 108,139 | 566 | 0 | 2,519 |
| acf_retire_scan | `make synth` | 1 | 6,031 | 16 | 0 | 839 |
| acf_block_table | `make synth` | 1 | 701 | 126 | 0 | 2,551 |
| acf_out_seq | `make synth` | 1 | 768 | 105 | 0 | 2,256 |
| acf_delay_line | `make synth` | 1 | 38,210 | 6,434 | 40 | 1,748 |
| acf_fm_bank, with its RAM macro | `make synth` | 80 | 10,707 | 1,467 | 1 | 2,228 |
| acf_flip_map, with its 80 banks | `make synth` | 1 | 932,371 | 120,012 | 80 | not timed |
| acf_out_merge | `make synth` | 1 | 71,792 | 17,463 | 0 | 1,483 |
| acf_rx_deframer | `make synth` | 1 | 63,467 | 13,697 | 0 | 1,955 |
| acf_client_rx | `make synth` | 1 | 80,042 | 5,077 | 0 | 2,095 |
| acf_top, own logic with the units above as black boxes | `make synth` | 1 | 4,159 | 614 | 0 | see below |
| acf_top over the unit models | `make synth` | 1 | not run yet | | | |

The rows of `acf_syn_gen`, `acf_out_merge`, `acf_accept_rank`, `acf_accept`
and `acf_flip_map` are from the previous run of `make synth`. The other rows
were measured again on this RTL. The top's own logic was mapped with the port
lists of the units, which equal those of their netlists for the 23 top-level
units mapped so far.

Each unit is synthesized once with the others as black boxes and timed on
its own with its ports at zero delay. The top is then timed with each unit
replaced by a model of its port paths: the cells from its inputs to its first
flops and from its last flops to its outputs, with the clock pins of those
flops and every other load of the nets they drive. Every path of the design
either runs between two flops of one unit, where the unit's own timing covers
it, or passes a unit port, where the top's timing covers it, so the two
together time every path. A unit with flops whose model would exceed 40,000
cells (`SYN_ILM_CELLS`) is replaced by a Liberty timing model from OpenSTA's
`write_timing_model` instead, because in the register files and the request
stages the logic between the ports and the flops is nearly the whole unit
(163,933 of 164,685 cells in `acf_set_mem`, all of `acf_accept_group`). The
asynchronous reset and set pins are not timed before placement, because the
reset nets are buffered only in layout. Every other check is timed. `make
synth` prints the table of units and the worst endpoints of the top grouped by
register, and fails if a timing log is missing or unparsed or a slack is
negative.

The ranking stage and the acceptance cycle route their queue
ports through small selection modules, which `make synth` maps once each. With
them the ranking stage has 526,994 cells and the acceptance cycle 202,521. The
slowest unit, the retire scan, starts at a scheduler flop and at the set
memories' nonzero flags. Timed with those registers in front of it
(`make unit-synth UNIT=acf_retire_scan_unit UNIT_LIST=syn/acf_retire_scan_unit.f`,
10,396 cells, 4,500 flops), it has 748 ps of slack, so its input is not
registered again. The flip map's own logic
outside its banks is 75,811 cells, 2,652 of them flops. It takes each column
of an output read from the banks of the row read and then rotates the five
columns into segments. These counts are the synthesis statistics of the
flip map and its bank, because the timing run of the rebuilt flip map did not
finish, so its slack is not given.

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

Gate-level X checks out of reset (`make gls` with `GLS_STEPS=x`), each unit's
netlist rebuilt by `make synth`'s rule from this RTL, 8 cycles in reset and 200
after release with random inputs. A scratch copy of the `acf_ctl` netlist with
every reset pin tied off fails the same check, with 1,109 errors.

| Unit | Cells | Outputs checked | X check |
|---|---|---|---|
| acf_ctl | 4,664 | `pready`, `pslverr`, `irq`, `prdata`, soft resets, mode, W, BDI | pass, `pready` high from the first edge after release |
| acf_iter_sched | 506 | every output | pass |
| acf_out_seq | 768 | every output | pass |
| acf_block_table | 701 | every output | pass |
| acf_retire_scan | 6,031 | every output | pass |
| acf_tx_framer | 32,344 | `s_gcc_tready` | pass |
| acf_client_rx | 80,042 | `m_client_tvalid` | pass |
| acf_rx_deframer | 63,467 | `m_gcc_tvalid` and the status and event outputs to the control unit | pass |

Closing flips, the slot-0 flips into the block that closes after slot 0, rank
first in the flip-map queues, and in slot 0 a forward word leaves one entry of
its queue free for them (architecture document, section Closing flips). The
model's residual bits, deferred lanes and deferred closing flips for three
frames per case, with the rule before and after (`make test`,
`rx_model_ratio_*`, `rx_model_squeeze_*`). The model checks in every run that
no closing flip within the conditions of that section is deferred.

| Test | Rule | W = 2 | W = 3 | W = 4 | W = 5 | W = 6 |
|---|---|---|---|---|---|---|
| `rx_model_ratio_1e-3` | before and after | 4 / 6 / 0 | 0 / 6 / 0 | 0 / 6 / 0 | 0 / 7 / 0 | 0 / 7 / 0 |
| `rx_model_ratio_2e-3` | before | 190 / 19 / 2 | 48 / 19 / 0 | 6 / 26 / 0 | 2 / 29 / 0 | 0 / 33 / 0 |
| `rx_model_ratio_2e-3` | after | 188 / 24 / 0 | 48 / 20 / 0 | 6 / 27 / 0 | 2 / 30 / 0 | 0 / 34 / 0 |
| `rx_model_ratio_4e-3` | before | 3,690 / 9 / 3 | 3,416 / 9 / 0 | 3,229 / 11 / 0 | 3,188 / 12 / 0 | 3,037 / 13 / 0 |
| `rx_model_ratio_4e-3` | after | 3,688 / 10 / 1 | 3,416 / 8 / 0 | 3,229 / 10 / 0 | 3,188 / 11 / 0 | 3,034 / 12 / 0 |
| `rx_model_squeeze_1e-3` | before | 224 / 146 / 103 | 4 / 133 / 0 | 0 / 120 / 0 | 2 / 153 / 0 | 0 / 203 / 0 |
| `rx_model_squeeze_1e-3` | after | 154 / 97 / 8 | 4 / 120 / 0 | 0 / 110 / 0 | 0 / 129 / 0 | 0 / 170 / 0 |
| `rx_model_squeeze_4e-3` | before | 4,728 / 3 / 1 | 4,635 / 2 / 0 | 4,615 / 5 / 0 | 4,570 / 6 / 0 | 4,489 / 7 / 0 |
| `rx_model_squeeze_4e-3` | after | 4,727 / 3 / 0 | 4,635 / 2 / 0 | 4,615 / 4 / 0 | 4,570 / 5 / 0 | 4,489 / 7 / 0 |

The figures before the rule come from a scratch copy of the model with the old
ranking and without the kept entry, run with the same stimulus. On that copy
`rx_model_squeeze_1e-3` fails, because 31 of its 103 deferred closing flips are
within the conditions. With the rule every deferred closing flip in these runs
is outside them, and the one left in `rx_model_ratio_4e-3` is a third closing
group in one backward syndrome queue. At W = 3 to 6 the clusters and trains are
corrected before slot 0 of the closing epoch, so no closing flip is at risk
there. At 4e-3 the rows of the forward trains mostly fail to decode, so the
1e-3 run is the one that loads the flip-map queues. At 1e-4 nothing is
deferred with either rule.

### Layout

Each unit is placed and routed on its own with the stock OpenROAD flow for
ASAP7. One flow configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/acf.sdc`) serve every unit, and the unit name and its parameters
are passed in by `make pnr`. The flow synthesizes the unit again from the RTL
with slang and the RAM macro defined, so its cell counts differ from those of
`make synth`. `dv/scripts/pnr_report.py` reads the flow's reports of each unit
into the table below and fails on a missing or unparsed report.

The clock is 3.0 ns. Every input has a maximum delay of 600 ps and a minimum
of 20 ps, and every output a maximum of 600 ps and a minimum of 0 ps, which
leaves 20% of the period to the neighbouring unit on each side. `rst_n` is
timed like the other inputs, because it leaves the top's reset synchronizer on
`clk`. Slack is taken after detailed routing with extracted parasitics, at the
slow corner (WC: SS, 0.63 V, 100 C) and at the fast corner (BC: FF, 0.77 V,
25 C). A unit is done when every net is routed, the router reports no DRC
violation, and setup and hold slack are not negative at both corners. Cells
include the tap, tie and buffer cells that the flow adds, but not the fill
cells. Slack is in ps.

| Unit | Size run | Cells | Area (um^2) | Macros | WC setup | WC hold | BC setup | BC hold | Nets routed / unrouted | DRC |
|---|---|---|---|---|---|---|---|---|---|---|
| acf_iter_sched | full | 971 | 102 | 0 | 1,238 | 6 | 1,553 | 10 | 869 / 0 | 0 |
| acf_syn_queue | full | 1,249 | 156 | 0 | 1,533 | 3 | 1,677 | 10 | 1,178 / 0 | 0 |
| acf_out_seq | full | 1,194 | 127 | 0 | 1,202 | 11 | 1,538 | 13 | 1,115 / 0 | 0 |
| acf_block_table | full | 1,213 | 134 | 0 | 1,294 | 8 | 1,571 | 11 | 1,103 / 0 | 0 |
| acf_ctl | full | 7,894 | 917 | 0 | 898 | 15 | 1,379 | 9 | 7,583 / 0 | 0 |
| acf_accept_fm_port | full | 969 | 77 | 0 | 1,346 | 20 | 1,575 | 20 | 1,136 / 0 | 0 |
| acf_accept_fm_mux | full | 1,069 | 92 | 0 | 1,424 | 84 | 1,630 | 52 | 1,490 / 0 | 0 |
| acf_accept_syn_mux | full | 3,786 | 315 | 0 | 1,217 | 132 | 1,515 | 75 | 5,074 / 0 | 0 |
| acf_accept_word_mask | full | 1,763 | 187 | 0 | 1,428 | 129 | 1,627 | 68 | 1,659 / 0 | 0 |
| acf_chan_track | full | 292 | 31 | 0 | 2,092 | 4 | 2,258 | 12 | 257 / 0 | 0 |
| acf_align_fsm | full | 1,219 | 130 | 0 | 1,612 | 13 | 2,037 | 15 | 1,249 / 0 | 0 |

Units whose pins need more die edge than their cells give are placed at a
lower core utilization, which the Makefile sets per unit (6% to 20% against
40% for the others). Every unit in the table is run whole, with the parameters
of its instances in the design. acf_chan_track and acf_align_fsm are
submodules of the receive deframer and the frame aligner.

The units that are in the list but not in the table did not get through.
The runs shared the 8 cores with other jobs at a load of 30 to 60, so each
stage took several times its usual time.

| Unit | Furthest stage | Reason |
|---|---|---|
| acf_dec_lane, TAG_W 6 | detailed routing | not finished in the time available |
| acf_retire_scan | global routing | not finished in the time available |
| acf_lane_read_mux | clock tree synthesis | the resizer stops at its buffer limit (RSZ-0060) after 2,473 hold buffers, with -210 ps of hold slack left at the reset pins of the flops. The die is spread to 7% for 4,372 pins, so the clock tree arrives well after `rst_n` with its 20 ps minimum input delay |
| acf_fm_bank | macro placement | `rtl_macro_placer` gave no result for its one macro after 86 minutes and was stopped |
| acf_gen_buffer, acf_tx_framer, acf_delay_line | none | not run in the time available |

The units above 40,000 cells in `make synth` have not been taken through the
flow. They have to be split into their submodules or reduced through a size
parameter. Of the submodules, acf_chan_track and acf_align_fsm are routed and
acf_gcc_rx_fifo did not finish in the time available.

| Unit | Cells in `make synth` | Way to a layout |
|---|---|---|
| acf_client_tx | 91,878 | `acf_chan_fifo` and `acf_tx_gearbox`, then the slot selection on its own |
| acf_line_stage | 63,272 | no submodule, needs a width parameter |
| acf_out_merge | 71,792 | no submodule, needs a width parameter |
| acf_rx_deframer | 63,467 | `acf_chan_track`, `acf_gcc_rx_fifo`, `acf_scrambler` (WORDS 2) |
| acf_client_rx | 80,042 | `acf_rx_gearbox` |
| acf_set_mem | 164,685 | no submodule, needs a bank-count parameter |
| acf_frame_aligner | 196,583 | `acf_marker_search` and `acf_align_fsm` |
| acf_syn_gen | 317,524 | `acf_syn_row` and `acf_syn_col_bank` |
| acf_stc_encoder | 314,998 | `acf_stc_col_bank` (COLUMNS 606 and 34) and `acf_stc_row_rem` |
| acf_accept_group | 229,494 | no submodule, needs a lane-count parameter |
| acf_accept_rank, acf_accept | about 161,000 and 87,000 without their selection modules | the selection modules are in the list, the rest needs a parameter |
| acf_flip_map | 1,653,336 | `acf_fm_bank` is in the list, the read-side selection needs a parameter |

## Known issues

| Issue | Reason |
|---|---|
| The whole test list has not passed in one run since the last changes of the reset release, the update path, the flip map and the acceptance | A run of `.ci/run` from a clean clone found every top-level test and the window-memory tests failing in their first cycles: a reset stage whose input was low from power-up and never fell showed a released reset until the first clock edge, and the bound checkers fired on the random initial state. Each stage's output is now the AND of its flop and its input. A second clean-clone run with that fix passed `make lint`, `make elab`, `make formal` and 158 tests of the list, with four failures: `apb_regs` and `rx_srst` started their read in the first cycle after `rst_n` one cycle early for the three-cycle release (fixed in the tests, both then passed in a `make test` run with `TESTS` and `COVERAGE=0`), `rx_bursts_w4` (below), and `rs_random_5`, whose random initial state left the receive client adapter checker's own flag set before any reset edge (the checker is now also disabled while its reset is low, and `rs_random_5` then passed). In that run `make mutants` killed 27 rows, M28 among them, and reported M29 and M53 as gone because the GCC FIFO's lines had moved by seven. Their line numbers are corrected, and `make mutants` with `MUTANTS='M29|M53'` then killed both. The run had not reached `make coverage` when this was written |
| `make gls` has run only its X checks, on eight units | On a loaded 8-core machine the top-level testbench took over 90 minutes to compile, so the Verilator run of `rx_clean_w2` with a unit netlist in the top was started for `acf_ctl` and stopped during elaboration, which had reported no error. The X checks of `acf_client_tx` and `acf_line_stage` were not run. The units with RAM macros (delay line, flip map) need a behavioural model of `fakeram7_256x256` first, because the PDK's model ORs write data into the word and returns X when not enabled. The largest units (encoder, aligner, syndrome generator, update path, flip map) are not in `GLS_UNITS` |
| `cn_lock_offsets_0-47` in `make test` and the four `cn_lock_offsets_*` ranges of `make regress` are still flagged known | They failed because the aligner counted a marker whose bits reached it in the last cycles of an RX_SRST. The interface specification now states that line words received in reset never count, and the aligner marks its two words and its search stages valid only after the release. `cn_lock_offsets_0-47` and `rx_lock_offsets` then passed at the top level (48 offsets, none locked on a marker sent before the release), but the flags are kept until a full run of `make test` and the four regress ranges confirm it. No directed test yet places the marker in the word before the release of `rst_n` and in the word of the release (review case RR-1) |
| `rx_bursts_w4` fails and is flagged known | The new test of row bursts of 16, 96 and 640 bits at W = 4 (seed 48) delivers GCC bytes that differ from the model from cycle 4,628 on (expected 0a, got d4, and the expected bytes appear six bytes early), while `rx_bursts_w3` and `rx_bursts_w5` pass. It was first run when this landed, with the top-level testbench of `make test` built with `COVERAGE=0`, and the cause, in the receive path or in the predictor of the GCC bytes, has not been found |
| Closing flips beyond the conditions of the architecture document, section Closing flips, are still lost (AR-6) | Three closing groups in one backward syndrome queue or one flip-map bank in one issue cycle, or closing groups that fill a queue, defer flips into a block that has closed by the retry. No rule within the present queues and schedule avoids that. `dec_core_accept_w2` keeps its three such cases (4, 4 and 2 bits stay wrong, in the RTL and the model alike), and `rx_model_ratio_4e-3` defers one closing flip at W = 2 |
| At W = 2 the specified schedule leaves 1 to 4 bits per three frames at 1e-3, and two row bursts in adjacent blocks leave their crossing bit | Measured on the model (`rx_model_ratio_1e-3`, row bursts) and at the RTL (`dec_core_burst_16_adjacent_w2`). The column half of each set gets one useful decode at W = 2 |
| The acceptance and the 208 queues miss the area aim of 500,000 cells | `make synth` gives about 1.91 million cells: the first request stage 229,494, the ranking stage 526,994, the acceptance cycle 202,521, the 128 syndrome queues 96,128 and the 80 flip-map banks 856,560. Two attempts were made: the pipelined acceptance, and a rebuilt flip-map bank (14,418 to about 10,600 cells, newest entry held apart from a ring of three). About 8,000 cells a bank is the floor under the specified rule, because every bank holds four 256-bit masks and forwards them to the output read. Reaching the aim needs a change of the rule, for example a queue depth of 2 (6,424 cells a bank) or no forwarding from queued entries (which would push the receive latency to about 320 W + 69). The flip map's own logic adds 75,811 cells outside this aim |
| `make synth` has not yet timed the top over the unit models | `make synth` no longer times the flat hierarchy, which took 20.5 GB, but the top over models of the units' port paths. Its first run had mapped 28 of the 30 units when this was written, the ranking stage and the acceptance cycle were still being mapped, and the flip map and the syndrome generator had not been timed, so `make synth` has not timed the top yet. Every unit timed so far meets 3.0 ns (table above). The top's timing script (`syn/top_sta.tcl`) was run by hand over the models of 21 units, with the ranking stage, the acceptance cycle, the set write and the flip map as empty black boxes (1.7 GB, 157 s). It found one failing path group, worst -477 ps into the first request stage, and the next endpoint had +52 ps. With the set write and the flip map added (23 unit models, 1,292,816 cells, 5.3 GB, 309 s) it gave -2,488 ps at 39,074 endpoints, the worst into the set memories' `mem_write` through the syndrome queues' commits and the set write. In both runs every failing endpoint was reached through one net: `sched_core_flush` leaves `acf_iter_sched` from one INVx1 that drives about 280 loads in the decoding core (1,590 ps), and 685 loads (2,945 ps) once the set write and the flip map are in, on paths that start at the RX_SRST flop of the control unit. Unit synthesis sizes each output for a single load, so this net stays unbuffered until layout. Registering the flush would move the decoding schedule by a cycle, so the RTL is unchanged. The last flat timing gave -119,305 ps from the reset synchronizer through one inverter with 27,167 loads to `pready`, and about -3,150 ps into the set memories' `word_nonzero_q` flags. Both are fixed in the RTL: `pready` comes from a flop of its own, the reset is released to each unit and to each subunit of the decoding core and the window memory through a stage of its own, and the own write-backs are held for one cycle, so every set-memory write comes from flops. The write side alone has 1,705 ps of slack (`make unit-synth UNIT=acf_set_write_unit UNIT_LIST=syn/acf_set_write_unit.f`, 285,087 cells) and the retire scan behind registers 748 ps (`acf_retire_scan_unit`). An extracted timing model takes one timing search per input bit, so for a wide unit it is the slowest step (24 minutes for the 1,682 inputs of `acf_accept_group` on the loaded machine, against 2 minutes for the 2,505 inputs of `acf_set_mem`). The flip map's stage still drives about 11,800 reset pins of its 80 banks. The deferred-lane count after the acceptance (about eight gate levels) is not measured |
| `make pnr` has routed only the small units | Nine units and two submodules are routed with no DRC violation and non-negative slack at both corners. acf_dec_lane and acf_retire_scan have not reached the end of routing yet, acf_lane_read_mux stops in clock tree synthesis on hold at its reset pins, acf_fm_bank stops in macro placement, and acf_gen_buffer, acf_tx_framer, acf_delay_line and every unit above 40,000 cells have not been run. The Layout part of the results gives each reason |
| Unhit cover points do not fail `make coverage` yet | Every case of the decoding-core test plan and every row of the design review has a cover property (see `dv/coverage/README.md`). `make coverage` reports each with the tests that hit it, and `make cover-points` fails on one that no test hit and no exclusion names. CI runs `make coverage` only, because the whole list has not yet been run against the points. On the unit tests and decoding-core tests alone 37 of 42 cover properties were hit. The new tests `rx_bursts_w3` to `rx_bursts_w5`, which fill the empty bins of the cross of W with burst length, have not passed a full run yet |
| The flip-map bank is proved on two mask bits of one watched word | The bank takes its sizes from the package, so the proof replaces its RAM by a model that stores mask bits 0 and 1 and reads the others as zero. The bank's data path treats every bit alike, so the two bits stand for all 256. The watched word is any of the 140 addresses |
| `make elab` does not flag an undriven `logic` variable | `read_slang` gives it a constant value. Verilator's lint reports it |
| M26 is waived as equivalent by reasoning, not by a proof | `dv/mutants/waived.tsv` gives the reason. Its miter (`make mutant-equiv`) passes the base case, but its induction step fails at an invariant that needs strengthening, see `dv/mutants/README.md`. M28 is no longer waived: it shows sof without valid at the client adapter's port, the client adapter checker now asserts that sof is low whenever valid is, and `make mutants` killed it with `tx_100g` |
| `.ci/run` has not been timed since its steps were reordered | The last timed run took 2,227 s (about 37 minutes) and about 189 CPU minutes on 8 cores, against the aim of half an hour, and about 100 minutes on 2 cores. Since then the unit tests run while the top-level testbench builds, the tests run longest first once `make durations` has written `dv/tests/durations.txt`, the mutants take the unmutated verdicts from the test run and use every core, and M39 is caught by the control unit's own tests. The runs made since shared the machine with other builds at a load average of 10 to 60, so their times are not figures of `.ci/run`. |
| The acceptance is not proved formally | A proof with two or three lanes and small queues needs the acceptance and its selection modules to take the lane and queue counts as parameters, or a small copy of the packages read only by the proof. Neither is built, so the acceptance is checked in simulation only, against the model in every cycle of the `dec_core_*` tests |
