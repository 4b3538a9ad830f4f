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
| Decoding core | Iteration scheduler, syndrome update path (set memories, 16 lanes of five stages, two request stages and a group acceptance cycle, syndrome queues with two ports) and window memory (delay line, flip map with two-port tail-merging queues, closing store, output merge, catch-up). In `acf_top`. The core with the syndrome generator matches the reference model in every cycle on every output in the `dec_core_*` tests, at error ratios up to 2e-3, with row bursts, W changes, loss of frame and soft reset. Directed corner tests cover a 6 to 2 change with uncorrectable blocks dropped at once, slot-0 flips during a catch-up, full queues and port limits, a full closing store, bursts in adjacent blocks and miscorrection into parity columns (`dec_core_shrink_fail_6-2`, `dec_core_catchup_6-4`, `dec_core_accept_w2`, `dec_core_store_full_w2`, `dec_core_burst_16_adjacent_w2`, `dec_core_miscorrect_w2`). A bound checker keeps its own copy of the window's blocks and asserts in every slot that the stored syndromes equal those of the corrected data. It and the other core checkers are bound in the decoding-core testbench and in every top-level test, where a further checker rebuilds the schedule from the generator writes and W and asserts that every slot issues and drains on time and that `m_client_tvalid` is high in exactly the cycles of the slot map |
| Receive output | Deframer (descrambler, overhead, channelization rules, loss of multiframe, 512-byte GCC FIFO) and client adapter, both for one or two row pairs a cycle, with directed tests of their own. End to end through the line, the aligner and the decoder, client words, tdest, tuser, GCC bytes and the counters match the model for W = 2 to 6, every channelization, error ratios up to 2e-3, row bursts of 16, 96 and 640 bits and changes of W, loss of frame and re-lock, GCC overflow with GCC_DROP, and the first delivered frame after each lock (`rx_clean_*`, `rx_ratio_*`, `rx_burst_*`, `rx_w_change_*`, `rx_relock_*`, `rx_gcc_e2e`, `rx_first_frame`). A marker across the word boundary at offset 1,279 and marker errors while locked are decoded end to end (`cn_marker_1279`, `cn_marker_errors`). Writes of the receive shadow registers around the frame boundary, the frames a PRE_FEC run counts and the frame from which a new FEC_BYPASS applies to the output and to MODE_MISMATCH are checked frame by frame (`rx_bound_*`) |
| Line side and resets | PRBS31 and error insertion by ratio and by burst through line loopback with PRE_FEC, CORR_ONES and CORR_ZEROS against the model (`ln_err_*`, `ln_prbs_burst`), line and client loopback switched on and off with traffic on the other side, GCC at 256 bytes a frame in both directions with m_gcc backpressure and drops, and BDI and BEI read back from a far end (`gl_*`). rst_n, TX_SRST and RX_SRST alone, in mid-traffic with errors and a mode change under way, from random initial state, with every port watched in every cycle and an access on every port in the first cycle allowed after the reset, and the error insertion restarting at each TX_SRST (`ln_*_srst`, `ln_rst_n*`, `rs_*`, `tx_srst_line`) |
| Monitor and control | APB4 registers with shadow copies, transmit mode sequencer, counters, interrupts. Checked by a control-unit testbench and at the top level, where every counter is read at random times against the model, including reads in the cycle of an increment and saturation from a deposited value, and every interrupt with its mask and write-one-to-clear (`mn_*`). Both testbenches take the register offsets and fields from `sw/acf_regs.h`, and every top-level test compares the header with the registers first |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, frame and code format, scrambler, channelization, registers, resets |
| `doc/architecture.rst` | Microarchitecture, including the exact decoding schedule |
| `doc/design_review.rst` | Faults found in the plan, their fixes and the tests that cover them |
| `sw/acf_regs.h` | Register header for software |

## Running the checks

You need Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys,
`verible-verilog-format`, GNU make, ccache and Python 3 with galois and NumPy.
`.ci/run` installs ccache and the Python packages and runs everything that CI
runs. The layout of `rtl/` is checked against the Verible build of June 2026
(commit timestamp 2026-06-09). Other Verible releases can wrap some lines
differently, so you must use that build for `make format` and `make lint`.

