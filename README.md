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

## Features

- Line side of one 1,280-bit word every cycle, with any bit offset on receive.
  The frame aligner searches all 1,280 offsets every cycle, tolerates up to 8
  bit errors in the marker and runs hunt, presync, sync and loss states with
  programmable thresholds.
- Client side of one 1,280-bit AXI4-Stream with `tdest`, as 1x400G, 2x200G or
  4x100G. A change of channelization is announced in band and both ends switch
  on the same frame.
- Staircase encoder of two rows a cycle that stores no block, and a decoder of
  16 component decoders a cycle over a window of W = 2 to 6 blocks, chosen at
  run time, with the passes of each W finished in every block time.
- Syndrome update path with merging conflict queues, a pipelined acceptance and
  a closing store, and a window memory of a delay line and a flip map in
  ASAP7 RAM macros.
- Overhead with frame counter, mode ID, BDI, BEI and a byte-wide general
  communication channel in each direction.
- FEC bypass, line PRBS31 generator and checker, error insertion by ratio or
  burst, line and client loopback.
- APB4 registers with shadow copies that take effect at the next frame
  boundary, counters of corrected ones and zeros, uncorrectable codewords,
  deferred lanes, drops and underruns, a pre-FEC error-ratio estimate and
  maskable interrupts. Software sees the block through `sw/acf_regs.h`.
- Separate soft resets of the transmit and receive paths.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports with their reset values, frame and code format, scrambler, channelization, registers and fields, counter, PRE_FEC and interrupt latencies, requests that meet, resets |
| `doc/architecture.rst` | Microarchitecture, including the exact decoding schedule |
| `doc/design_review.rst` | Faults found in the plan, their fixes and the tests that cover them |
| `doc/signoff.rst` | Synthesis, layout and gate-level results per unit, and the decoding figures of the model |
| `sw/acf_regs.h` | Register header for software |

## Running the checks

You need Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys,
`verible-verilog-format` (the build of June 2026, because other releases wrap
some lines differently), GNU make, ccache and Python 3 with galois and NumPy.
`.ci/run` installs ccache and the Python packages and runs what CI runs:
`make lint`, `make elab`, `make formal`, `make test`, `make mutants` and
`make coverage`. The test command is `make test`.

| Command | What it does |
|---|---|
| `make test` | Builds every testbench with coverage and runs `dv/tests/tests.txt` on fixed seeds, with assertions on and random initial state (`TESTS=regex` runs part of it) |
| `make coverage` | Merges the coverage of the last `make test`, checks 90% of the RTL's lines and branches with the exclusions of `dv/coverage/exclusions.txt`, and fails on a cover property or bin that no test hit |
| `make formal` | SymbiYosys proofs of the queues, FIFOs, flip-map bank and the acceptance at small sizes, on package copies that `dv/formal/small_pkg.py` writes into the build folder before the proofs (`dv/formal/README.md`) |
| `make lint` | Verilator `-Wall`, slang, and the Verible layout of every file of `rtl/` (`make format` applies it) |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | Applies the one-line faults of `dv/mutants/table.tsv` to copies and runs each against its test |
| `make regress` | Long tests outside CI (`dv/tests/regress.txt`): lock from all 1,280 offsets, lock held at 1e-2, and the flush sweeps of the decoding core over every slot cycle and every epoch phase |
| `make formal-open`, `make formal-faults`, `make mutant-equiv` | Proofs that have not closed, planted faults of the proofs (deliberate test bugs), and the equivalence of waived mutants. Outside CI |
| `make vectors` | Regenerates the galois vectors in `dv/tests/cases/` |
| `make unit-synth UNIT=... UNIT_LIST=...` | Synthesizes one unit for ASAP7 and times it at 3.0 ns |
| `make synth`, `make synth-flat` | Synthesizes every unit with the RAM macros, times each unit and the top over unit models, or the whole flat hierarchy (about 20.5 GB). Outside CI |
| `make gls` | X check from reset in Icarus and `rx_clean_w2` in Verilator with unit netlists in `tb_top`. Outside CI |
| `make pnr [UNIT=...]` | Places and routes units with the OpenROAD flow and prints the layout table. Outside CI |
| `make pnr-retime UNIT=...` | Times a routed unit again with the present constraints, optionally with a raised input budget (`PNR_INPUT_MAX`) or less time at its link ports (`PNR_LINK_SHIFT`), to show that a path that does not fit fails. Outside CI |
| `make pnr-count UNIT=...` | Counts the generic gates and pins of one unit at the parameters that `make pnr` gives it, reading its layout wrapper in `syn/` if it has one, the measure of the 40,000-cell limit. `PNR_PARAMS_<unit>=` counts the full size. Outside CI |