| Command | What it does |
|---|---|
| `make test` | Builds every testbench with line, branch and covergroup coverage and runs the test list `dv/tests/tests.txt` with fixed seeds, assertions on and random initial state |
| `make coverage` | Merges the coverage of the last `make test`, checks 90% of the RTL's lines and branches with the exclusions of `dv/coverage/exclusions.txt` (see `dv/coverage/README.md`), and fails on a cover property or covergroup bin that no test hit and no exclusion names. It reports every cover property and bin with the tests that hit it. Because the points are judged over the whole list, a run of part of the list fails on the points of the other tests |
| `make cover-points` | Another name for `make coverage` |
| `make formal` | Proves with SymbiYosys that the syndrome queue, the client channel FIFO and the receive and transmit GCC buffers pass every entry once, in order, and within their depth, that a syndrome queue fed only in phases 8 to 47 of each slot is empty in phase 52 (unbounded), and that a flip-map bank applies every accepted and merged mask to its word exactly once, keeps its entries in order and within its depth, and gives its RAM port to the output read, the in-flight write and the head read in that order (k-induction of depth 2). It also proves the two request stages and the acceptance cycle at 2 lanes, with copies of the packages written by `dv/formal/small_pkg.py`: a flip is accepted only if it is eligible, every accepted flip has exactly one entry in its syndrome queue and a deferred flip none, no other entry is offered and no queue is offered more than its room (k-induction of depth 1 with Bitwuzla, split at the two stage registers by invariants that are proved in jobs of their own, see `dv/formal/README.md`). Each property is also a concurrent assertion in simulation. The proofs listed in `dv/formal/open_jobs.txt` have not closed yet and are left out |
| `make formal-open` | Runs only the proofs of `dv/formal/open_jobs.txt`, which have not closed yet: the flip-map masks of the acceptance at 2 lanes (`acf_accept_masks`, every accepted flip sets exactly one mask bit in its flip-map queue, a deferred flip none, and no other bit is offered). Outside CI, and it fails until the proof closes |
| `make formal-faults` | Plants the faults of `dv/formal/faults.tsv` (deliberate test bugs, each in a scratch copy) and checks that each proof fails on its fault. Outside CI |
| `make durations` | Writes the CPU seconds of each test of the last `make test` to `dv/tests/durations.txt`. By these figures `make test` builds the unit testbenches whose tests take longest first and runs the longest tests first, and a mutant runs its unit tests before its top-level tests, the shortest first |
| `make regress` | Runs the long tests of `dv/tests/regress.txt`, outside CI: lock from all 1,280 offsets at the top level and lock held at 1e-2 for 210 frames |
| `make lint` | Verilator `-Wall` and slang on the whole design, then checks that every file of `rtl/` is laid out as `verible-verilog-format` lays it out with the options of `VERIBLE_FORMAT_FLAGS` in the Makefile. A file that does not parse, or a missing formatter, fails the check |
| `make format` | Formats every file of `rtl/` with those options and moves the lines of `dv/mutants/table.tsv`, `dv/formal/faults.tsv` and `dv/coverage/exclusions.txt` with the code. It writes nothing if a row cannot follow, for example a mutated line that the formatter splits, and names the row. `dv/` is not formatted, because the formatter takes the test files included into a class for files of their own |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | Applies the one-line faults of `dv/mutants/table.tsv` of the units in `dv/mutants/active_units.txt` to copies and runs each against its test |
| `make mutant-equiv` | Proves each mutant of `dv/mutants/waived.tsv` equivalent to the original RTL with a SymbiYosys miter. Outside CI, and it fails for M26 so far |
| `make vectors` | Regenerates the galois vectors in `dv/tests/cases/` |
| `make unit-synth UNIT=... UNIT_LIST=...` | Synthesizes one unit for ASAP7 at the slow corner and times it at 3.0 ns |
| `make synth` | Synthesizes every unit once for ASAP7 with the SRAM macros and times it on its own at 3.0 ns, then maps the top with the units as black boxes and times it over a model of each unit's port paths. It prints the table of units and the worst endpoint groups of the top, and fails if a timing log is missing or unparsed or a slack is negative. Outside CI |
| `make synth-flat` | Times the whole flat hierarchy at the top from the netlists of `make synth`. It needs about 20.5 GB. Outside CI |
| `make gls` | Gate-level checks of the unit netlists of `make synth`, outside CI. The whole netlist (5.6 million cells) does not fit in a simulator here. Icarus runs each netlist of `GLS_UNITS` on its own with the PDK's cell models from X, asserts and releases `rst_n` with random inputs, and checks that the outputs listed in `dv/scripts/run_gls.sh` are never X and that `pready`, the ready and valid outputs and `irq` are low in reset. Verilator then builds `tb_top` with the netlists of every unit of `GLS_TOP_UNITS` in place of their RTL at once, with cell models written from the Liberty files, and runs `rx_clean_w2`. The RAM macros are simulated with `dv/tb/gls/fakeram7_256x256.v`. `GLS_STEPS=x` runs the X checks only, and `GLS_STEPS=each` builds `tb_top` once for each unit of `GLS_TOP_UNITS` (or of `GLS_EACH_UNITS`) |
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
| Lock at the top level from all 1,280 offsets | `make regress` (`cn_lock_offsets_*`) | every offset locks after an RX_SRST release, seen on STATUS at most 327 cycles after the first marker received after the release and never before the aligner model is in sync (line words received in reset never count) | within 4 frames |
| Aligner hold at an input error ratio of 1e-2 | `make test` (`frame_aligner_noisy`) | 2,000 frames, 0 bad markers, 0 losses | holds lock |
| Aligner hold at 1e-2 at the top level | `make regress` (`cn_lock_hold_1e-2`) | 210 frames with 859,410 line errors, never out of frame, LOF_EVENTS 0 | holds lock |
| GCC at 256 bytes a frame with m_gcc backpressure | `make test` (`gl_gcc_full`) | 256 bytes in every transmit frame, 5,610 bytes received, 4,802 delivered in order and 808 dropped and counted in GCC_DROP, as the FIFO model gives | every byte delivered or counted |
| RTL line and branch coverage, cover points | `make coverage` after `make test` | 99.9% of 2,665 line points and 99.7% of 708 branch points, after 18 exclusions of constant-table functions and one arm that `acf_top` cannot reach. All 44 cover properties and every covergroup bin hit, with no exclusion of a cover point | 90%, and the test plan's cover points |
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
| acf_ctl | `make synth` | 1 | 4,726 | 832 | 0 | 1,695 |
| acf_client_tx | `make synth` | 1 | 91,878 | 15,492 | 0 | 2,391 |
| acf_tx_framer | `make synth` | 1 | 32,344 | 7,902 | 0 | 2,146 |
| acf_stc_encoder | `make synth` | 1 | 314,998 | 48,950 | 0 | 2,238 |
| acf_line_stage | `make synth` | 1 | 62,790 | 5,999 | 0 | 1,253 |
| acf_frame_aligner | `make synth` | 1 | 196,403 | 9,160 | 0 | 1,694 |
| acf_syn_gen | `make synth` | 1 | 317,524 | 46,464 | 0 | 2,253 |
| acf_iter_sched | `make synth` | 1 | 525 | 71 | 0 | 2,178 |
| acf_set_mem | `make synth` | 7 | 164,685 | 23,040 | 0 | 2,400 |
| acf_lane_read_mux | `make synth` | 1 | 3,880 | 551 | 0 | 2,610 |
| acf_dec_lane, five stages | `make synth` | 16 | 19,946 | 377 | 0 | 1,672 |
| acf_accept_group | `make synth` | 1 | 229,885 | 6,134 | 0 | 1,942 |
| acf_accept_rank, with its port selections | `make synth` | 1 | 550,724 | 21,327 | 0 | 402 |
| acf_accept_syn_mux | `make synth` | 256 | 1,144 | 0 | 0 | 2,703 |
| acf_accept_fm_mux | `make synth` | 160 | 457 | 0 | 0 | 2,720 |
| acf_accept, with its port selections | `make synth` | 1 | 205,396 | 0 | 0 | 1,063 |
| acf_accept_word_mask | `make synth` | 40 | 1,431 | 0 | 0 | 2,717 |
| acf_accept_fm_port | `make synth` | 160 | 366 | 0 | 0 | 2,737 |
| acf_syn_queue | `make synth` | 128 | 751 | 155 | 0 | 2,552 |
| acf_gen_buffer | `make synth` | 1 | 29,797 | 5,376 | 0 | 2,445 |
| acf_set_write | `make synth` | 1 | 108,139 | 566 | 0 | 2,519 |
| acf_retire_scan | `make synth` | 1 | 6,299 | 16 | 0 | 885 |
| acf_block_table | `make synth` | 1 | 701 | 126 | 0 | 2,551 |
| acf_out_seq | `make synth` | 1 | 768 | 105 | 0 | 2,256 |
| acf_delay_line | `make synth` | 1 | 38,210 | 6,434 | 40 | 1,748 |
| acf_fm_bank, with its RAM macro | `make synth` | 80 | 10,707 | 1,467 | 1 | 2,228 |
| acf_flip_map, with its 80 banks | `make synth` | 1 | 932,371 | 120,012 | 80 | 1,621 |
| acf_close_store | `make synth` | 1 | still in its mapping | | | |
| acf_out_merge | `make synth` | 1 | 74,351 | 17,463 | 0 | 1,490 |
| acf_rx_deframer | `make synth` | 1 | 63,502 | 13,697 | 0 | 1,929 |
| acf_client_rx | `make synth` | 1 | 80,042 | 5,077 | 0 | 2,095 |
| acf_top, own logic with the units above as black boxes | `make synth` | 1 | not mapped in this run | | | |
| acf_top over the unit models | `make synth` | 1 | not timed in this run | | | |
| Every instance of the units above except the closing store | `make synth` | 1 | 4,913,312 | 518,906 | 120 | 402, the units on their own |