## Results

Each figure names the make target that measured it. `doc/signoff.rst` gives
the synthesis, layout and gate-level figures of every unit and the decoding
figures of the model.

| Figure | Target | Measured | Target of the requirements |
|---|---|---|---|
| Receive latency, line word to client word | `make test` (`rx_clean_w*`, `rx_ratio_*`, `rx_burst_*`, `rx_w_change_*`) | 320 W + 58 to 320 W + 60 cycles for W = 2 to 6 (698 to 1,980) by the position of the word in the frame, the same under every error pattern and burst, and never above the W = 6 figure across a change of W. A bound checker asserts the limit for every client word of every top-level test | at most W x 320 + 64, identical under any error pattern |
| Full line rate | `make test` (every top-level test, `acf_rx_timing_chk`) | every slot of every epoch issues its 40 cycles, is accepted 8 cycles later and drains by S_j + 52, and `m_client_tvalid` is high in exactly the cycles of the slot map, in every mode and across W changes and resets | every slot on time |
| Transmit latency | `make test` (`tx_*`) | 10 cycles for every slot | at most 32, constant |
| Aligner lock from all 1,280 offsets | `make test` (`frame_aligner_offsets`), `make regress` (`cn_lock_offsets_*`) | second marker, at most 332 words after reset release; at the top level at most 327 cycles after the first marker received after an RX_SRST release | within 4 frames |
| Aligner hold at an input error ratio of 1e-2 | `make test` (`frame_aligner_noisy`), `make regress` (`cn_lock_hold_1e-2`) | 2,000 frames with no bad marker; at the top level 210 frames with 859,410 line errors and no loss of frame | holds lock |
| W changes 6-2, 2-6, 6-5-6, 4-2-3 and random, end to end | `make test` (`rx_w_change_*`, `rx_bound_w`) | every client word delivered once and bit for bit equal to the model, catch-up at the specified rate | no word lost or duplicated |
| GCC at 256 bytes a frame with `m_gcc` backpressure | `make test` (`gl_gcc_full`) | 5,610 bytes received, 4,802 delivered in order and 808 dropped and counted, as the FIFO model gives | every byte delivered or counted |
| Line and branch coverage, cover points | `make coverage` | 99.9% of 2,886 line points and 99.5% of 810 branch points, after the exclusions of `dv/coverage/exclusions.txt`, each with its reason. All 48 cover properties and every covergroup bin hit, except six bins of the RX_SRST access scenario, two that the scenario cannot draw and four that its seeds do not draw, which are excluded and listed below | 90%, and the test plan's cover points |
| Tests | `make test`, `make mutants`, `make formal` | 225 tests passed with none flagged as known, 30 of 30 mutants killed (with one more waived), 10 proofs closed | |
| CI run from a clean clone, empty HOME | `.ci/run` | lint, elab, formal, test, mutants and coverage passed in 1,567 s (26 minutes) with 12,173 s of CPU in their steps, on 8 cores with nothing heavy beside it | about half an hour on 8 cores |

### Synthesis, layout and gate level

| Check | Target | Result |
|---|---|---|
| Every unit mapped for ASAP7 with its RAM macros | `make synth-flat` | every unit mapped on the RTL of commit 9003b01, not on the present RTL; cells, flops and the worst slack of each unit's endpoints in the flat timing are in `doc/signoff.rst`, section Synthesis |
| Whole block timed at 3.0 ns, slow corner, before placement | `make synth-flat` | met on the RTL of commit 9003b01 with 174 ps of worst slack and no negative slack over 5,740,720 cells, 524,318 flops and 120 macros. The ten worst register groups: the ranking stage's `rank_accept_cs_q2` (174 ps), the flip-map banks' `older_mask_q` (298), `older_addr_q` (314), `occupancy_q` (396), `newest_mask_q` (433) and `newest_addr_q` (444), the closing store's `entry_q` (488), the ranking stage's `rank_accept_flip_q2` (500), the update path's `core_ctl_deferred` (566) and the syndrome queues' `entry_q` (605). Asynchronous reset pins untimed before placement |
| Place and route per unit, WC and BC | `make pnr` | 24 units and submodules routed with every net routed, no DRC violation and non-negative setup and hold slack at both corners, each on the RTL of commit 0d77478 or on earlier RTL whose logic for that unit was proved equal to it, among them acf_lane_read_mux, acf_fm_bank, acf_scrambler (WORDS 2), the flip map's read side acf_fm_read (SEG_W 16), the encoder's parity bank acf_col_acc_bank (COLUMNS 34), the generator's row tree, the decoder lane, the transmit framer, the line stage (WIDTH 448) and the acceptance group and ranking stages at 2 lanes. Every row but the ranking stage's was timed with the present constraints, link budgets included (`doc/signoff.rst`, section Layout). The others are listed below |
| Gate level | `make gls` | on the netlists of the flat run (RTL commit f1472ea), `rx_clean_w2` (seed 21) passed in `tb_top` with each of the lane (16 instances), flip-map bank (80), flip map, closing store and output merge netlists swapped in alone, 240 checks passed and 5,268 client word cycles checked each time. The X check from reset passed in Icarus for the lane, the first request stage, the closing store, the output merge and the aligner. The 13 small units' rows predate the registered flush and the enables |