Every row is from one run of `make synth` on the RTL with the closing store,
except the rows of the control unit, the line stage and the deframer, which
were mapped and timed again by the same unit rules of `make synth` after their
latest RTL changes (the PRE_FEC counter, the TX_SRST restart and the mode
mismatch check). The rows of the ranking stage and the first request stage
predate a rewrite of two index expressions that gives the same values. The main run asked ABC to buffer
the fanout of the unit inputs and flop outputs as well (`buffer -p`), which
gives the same netlists as the standard script (the control unit, the flip map
and its bank are the same byte for byte), so the unit mapping is back to the
standard script. The cells of the ranking stage, the acceptance cycle and the
flip map include their selection modules and banks, and their own logic is
184,740, 89,596 and 75,811 cells. The last row adds up every instance of the
units that the top instantiates, without the closing store, whose mapping had
not finished, and without the top's own logic. Its slack is the worst of the
units' own timings, because that run had not reached the top (see Known
issues).

The units that hold black boxes (the ranking stage, the acceptance cycle, the
flip map and the top) now also buffer every net that reaches ten or more box
inputs (`syn/box_buffers.py`). ABC never sees a net that runs from a port or a
box output straight to box inputs, so such a net stayed on one gate. The rows
above for these units are from the mapping before this change. With it, the
flip map has 933,467 cells with its banks (76,907 of its own) and 1,617 ps of
slack, and its flush input drives one buffer instead of 400 pins of its banks.
The acceptance cycle has 206,785 cells and 1,013 ps of slack (`make synth`'s
rules for these two units, run on their own). The ranking stage and the top
have not been mapped with it yet.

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
flip map is the exception (`SYN_ILM_UNITS`), because its 42,633 input bits
would take hours of timing searches. It keeps a logic model of 846,611 cells.
The asynchronous reset and set pins are not timed before placement, because the
reset nets are buffered only in layout. Every other check is timed. `make
synth` prints the table of units and the worst endpoints of the top grouped by
register, and fails if a timing log is missing or unparsed or a slack is
negative.

The ranking stage and the acceptance cycle route their queue ports through
small selection modules, which `make synth` maps once each. The slowest unit
is now the ranking stage, with 402 ps from the flip bits of the first request
stage (`group_rank_flip_q1`) to the ranks of the closing store
(`rank_accept_cs_q2`). It had 1,632 ps of slack before the closing store was
added. The retire scan starts at a scheduler flop and at the set memories'
nonzero flags and has 885 ps of slack. Timed with those registers in front of
it (`make unit-synth UNIT=acf_retire_scan_unit UNIT_LIST=syn/acf_retire_scan_unit.f`,
10,396 cells, 4,500 flops), it had 748 ps before the closing store, so its
input is not registered again. The flip map's own logic outside its banks is
75,811 cells, 2,652 of them flops. It takes each column of an output read from
the banks of the row read and then rotates the five columns into segments.
Timed flat with its 80 banks, it has 1,621 ps of slack (473 s and 4.0 GB).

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

Gate-level checks (`make gls`), with every netlist rebuilt by `make synth`'s
unit rule from this RTL. The X check runs 8 cycles in reset and 200 after
release with random inputs. A scratch copy of the `acf_ctl` netlist with every
reset pin tied off fails the same check, with 1,109 errors. The top-level run
builds `tb_top` with the netlists of the units marked below in place of their
RTL at once (142,508 cell instances, 96,128 of them in the 128 syndrome
queues), and `rx_clean_w2` compares every client word with the model, as in
the RTL runs. With the eight netlists, `rx_clean_w2` (seed 21) passed, with
240 checks passed, 0 failed and 5,268 client word cycles checked, in 78 s after
a build of 2,744 s at a load average of about 33. The transmit framer, both
client adapters, the deframer and the line stage were then each swapped into
`tb_top` alone (`GLS_STEPS=each`), and `rx_clean_w2` (seed 21) passed with each,
240 checks passed, 0 failed and 5,268 client word cycles checked every time,
after builds of 636 to 915 s. The X checks in the table ran on the netlists of
the main run, before the latest changes to the line stage and the deframer.

| Unit | Cells | Outputs checked | X check | In `tb_top` |
|---|---|---|---|---|
| acf_ctl | 4,678 | `pready`, `pslverr`, `irq`, `prdata`, soft resets, mode, W, BDI | pass, `pready` high from the first edge after release | yes |
| acf_iter_sched | 525 | every output but `sched_upd_forming` | pass | yes |
| acf_out_seq | 768 | `seq_start`, `seq_read_q` | pass | yes |
| acf_block_table | 701 | `table_due`, `table_waited` | pass | yes |
| acf_retire_scan | 6,031 | `upd_window_scan` | pass | yes |
| acf_lane_read_mux | 3,880 | `lane_in_valid_q1`, `lane_in_issue_q1` | pass | yes |
| acf_syn_queue | 751 | `queue_occ` | pass | yes, all 128 |
| acf_gen_buffer | 29,797 | `gen_bank_count` | pass | yes |
| acf_tx_framer | 32,344 | `s_gcc_tready` | pass | alone, passed |
| acf_client_tx | 91,878 | `s_client_tready`, `client_ctl_underrun`, `client_ctl_drop_count`, `client_ctl_frame_end` | pass | alone, passed |
| acf_line_stage | 63,272 | `line_ctl_prbs_err` | pass | alone, passed with the netlist of the present RTL (62,790 cells) |
| acf_rx_deframer | 63,467 | `m_gcc_tvalid` and the status and event outputs to the control unit | pass | alone, passed with the netlist of the present RTL (63,502 cells) |
| acf_client_rx | 80,042 | `m_client_tvalid` | pass | alone, passed |
| acf_fm_bank | 10,706 and one RAM macro | `bank_state`, `bank_inflight`, `bank_ram_en`, `bank_ram_we` | pass | no |
| acf_delay_line | 38,170 and 40 RAM macros | `delay_buffer_valid`, `delay_buffer_load` | pass | no |

The RAM model replaces the word on a write and holds `rd_out` while `ce_in` is
low. The PDK's own model ORs the write data into the old word and drives X when
not enabled. The X check of `acf_fm_bank` also passes with the PDK's model
(its timing block removed, which Icarus cannot parse), because none of the
checked outputs depends on the read data.

Closing flips, the slot-0 flips into the block that closes after slot 0, rank
first in the flip-map queues, and in slot 0 a forward word leaves one entry of
its queue free for them. A closing flip that the queues still cannot take is
kept in the closing store of 16 entries and applied by the output merge
(architecture document, section Closing flips). The table gives the model's
residual bits, deferred lanes and lost closing flips for three frames per
case, before the queue rule, with the queue rule alone and with the closing
store (`make test`, `rx_model_ratio_*`, `rx_model_squeeze_*`). A lost closing
flip was called a deferred closing flip before the store. The model checks in
every run that a closing flip is lost only in an issue cycle whose closing
flips and held store entries exceed 16, and the squeeze tests fail on any lost
closing flip.