## Known issues

| Issue | Reason |
|---|---|
| Timing between the separately laid-out units is not bounded everywhere | Signals between units with gates on both sides share the cycle by the link budgets of the architecture document (section Timing between units), and each laid-out unit meets its ends of them (`doc/signoff.rst`, section Layout). The ends on units without a layout are timed nowhere after placement: the acceptance cycle (acf_accept, which must settle its outputs by 2,000 ps from inputs that arrive at 600 to 1,100 ps), the write routing, generator buffers, set memories, closing store, output merge, delay line, transmit gearbox, slot selection and receive client adapter. The layouts assume, and no run checks, a clock tree that balances the units with no allowance for skew, a 100 ps wire between linked units placed side by side, and a driving unit whose outputs hold for the 20 ps that its loads assume. Glue registers and the parents' own logic between them (the column-term tables of the encoder and generator, for example) lie in no layout, and only `make synth-flat` times them, before placement. The reset of each unit leaves the synchronizer through an AND gate in the top level, and the control unit's own reset stage adds another before its registers, so the release of reset is timed in no layout. A structural reading of the elaborated design, made outside the repository, found no other signal with gates on both sides of a unit boundary or in the glue |
| `make synth` and `make synth-flat` have not run on the present RTL | Their figures, the whole-block timing before placement among them, come from the RTL of commit 9003b01. Later changes moved the flush and the W of the next cycle into registers, added the BEI sum, and moved glue gates between units into the units (the acceptance group and cycle, the write routing, the output sequencer and the registered column-bank controls). The flat run needs about 20.5 GB and the machine alone, and it was not repeated |
| `make pnr` has not laid out every unit | Twenty-four units and submodules are done, the lane (acf_dec_lane at TAG_W 6), the transmit framer and the line stage (WIDTH 448) among them. The ranking stage's layout with the present constraints was stopped in detailed routing so that the CI run had the machine alone, so its row is from the constraint file before the link budgets. The detailed routers of acf_set_mem (15.0 GB), acf_close_store (15.4 GB), acf_out_merge (23.9 GB), acf_client_rx (20.0 GB) and acf_retire_scan (10.1 GB) were ended by the kernel's out-of-memory killer with another router beside them, each on its one run on the present RTL. acf_gen_buffer reached detailed routing twice (out of memory at 80% of the first iteration, then stopped at 50% so that the CI run had the machine alone). acf_delay_line did not get through placement in two runs: the power grid could not repair the channels that the macro placer left between its 40 macros, and with the macros stacked by script 97 cells could not be placed. acf_tx_gearbox and acf_slot_select reached detailed routing and were stopped. The aligner at OFFSETS 128 reached the fourth iteration of detailed routing with 948 violations at 14.9 GB and was stopped when the ranking stage's router beside it left the machine under 1 GB. acf_rx_deframer and the set write and acceptance cycle at reduced size were not reached. The large routers need the machine alone. `doc/signoff.rst`, section Layout, gives each unit's size, its count and its furthest stage |
| The acceptance and the 208 queues miss the area aim of 500,000 cells | About 2.59 million cells in `make synth-flat`, or 2.05 million without the 545,024 buffers that the mapping puts on every box input of the ranking stage's 2,312 shared nets, after two attempts (the pipelined acceptance and a rebuilt flip-map bank). The 80 flip-map banks alone are 902,160 cells, and about 8,000 cells a bank is the floor under the specified forwarding rule. Explicit enables add a multiplexer to each enabled flop in this flow, because Yosys infers no clock gates (the output merge grew from 74,351 to 107,705 cells) |
| `make gls` has not run every large unit at gate level | The set memories, encoder, aligner, syndrome generator and the three acceptance stages have not been swapped into `tb_top`. The set-memory library build reached about 12.6 GB and was stopped, and the others were not started. Icarus did not finish loading the set-memory, encoder or syndrome-generator netlists for the X check. Verilator's `--hierarchical` refuses the testbench's delays with `--timing`, so `make gls` compiles each repeated netlist into a library of its own (`GLS_HIER`). Checkers that read a swapped unit's internal signals are left out of that run. A planted netlist fault (the D input of one window-close flop of acf_iter_sched inverted, `dv/tests/cases/gls_fault_iter_sched.sed`) fails `rx_clean_w2` in `make gls`, and the large-unit runs predate the size parameters and `acf_fm_read`. At full size the set memory, set write and closing store elaborate to the same netlists as before, and the split flip map was shown equivalent by a Yosys equivalence check outside the repository |
| Closing flips that the closing store cannot take are lost | By the specified rule a closing flip refused by the queues is lost when its closing rank reaches the free entries of the 16-entry store (`dec_core_store_full_w2` loses 12 flips as planned). No other test loses one. A row that holds a stored flip is counted as uncorrectable |
| At W = 2 the schedule leaves 1 to 4 bits per three frames at 1e-3 | The column half of each set gets one useful decode at W = 2, and two row bursts in adjacent blocks leave their crossing bit (`rx_model_ratio_1e-3`, `dec_core_burst_16_adjacent_w2`) |
| The flip-map mask proof of the acceptance has not closed | `acf_accept_masks` (k-induction of depth 1) was still open after 1,350 s, after two attempts. `make formal-open` runs it. The same properties hold as assertions in all 21 `dec_core_*` tests, and a bounded run of depth 5 catches its planted fault |
| The flip-map bank is proved on two mask bits of one watched word | The proof replaces the RAM by a model that keeps mask bits 0 and 1. The bank treats every bit alike |
| M26 is waived as equivalent by reasoning | Its miter (`make mutant-equiv`) passes the base case, and the induction step had not finished after 30 minutes |
| `make elab` does not flag an undriven `logic` variable | `read_slang` gives it a constant. Verilator's lint reports it |
| A receive boundary in the cycle of an epoch start is not reached by a test | It cannot be reached at the ports. Only full catch-up frames move the boundary against the epochs, by 18 cycles each, so it meets an epoch start after 92 of them in a row, but the latency between W = 2 and W = 6 allows at most 71. Lock, RX_SRST and loss of frame restart the output on time. This is reasoned from the specification's timing and was not shown by a test. `rx_bound_w` loads W two cycles before and after an epoch start, the closest phases that occur, and `dec_core_w_at_start` changes W exactly at each epoch start at the core's ports |
| Some testbench checks are weaker than they look | After `check_ports` the receive model keeps comparing `m_client`, but a later mismatch is printed and not counted. `check_ports` does not fail on expected `m_gcc` bytes still queued at the end of a test. `acf_gcc_rx_fifo_chk` judges the FIFO against its own reset input, not the cycle of the CTRL write, so only the port checks of `rx_meet_gcc_srst` and the reset tests place RX_SRST against the FIFO. The function that decides which transmit frame a register write reaches gives frame 0 for a write completing in c' or c' + 1 after a TX_SRST, where the interface specification gives frame 1. No test writes there, because APB accesses around the release are spaced further apart |
| The RX_SRST access scenario leaves a STATUS read and a register read under RX_SRST undrawn | `rs_srst_frame_end`, `rs_srst_strobe` and `rs_srst_rst_n` draw no STATUS read at all and no read of another register while RX_SRST is set on their seeds, so four bins of `access_cg` are empty and excluded in `dv/coverage/exclusions.txt`. The scenario's constraints allow both |
| Line loopback is tested with the PRBS generator and error insertion in one scenario | `tx_loop_prbs_err` switches loopback on and off over both, on one seed and at 1x400G. A change of ERR_GAP or PRBS_GEN_EN during loopback, TX_SRST with the generator and loopback both on, and frame 0 of a reset that starts under loopback are not tested |
| `.ci/run` on 2 cores has not been timed on the present test list | The last 2-core run, with 177 tests, passed in 5,132 s (86 minutes) with 10,175 s of CPU. The present run, with 225 tests, took 12,173 s of CPU in its steps on 8 cores. Scaled by CPU, a 2-core run would take about 6,100 s, within the two-hour limit but with little margin, and it has not been run |