| Test | Rule | W = 2 | W = 3 | W = 4 | W = 5 | W = 6 |
|---|---|---|---|---|---|---|
| `rx_model_ratio_1e-3` | all three | 4 / 6 / 0 | 0 / 6 / 0 | 0 / 6 / 0 | 0 / 7 / 0 | 0 / 7 / 0 |
| `rx_model_ratio_2e-3` | before | 190 / 19 / 2 | 48 / 19 / 0 | 6 / 26 / 0 | 2 / 29 / 0 | 0 / 33 / 0 |
| `rx_model_ratio_2e-3` | queue rule and store | 188 / 24 / 0 | 48 / 20 / 0 | 6 / 27 / 0 | 2 / 30 / 0 | 0 / 34 / 0 |
| `rx_model_ratio_4e-3` | before | 3,690 / 9 / 3 | 3,416 / 9 / 0 | 3,229 / 11 / 0 | 3,188 / 12 / 0 | 3,037 / 13 / 0 |
| `rx_model_ratio_4e-3` | queue rule | 3,688 / 10 / 1 | 3,416 / 8 / 0 | 3,229 / 10 / 0 | 3,188 / 11 / 0 | 3,034 / 12 / 0 |
| `rx_model_ratio_4e-3` | store | 3,687 / 9 / 0 | 3,416 / 8 / 0 | 3,229 / 10 / 0 | 3,188 / 11 / 0 | 3,034 / 12 / 0 |
| `rx_model_squeeze_1e-3` | before | 224 / 146 / 103 | 4 / 133 / 0 | 0 / 120 / 0 | 2 / 153 / 0 | 0 / 203 / 0 |
| `rx_model_squeeze_1e-3` | queue rule | 154 / 97 / 8 | 4 / 120 / 0 | 0 / 110 / 0 | 0 / 129 / 0 | 0 / 170 / 0 |
| `rx_model_squeeze_1e-3` | store | 146 / 89 / 0 | 4 / 120 / 0 | 0 / 110 / 0 | 0 / 129 / 0 | 0 / 170 / 0 |
| `rx_model_squeeze_4e-3` | before | 4,728 / 3 / 1 | 4,635 / 2 / 0 | 4,615 / 5 / 0 | 4,570 / 6 / 0 | 4,489 / 7 / 0 |
| `rx_model_squeeze_4e-3` | queue rule and store | 4,727 / 3 / 0 | 4,635 / 2 / 0 | 4,615 / 4 / 0 | 4,570 / 5 / 0 | 4,489 / 7 / 0 |
| `rx_model_squeeze_rows4_4e-3` | store | 4,837 / 2 / 0 | 4,701 / 9 / 0 | 4,719 / 13 / 0 | 4,654 / 12 / 0 | 4,681 / 19 / 0 |

The figures before the queue rule come from a scratch copy of the model with
the old ranking and without the kept entry, run with the same stimulus. The
store keeps 1 closing flip at W = 2 in `rx_model_ratio_4e-3`, 8 in
`rx_model_squeeze_1e-3` and 5 in `rx_model_squeeze_rows4_4e-3`, whose clusters
put four stalled rows of one backward queue into one issue cycle, and it never
holds more than 4 entries in these runs. At W = 3 to 6 the clusters and trains
are corrected before slot 0 of the closing epoch, so no closing flip is at risk
there. At 4e-3 the rows of the forward trains mostly fail to decode, so the
1e-3 run is the one that loads the flip-map queues. At 1e-4 nothing is
deferred with any rule. A stored flip leaves its crossing syndrome as it was,
and the retire scan counts every row that holds one, so such a row marks its
frame although the bit is corrected.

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
timed like the other inputs, because it leaves a reset stage on `clk`. The port
delays are counted from the clock at one flop of the unit (`-reference_pin`),
not from the clock port, because every input leaves a flop of a neighbouring
unit and every output enters one, and those flops hang on the same balanced
clock tree. Counted from the port, the unit's own clock insertion delay appears
as a hold violation at every input register and reset pin. After clock tree
synthesis that gave -320 ps of hold slack at the input registers of
acf_lane_read_mux and -269 ps at those of acf_fm_bank, and the resizer
stopped at its buffer limit (RSZ-0060) in both. Before clock tree synthesis
both references give the same timing. The units of the table down to
acf_align_fsm were routed with the delays counted from the clock port and
have not been run again. Slack is taken after detailed routing with extracted parasitics, at the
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

The units that are in the list but not in the table did not get through
`make pnr UNIT=<unit>`. The runs shared the 8 cores with other jobs at a load
of 15 to 60, so each stage took several times its usual time, and at most two
layouts ran at once within 8 GB. Slack after global routing is the worst of
both corners with parasitics estimated from the global routes. Memory is the
peak of the detailed router's process.

| Unit | Furthest stage | Reason |
|---|---|---|
| acf_lane_read_mux | detailed routing | stopped twice in the first iteration of the detailed router, at 10% with no violation when the time ran out, and after a restart from global routing at 30% with 560 violations (6 GB) after about 40 minutes, to leave memory to a run of `.ci/run`. With the port delays counted from a flop of the unit, clock tree synthesis repairs hold with 1,025 buffers, and after global routing the unit has 13,372 cells, 1,354 ps of setup slack and 18 ps of hold slack |
| acf_fm_bank | detailed routing | stopped twice in the first iteration of the detailed router, at 10% when the time ran out, and after a restart from global routing at 20% after about 40 minutes, both times with no violation. Its macro is placed at the lower left corner of the core by `syn/pnr/macro_edge.tcl`, mirrored so that its pins face the cells. After global routing the unit has 16,647 cells and one macro, 871 ps of setup slack and 22 ps of hold slack |
| acf_dec_lane, TAG_W 6 | detailed routing | run twice at 40% utilization. In the second run the unit had 25,092 cells, 355 ps of setup slack and 27 ps of hold slack after global routing, which used 28% of the routing resources with no overflow. The detailed router then had 3,812 violations at 30% of its first iteration and 11,331 at 80% and 90%, and it was stopped there after 53 minutes at 7.3 GB to keep both layouts within 8 GB. The unit is dense at detailed routing, so the Makefile now places it at 25%, which has not been run yet |
| acf_retire_scan | detailed routing | second run. The closing store gave the unit 640 more inputs, 5,154 pins in all, and at 9% the pin placer found only 4,836 positions for them (PPL-0024). The Makefile now places it at 6%. There the flow maps it to 10,804 cells, and after global routing it has 18,276 cells, 2 ps of setup slack and 9 ps of hold slack, with no overflow. The detailed router reached 30% of its first iteration with 1,049 violations after 4 minutes, but at 10.0 GB, so it was stopped to get back within 8 GB |
| acf_gen_buffer | detailed routing | first run, at 40%. Global routing took 42 minutes, most of it in pin access, and after it the unit had 33,829 cells, 780 ps of setup slack and 12 ps of hold slack, with no overflow. The detailed router spent 26 minutes in its own pin access and was stopped at the start of its first iteration (3.3 GB), because the lane's router beside it had grown to 5.1 GB |
| acf_tx_framer | global routing | first run, at 40%. The flow maps it to 33,010 cells, and after clock tree synthesis it has 36,294 cells, 1,357 ps of setup slack and 19 ps of hold slack. It was stopped in the pin access of global routing after 10 minutes, when the time ran out |
| acf_delay_line | global placement | first run, at 40%, with its 40 RAM macros placed by the flow's macro placer in 3 minutes (40,630 cells, core of 292,300 um^2). It was stopped in the second timing-driven pass of global placement after 7 minutes, when the time ran out. The placer's routing estimate then had 13% of its tiles overflowed |

The units above 40,000 cells in `make synth` have not been taken through the
flow. They have to be split into their submodules or reduced through a size
parameter. Of the submodules, acf_chan_track and acf_align_fsm are routed and
acf_gcc_rx_fifo did not finish in the time available. The encoder's parity
column bank (`acf_stc_col_bank` with COLUMNS 34, 2,381 flops by its RTL) is
the smallest of the submodules that have not been run, so it can go next with
`PNR_PARAMS_acf_stc_col_bank := COLUMNS 34`. Its information bank (COLUMNS
606) holds about 41,000 flops.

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
| `make gls` has not run the largest units at gate level | `rx_clean_w2` passed with the eight netlists of `GLS_TOP_UNITS` in `tb_top` at once, and with each of the transmit framer, both client adapters, the deframer and the line stage alone in `tb_top` (`GLS_STEPS=each`). With those thirteen together (473,511 cell instances), Verilator had not finished elaborating `tb_top` after 54 minutes, and it turns `acf_line_stage` alone into 47 MB of C++. The RAM units are checked for X only. The largest units (encoder, aligner, syndrome generator, set memories, decoder lanes, acceptance, flip map) are not in `GLS_UNITS`, so no gate-level run covers them |
| Multi-step top-level tests draw the `m_gcc` ready rate of each step without regard to the GCC bytes of earlier steps still in flight | `rx_bursts_w4` overflowed the 512-byte receive GCC FIFO this way, because its "no overflow" constraint looked only at the step's own GCC input. That test now keeps the sink fast enough for every earlier step, but the channelization-order steps of `tb_top_rx_tests.svh` and the random steps of `tb_top_e2e_tests.svh` still redraw the rates step by step. They pass with their present seeds, and another seed could drop bytes that the predictor does not expect. Moving the rule into the scenario class would change the draws of every top-level test, so it waits for a full rerun. `rx_steps_4x100g` sends GCC bytes in its second and last step only, so no byte of an earlier step is in flight when a rate is drawn |
| Closing flips that the closing store cannot take are still lost (AR-6, CS-4) | A closing flip is lost when it is refused by the queues and its closing rank reaches the free entries of the 16-entry closing store, and the rank counts accepted closing flips too (architecture document, section Closing flips). `dec_core_store_full_w2` makes such a pattern and loses 12 flips in 6 deferred lanes, as planned. In `make test` no other run loses a closing flip: `dec_core_accept_w2` stores its 10 closing flips and corrects every bit (4, 4 and 2 bits stayed wrong with the queue rule alone), and the store takes 1 flip in `rx_model_ratio_4e-3`, 8 in `rx_model_squeeze_1e-3` and 5 in `rx_model_squeeze_rows4_4e-3` at W = 2. A row that holds a stored flip is always counted as uncorrectable and marks its frame, and no test stores a miscorrection yet. The store's area and timing are not measured. `make synth` maps it as a unit now, and its mapping was still in ABC after 80 minutes on the loaded machine, with 176,628 generic cells before mapping, 136,573 of them multiplexers from the flip placement by bit index, and the run was stopped after about 100 minutes. A rewrite of the flip placement as an XOR of bit-index matches cuts the multiplexers to 18,963 in the generic netlist, but it has not been mapped or tested. Every top-level test of `make test` passed with the store in the last clean-clone `.ci/run` |
| At W = 2 the specified schedule leaves 1 to 4 bits per three frames at 1e-3, and two row bursts in adjacent blocks leave their crossing bit | Measured on the model (`rx_model_ratio_1e-3`, row bursts) and at the RTL (`dec_core_burst_16_adjacent_w2`). The column half of each set gets one useful decode at W = 2 |
| The acceptance and the 208 queues miss the area aim of 500,000 cells | `make synth` gives about 1.91 million cells: the first request stage 229,494, the ranking stage 526,994, the acceptance cycle 202,521, the 128 syndrome queues 96,128 and the 80 flip-map banks 856,560. Two attempts were made: the pipelined acceptance, and a rebuilt flip-map bank (14,418 to about 10,600 cells, newest entry held apart from a ring of three). About 8,000 cells a bank is the floor under the specified rule, because every bank holds four 256-bit masks and forwards them to the output read. Reaching the aim needs a change of the rule, for example a queue depth of 2 (6,424 cells a bank) or no forwarding from queued entries (which would push the receive latency to about 320 W + 69). The flip map's own logic adds 75,811 cells outside this aim |
| `make synth` has not timed the top over the unit models, a miss after two attempts | Two runs of `make synth` have been made toward a timed top, and neither reached it, so the top timing is listed as a miss. Its best figure is the hand timing of the earlier run over 23 unit models, -2,488 ps, all of it through the one unbuffered flush net described below. The last run of `make synth` mapped 30 of the 31 units and timed each of them on its own at 3.0 ns. Every one meets it, the ranking stage with the least slack (402 ps). Mapping took from 3 s (the syndrome queue) to 65 minutes (the ranking stage) on the loaded machine, and the closing store was still in its ABC mapping after 80 minutes. The largest unit timing, the flip map flat with its banks, took 473 s and 4.0 GB. The run then wrote the unit models and had made 22 of the 26 when this was written, 6 of them extracted timing models (37 minutes for the 1,682 inputs of `acf_accept_group`). An extracted timing model takes one timing search per input bit, so the wide units are the slowest step. The run went on to an extracted model of the flip map (846,611 cells on its port paths, 42,633 input bits), which at the rate of `acf_accept_group` would take many hours, so `make synth` now keeps the flip map as a logic model, and that has not been run. The ranking stage (6,350 input bits), the acceptance cycle and the closing store were still to come. The top has therefore not been mapped or timed, and its worst slack and worst endpoint groups are not measured. The earlier top timing by hand over 23 unit models failed at -2,488 ps, with every failing endpoint reached through `sched_core_flush`, which leaves `acf_iter_sched` from one INVx1. The standard ABC script already buffers the unit inputs and flop outputs, and `buffer -p` changes no netlist, so neither reaches this net. In the netlists of the last run the INVx1 still drives 256 pins of the 128 syndrome queues, 400 pins of the 80 flip-map banks through the flip map's flush input and about 25 further pins directly, about 460 fF against the cell's limit of 46 fF, because ABC does not see a net that runs from one box to other boxes. The box-input buffering described with the synthesis table puts these pins behind buffer trees, and the top has not been timed with it. Registering the flush would move the decoding schedule by a cycle, so the RTL is unchanged. The last flat timing gave -119,305 ps from the reset synchronizer to `pready` and about -3,150 ps into the set memories' `word_nonzero_q` flags. Both are fixed in the RTL (`pready` comes from a flop of its own, the reset is released to each unit and to each subunit of the decoding core and the window memory through a stage of its own, and the own write-backs are held for one cycle), and in the control unit's netlist `pready` now leaves its own flop through one inverter, but neither path has been timed at the top. The write side alone has 1,705 ps of slack (`make unit-synth UNIT=acf_set_write_unit UNIT_LIST=syn/acf_set_write_unit.f`, 285,087 cells, before the closing store). The asynchronous reset and set pins are not timed before placement, because the reset nets are buffered only in layout, and the flip map's stage still drives about 11,800 reset pins of its 80 banks. The deferred-lane count after the acceptance (about eight gate levels) is not measured |
| `make pnr` has routed only the small units, a miss after two attempts at four units | Nine units and two submodules are routed with no DRC violation and non-negative slack at both corners (`make pnr`), all with the port delays counted from the clock port. With the delays counted from the clock at a flop of the unit, no unit has finished detailed routing yet. acf_lane_read_mux and acf_fm_bank were stopped twice in the first iteration of the detailed router (30% with 560 violations at 6 GB, and 20% with none). acf_dec_lane, in its second run at 40%, was stopped at 90% of its first iteration with 11,331 violations at 7.3 GB, so the Makefile now places it at 25%, which has not been run. acf_gen_buffer, in its first run, was stopped at the start of its first iteration (3.3 GB) to keep both layouts within 8 GB. acf_retire_scan, now at 6% for its 5,154 pins, reached 30% of its first iteration with 1,049 violations, where its router was stopped at 10.0 GB. acf_tx_framer reached global routing and acf_delay_line global placement in their first runs before the time ran out. No unit above 40,000 cells has been run. acf_lane_read_mux, acf_fm_bank, acf_dec_lane and acf_retire_scan have had two attempts each and are listed as misses with the figures above. Detailed routing of these dense or pin-bound units needs more memory and time than the shared machine gave (6 to 10 GB and over 50 minutes for one iteration). The Layout part of the results gives the figures of each unit |
| The flip-map bank is proved on two mask bits of one watched word | The bank takes its sizes from the package, so the proof replaces its RAM by a model that stores mask bits 0 and 1 and reads the others as zero. The bank's data path treats every bit alike, so the two bits stand for all 256. The watched word is any of the 140 addresses |
| `make elab` does not flag an undriven `logic` variable | `read_slang` gives it a constant value. Verilator's lint reports it |
| M26 is waived as equivalent by reasoning, not by a proof | `dv/mutants/waived.tsv` gives the reason. Its miter (`make mutant-equiv`) now asserts in every cycle that both copies hold the same error offset and positions and that the offset is at most 65,535, which by hand makes the step inductive at depth 1, and it assumes that a transmit stream starts at word 0 or in TX_SRST after a reset (see `dv/mutants/README.md`). The base case passes, but the induction step had not finished after 30 minutes of Yices on the shared machine, so `make mutant-equiv` still fails. M28 is no longer waived: it shows sof without valid at the client adapter's port, the client adapter checker now asserts that sof is low whenever valid is, and `make mutants` killed it with `tx_100g` |
| The restart of the line PRBS generator at TX_SRST is not checked by a test | The line stage now holds the PRBS generator and the error insertion in their start state while TX_SRST is set, as the interface specification says, so both restart at word 0 of frame 0 after the release. Before, both went on from their state before the reset. `tx_srst_line` checks the error insertion across two soft resets against the model. The generator's restart is not checked, because the transmit scoreboard finds frame 0 of each epoch by its marker, which the generator's output replaces |
| The specification gives no latency from a port event to each counter or interrupt bit | Except for PRBS_ERR, the interface specification does not say in which cycle a counter or an interrupt bit follows the event that sets it. The top-level testbench fits one delay per counter and checks every read against the model with it, instead of predicting the delay, so a change of a counter's latency would pass as long as it stays constant. Found in the reading of the interface specification |
| What a PRE_FEC run does when the output stops after its last frame is not specified | If loss of frame or RX_SRST comes after the 64th frame of a run is output but before the next frame's boundary publishes it, the RTL drops the run, as before the alignment of the runs. The specification does not say so, and no test places a loss of frame there |
| W and CLIENT_LOOPBACK are not swept around the receive frame boundary | `rx_bound_shadow` writes RX_CFG.FEC_BYPASS and LINE_CFG.PRBS_CHK_EN in every cycle from four before to two after the boundary. W takes effect only at the next epoch start, and a sweep of CLIENT_LOOPBACK needs its own model of `m_client`, so neither is swept |
| One register-access helper of the receive tests does not log its CTRL write | `write_then_read` of the receive tests drives a CTRL write and a read in the next access on the APB pins itself. Unlike `ctrl_write_read` of the line tests, it neither records the write in the testbench's APB log nor checks `pready` and `pslverr` of the write, so the two were not folded into one task. Whether any check that reads the APB log misses such a write has not been examined |
| `.ci/run` takes 86 minutes on 2 cores | A clean-clone `.ci/run` with an empty HOME on the 8-core machine passed every check in 1,462 s (24 minutes): lint 230 s, elab 368 s, formal 163 s (9 proofs), test 1,410 s (177 tests), mutants 925 s (29 rows, all killed) and coverage 7 s, with 9,114 s of CPU in the steps (test 6,491 s, mutants 2,066 s, elab 274 s, lint 152 s, formal 124 s). Two layouts were still running beside it in its first quarter of an hour. `make test` now shares the cores between testbench builds and tests: a test takes a slot only once its testbench is built, the unit testbenches are built beside `tb_top` in the order of the time of their tests, and the top-level tests start as soon as `tb_top` is built (488 s, 1,081 s of CPU, from an empty compiler cache). A mutant row runs its unit tests first and builds a testbench only when its next test needs it. Every build, test, mutant row and CI step reports its CPU seconds (`build/test/logs/cpu.txt`, `build/mutants/cpu.txt` and the step lines of `.ci/run`), and `dv/tests/durations.txt` holds the CPU seconds of that run. On 2 cores (`taskset -c 0,1`, so `nproc` gives 2, clean clone, empty HOME, with gate-level builds pinned to the other six cores for its first half hour) the same `.ci/run` passed every check in 5,132 s (86 minutes), with 10,175 s of CPU in its steps: lint 543 s, elab 728 s, formal 384 s, test 5,100 s (the `tb_top` build 1,577 s), mutants 3,519 s and coverage 6 s. That is inside the two-hour limit with about a quarter to spare, and it grows with every test that is added. `make elab` alone needs about 7 GB |
| The flip-map mask proof of the acceptance has not closed | `make formal` proves the two request stages and the syndrome side of the acceptance at 2 lanes (`acf_accept_stage_one`, `acf_accept_stage_two` and `acf_accept`, see `dv/formal/README.md`). The mask job `acf_accept_masks`, k-induction of depth 1 with Bitwuzla, had not closed after 1350 s on the shared machine (955 s of process time) and is kept in `dv/formal/open_jobs.txt`, so `make formal-open` fails on it. Its planted fault F7 is caught by a bounded run of depth 5. The checker `acf_accept_chk` holds the same properties as concurrent assertions and is bound in every `dec_core_*` test, where they held in all 21 tests. This was the second attempt at closing the acceptance proofs, so the mask job is listed as a miss. `make formal-faults` was run on the four acceptance faults only (F7 to F10, each caught), not over the whole table |
