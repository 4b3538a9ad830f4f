===============
Sign-off report
===============

This report gives the synthesis, layout, gate-level and decoding figures
behind the results of the README. Each figure names the make target that
measured it, and a figure taken on earlier RTL says so. Synthesis timing is
before placement, at the slow corner with an ideal clock. Layout timing is
after detailed routing with extracted parasitics.

Verification
============

The table gives what each part of the block is checked by. Every test is in
``dv/tests/tests.txt`` and runs in ``make test`` unless it names ``make
regress``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Part
     - Checks
   * - Transmit path
     - Client adapter (two-word FIFO per channel, slot mux for 1x400G, 2x200G and 4x100G, fill words and underrun counts, inactive-channel drops, flush at a channelization change), framer (marker, frame counter, mode ID with the in-band announcement, BDI, BEI, up to 256 GCC bytes a frame, scrambler), staircase encoder (two rows a cycle, no block storage, FEC bypass) and line stage (PRBS31, error insertion by gap and by burst, line loopback). Checked bit for bit at the top level against the reference model. TX_CFG.CHAN written in the cycle of a transmit boundary and in the cycle before one, and again while an announcement runs, gives the announcements of the specification, and FEC_BYPASS set and cleared again before one load bypasses no frame (``tx_chan_boundary``)
   * - Receive front end
     - Frame aligner (search at all 1,280 offsets, hunt, presync, sync and loss with programmable T, N_LOCK and N_LOSS), syndrome generator with the primer block, PRBS checker. Checked by unit testbenches and at the top level. The aligner is also checked at the 128 offsets of its reduced layout against the same testbench model, locking at each offset and losing and regaining lock after slips and resets (``frame_aligner_small_*``)
   * - Decoding core
     - Iteration scheduler, syndrome update path (set memories, 16 lanes of five stages, two request stages and a group acceptance cycle, syndrome queues with two ports) and window memory (delay line, flip map with two-port tail-merging queues, closing store, output merge, catch-up). In ``acf_top``. The core with the syndrome generator matches the reference model in every cycle on every output in the ``dec_core_*`` tests, at error ratios up to 2e-3, with row bursts, W changes, loss of frame and soft reset. Directed corner tests cover a 6 to 2 change with uncorrectable blocks dropped at once, slot-0 flips during a catch-up, full queues and port limits, a full closing store, bursts in adjacent blocks and miscorrection into parity columns (``dec_core_shrink_fail_6-2``, ``dec_core_catchup_6-4``, ``dec_core_accept_w2``, ``dec_core_store_full_w2``, ``dec_core_burst_16_adjacent_w2``, ``dec_core_miscorrect_w2``). A bound checker keeps its own copy of the window's blocks and asserts in every slot that the stored syndromes equal those of the corrected data. It and the other core checkers are bound in the decoding-core testbench and in every top-level test, where a further checker rebuilds the schedule from the generator writes and W and asserts that every slot issues and drains on time and that ``m_client_tvalid`` is high in exactly the cycles of the slot map. Loss of frame and RX_SRST are placed in chosen slots and slot-cycle ranges of full-window epochs at W = 2 and W = 6, each checked against the epoch and phase in which the model flushes, compared in every cycle with the core checkers bound and followed by a re-lock (``dec_core_flush_*``). ``make regress`` places them in every slot cycle (``dec_core_flush_cycles_*``, run once and passed) and in all 320 epoch phases (``dec_core_flush_sweep_*``, 24 tests, run once on the RTL of commit 9003b01 and passed in 5,332 s of CPU). End to end, RX_SRST lands in chosen slot phases and a loss of frame in slot 0 cycle 8, the only phase a loss of frame at the ports can reach (``rx_flush_w2``, ``rx_flush_w6``)
   * - Receive output
     - Deframer (descrambler, overhead, channelization rules, loss of multiframe, 512-byte GCC FIFO) and client adapter, both for one or two row pairs a cycle, with directed tests of their own. End to end through the line, the aligner and the decoder, client words, tdest, tuser, GCC bytes and the counters match the model for W = 2 to 6, every channelization, error ratios up to 2e-3, row bursts of 16, 96 and 640 bits and changes of W, loss of frame and re-lock, GCC overflow with GCC_DROP, and the first delivered frame after each lock (``rx_clean_*``, ``rx_ratio_*``, ``rx_burst_*``, ``rx_w_change_*``, ``rx_relock_*``, ``rx_gcc_e2e``, ``rx_first_frame``). A marker across the word boundary at offset 1,279 and marker errors while locked are decoded end to end (``cn_marker_1279``, ``cn_marker_errors``). Writes of the receive shadow registers around the frame boundary, the frames a PRE_FEC run counts and the frame from which a new FEC_BYPASS applies to the output and to MODE_MISMATCH are checked frame by frame (``rx_bound_*``). W written in every cycle from four before to two after the receive frame boundary, around the epoch start and at boundaries two cycles before and after an epoch start is checked for the epoch that adopts it, in the model and in STATUS.W_IN_USE, with every output block start checked against the output timing rule (``rx_bound_w``). CLIENT_LOOPBACK switched on and off at the same offsets is checked on ``m_client`` in every cycle (``rx_bound_loopback``). A PRE_FEC run cut by loss of frame or RX_SRST in the output pause after its 64th frame is dropped, as specified (``rx_pre_fec_cut_lof``, ``rx_pre_fec_cut_srst``). PRE_FEC is read in the cycle before the boundary that publishes a run, in that cycle, in the cycle after it and two cycles after it, and every read is compared with a model of the B(f) + 1 rule that drops a run cut by loss of frame or RX_SRST in or before its boundary (``rx_pre_fec_latency``). RX_SRST written in the boundary cycle keeps the run, and written in the cycle before, which makes the boundary the first cycle of the reset, drops it (``rx_pre_fec_srst_edge``). PRBS_CHK_EN switched on and off while the receive path is held in RX_SRST or hunts out of frame counts exactly the words from two cycles after each write (``rx_bound_held``). Every delivered word is timed by the start of its own block on the line, including words of bypassed frames whose counter is out of sequence and words whose counter names a frame of a later epoch after a TX_SRST that leaves epochs shorter than W frames, and loss of multiframe is checked at the receive boundary (``rx_short_epochs``)
   * - Line side and resets
     - PRBS31 and error insertion by ratio and by burst through line loopback with PRE_FEC, CORR_ONES and CORR_ZEROS against the model (``ln_err_*``, ``ln_prbs_burst``), line and client loopback switched on and off with traffic on the other side, GCC at 256 bytes a frame in both directions with m_gcc backpressure and drops, and BDI and BEI read back from a far end (``gl_*``). rst_n, TX_SRST and RX_SRST alone, in mid-traffic with errors and a mode change under way, from random initial state, with every port watched in every cycle and an access on every port in the first cycle allowed after the reset, and the PRBS generator and the error insertion restarting at word 0 of frame 0 after each TX_SRST (``ln_*_srst``, ``ln_rst_n*``, ``rs_*``, ``tx_srst_line``, ``tx_srst_prbs``). Both soft resets set and cleared by one CTRL write, and ``rst_n`` asserted while both are set, restart both paths at the cycles of the resets table (``ln_srst_both``). RX_SRST is set by CTRL writes that complete in a cycle c with D(f, 319) of an output frame in c - 1, c, c + 1 or c + 2, and cleared again, with APB accesses from back to back to three idle cycles around both writes and a read or write set up in the cycle after each release. The ports, every receive counter, IRQ_STATUS and the BEI of every transmitted frame match the model (``rs_srst_frame_end``). CTRL writes without the byte of RX_SRST, and writes of other registers and of unmapped addresses that alias CTRL with its bit position set, neither reset nor flush the receive path, whether it runs or RX_SRST holds it (``rs_srst_strobe``). A CTRL write that sets RX_SRST and waits through ``rst_n``, or is set up in R - 1 or in R, holds the receive path until a later write clears it (``rs_srst_rst_n``)
   * - Monitor and control
     - APB4 registers with shadow copies, transmit mode sequencer, counters, interrupts. Checked by a control-unit testbench and at the top level, where every counter is read at random times against the model, including reads in the cycle of an increment and saturation from a deposited value, and every interrupt with its mask and write-one-to-clear (``mn_*``). Both testbenches take the register offsets and fields from ``sw/acf_regs.h``, and every top-level test compares the header with the registers first. Every read of a counter and of IRQ_STATUS, the IRQ_STATUS register and ``irq`` in every cycle are compared with a prediction from the model at the cycle that the interface specification gives for each counter and interrupt bit, with no fitted delay. GCC_DROP and its interrupt bit are checked read by read against a replay of the 512-byte FIFO (``mn_rx_gcc_drop``, ``mn_rx_counters``, ``mn_rx_irq``). ``mn_rx_counters`` reads LOF_EVENTS at the limit in the cycle of its increment and in the cycle after it, and ``mn_rx_irq`` requires IRQ_STATUS writes of other bits and IRQ_MASK writes in the cycle of an event, so that these rows of the requests that meet are each placed at least once
   * - Document
     - Contents
   * - `doc/interface.rst`
     - Ports, frame and code format, scrambler, channelization, registers, resets
   * - `doc/architecture.rst`
     - Microarchitecture, including the exact decoding schedule
   * - `doc/design_review.rst`
     - Faults found in the plan, their fixes and the tests that cover them
   * - `sw/acf_regs.h`
     - Register header for software

The top-level random tests were also run on the 20 seeds 1001 to 1020, outside
the test list, with ``+verilator+seed`` set to the same seed. ``rx_random_resets``,
``rx_random_steps``, ``rx_w_change_random`` and ``rx_random_gcc_slow`` passed
on every seed. ``rs_random`` failed on seed 1014 through a fault of the test,
which required a relock after a TX_SRST that restarted frame 0 in the phase of
the old frames, where the specification keeps the receiver in frame. The test
was fixed and the seed added to the list as ``rs_random_tx_in_phase``. The
final settle of ``rx_random_resets`` ranged from 4 to 76 frames over these and
the earlier seeds, and its watchdog is now sized from the scenario.

Decoding in the reference model
===============================

Decoding in the model after the acceptance was pipelined, three frames per
case, residual bits and deferred lanes before and after (``make test``,
``rx_model_ratio_*``). Row bursts of 16, 96 and 640 bits, a 16-row column burst
and an error at every 1,280th line bit are corrected completely with no
deferred lane at every W (``rx_model_burst_*``, ``rx_model_column_16``,
``rx_model_period_1280``). Each burst case places one burst in a random row of
every other block, in the first, third and fifth block after the primer block,
so that no two bursts share a codeword. A row burst starts at a random column
(column 0 for 640 bits), and a column burst covers the 16 rows of one issue
cycle in a random column.

.. list-table::
   :header-rows: 1

   * - Input error ratio
     - W = 2
     - W = 3
     - W = 4
     - W = 5
     - W = 6
   * - 1e-4, old and new
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 0 / 0
   * - 1e-3, old
     - 4 / 0
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 0 / 0
   * - 1e-3, new
     - 4 / 6
     - 0 / 6
     - 0 / 6
     - 0 / 7
     - 0 / 7
   * - 2e-3, old
     - 190 / 3
     - 48 / 2
     - 6 / 2
     - 2 / 2
     - 0 / 2
   * - 2e-3, new
     - 190 / 19
     - 48 / 19
     - 6 / 26
     - 2 / 29
     - 0 / 33
   * - 4e-3, old
     - 3,687 / 0
     - 3,416 / 0
     - 3,228 / 0
     - 3,187 / 0
     - 3,033 / 0
   * - 4e-3, new
     - 3,690 / 9
     - 3,416 / 9
     - 3,229 / 11
     - 3,188 / 12
     - 3,037 / 13


Nearly every new deferral comes from the limit of two groups per syndrome
queue and cycle.

Closing flips, the slot-0 flips into the block that closes after slot 0, rank
first in the flip-map queues, and in slot 0 a forward word leaves one entry of
its queue free for them. A closing flip that the queues still cannot take is
kept in the closing store of 16 entries and applied by the output merge
(architecture document, section Closing flips). The table gives the model's
residual bits, deferred lanes and lost closing flips for three frames per
case, before the queue rule, with the queue rule alone and with the closing
store (``make test``, ``rx_model_ratio_*``, ``rx_model_squeeze_*``). A lost closing
flip was called a deferred closing flip before the store. The model checks in
every run that a closing flip is lost only in an issue cycle whose closing
flips and held store entries exceed 16, and the squeeze tests fail on any lost
closing flip.

.. list-table::
   :header-rows: 1

   * - Test
     - Rule
     - W = 2
     - W = 3
     - W = 4
     - W = 5
     - W = 6
   * - ``rx_model_ratio_1e-3``
     - all three
     - 4 / 6 / 0
     - 0 / 6 / 0
     - 0 / 6 / 0
     - 0 / 7 / 0
     - 0 / 7 / 0
   * - ``rx_model_ratio_2e-3``
     - before
     - 190 / 19 / 2
     - 48 / 19 / 0
     - 6 / 26 / 0
     - 2 / 29 / 0
     - 0 / 33 / 0
   * - ``rx_model_ratio_2e-3``
     - queue rule and store
     - 188 / 24 / 0
     - 48 / 20 / 0
     - 6 / 27 / 0
     - 2 / 30 / 0
     - 0 / 34 / 0
   * - ``rx_model_ratio_4e-3``
     - before
     - 3,690 / 9 / 3
     - 3,416 / 9 / 0
     - 3,229 / 11 / 0
     - 3,188 / 12 / 0
     - 3,037 / 13 / 0
   * - ``rx_model_ratio_4e-3``
     - queue rule
     - 3,688 / 10 / 1
     - 3,416 / 8 / 0
     - 3,229 / 10 / 0
     - 3,188 / 11 / 0
     - 3,034 / 12 / 0
   * - ``rx_model_ratio_4e-3``
     - store
     - 3,687 / 9 / 0
     - 3,416 / 8 / 0
     - 3,229 / 10 / 0
     - 3,188 / 11 / 0
     - 3,034 / 12 / 0
   * - ``rx_model_squeeze_1e-3``
     - before
     - 224 / 146 / 103
     - 4 / 133 / 0
     - 0 / 120 / 0
     - 2 / 153 / 0
     - 0 / 203 / 0
   * - ``rx_model_squeeze_1e-3``
     - queue rule
     - 154 / 97 / 8
     - 4 / 120 / 0
     - 0 / 110 / 0
     - 0 / 129 / 0
     - 0 / 170 / 0
   * - ``rx_model_squeeze_1e-3``
     - store
     - 146 / 89 / 0
     - 4 / 120 / 0
     - 0 / 110 / 0
     - 0 / 129 / 0
     - 0 / 170 / 0
   * - ``rx_model_squeeze_4e-3``
     - before
     - 4,728 / 3 / 1
     - 4,635 / 2 / 0
     - 4,615 / 5 / 0
     - 4,570 / 6 / 0
     - 4,489 / 7 / 0
   * - ``rx_model_squeeze_4e-3``
     - queue rule and store
     - 4,727 / 3 / 0
     - 4,635 / 2 / 0
     - 4,615 / 4 / 0
     - 4,570 / 5 / 0
     - 4,489 / 7 / 0
   * - ``rx_model_squeeze_rows4_4e-3``
     - store
     - 4,837 / 2 / 0
     - 4,701 / 9 / 0
     - 4,719 / 13 / 0
     - 4,654 / 12 / 0
     - 4,681 / 19 / 0


The figures before the queue rule come from a scratch copy of the model with
the old ranking and without the kept entry, run with the same stimulus. The
store keeps 1 closing flip at W = 2 in ``rx_model_ratio_4e-3``, 8 in
``rx_model_squeeze_1e-3`` and 5 in ``rx_model_squeeze_rows4_4e-3``, whose clusters
put four stalled rows of one backward queue into one issue cycle, and it never
holds more than 4 entries in these runs. At W = 3 to 6 the clusters and trains
are corrected before slot 0 of the closing epoch, so no closing flip is at risk
there. At 4e-3 the rows of the forward trains mostly fail to decode, so the
1e-3 run is the one that loads the flip-map queues. At 1e-4 nothing is
deferred with any rule. A stored flip leaves its crossing syndrome as it was,
and the retire scan counts every row that holds one, so such a row marks its
frame although the bit is corrected.

Pre-FEC error ratio estimate
============================

PRE_FEC as an estimate of the input error ratio, over 64 frames (26,214,400
line bits) through line loopback (``make test``, ``ln_err_*``). PRE_FEC counts the
bits that the decoder corrected, so it follows the input ratio only while the
decoder corrects every frame. At 1e-2 the decoder is beyond its limit.

.. list-table::
   :header-rows: 1

   * - Injected ratio
     - Injection
     - PRE_FEC
     - Estimate
   * - 1e-5
     - random channel errors
     - 256
     - 9.77e-6
   * - 1e-4
     - ERR_GAP 10,000
     - 2,621
     - 1.00e-4
   * - 1e-3
     - ERR_GAP 1,000
     - 26,214
     - 1.00e-3
   * - 1e-2
     - ERR_GAP 100
     - 1,330
     - 5.07e-5, not an estimate, 78 frames uncorrectable


Synthesis
=========

The whole block meets 3.0 ns at the slow corner before placement. ``make
synth-flat`` maps every unit on its own with ``make synth``'s unit rule, maps
the top with the units as black boxes, and then times the flat hierarchy of all
the netlists at once in OpenSTA: 5,740,720 cells, 524,318 flops and 120 RAM
macros, with 174 ps of worst setup slack and no negative slack, on the RTL of
commit 9003b01 (8 minutes and 20.5 GB for the timing, 18 minutes for the
mapping with five jobs). A run on the RTL of commit f1472ea, before the
registered slot state and the size parameters, gave the same worst groups and
slacks with 5,739,211 cells. The
inputs and outputs of the top have zero delay, and the asynchronous reset and
set pins are not timed before placement, because the reset nets are buffered
only in layout. The run searches the 100,000 worst endpoints and groups them by
register.

.. list-table::
   :header-rows: 1

   * - Register group
     - Worst slack (ps)
     - Endpoints among the 100,000 worst
   * - ``u_accept_rank/rank_accept_cs_q2``
     - 174
     - 688
   * - ``u_flip_map/g_row.g_col.u_bank/older_mask_q``
     - 298
     - 61,440
   * - ``u_flip_map/g_row.g_col.u_bank/older_addr_q``
     - 314
     - 1,920
   * - ``u_flip_map/g_row.g_col.u_bank/occupancy_q``
     - 396
     - 240
   * - ``u_flip_map/g_row.g_col.u_bank/newest_mask_q``
     - 433
     - 20,480
   * - ``u_flip_map/g_row.g_col.u_bank/newest_addr_q``
     - 444
     - 640
   * - ``u_close_store/entry_q``
     - 488
     - 543
   * - ``u_accept_rank/rank_accept_flip_q2``
     - 500
     - 25
   * - ``u_upd_path.core_ctl_deferred``
     - 566
     - 5
   * - ``g_queue.u_syn_queue/entry_q``
     - 605
     - 13,792

The worst path runs from the flip bits of the first request stage
(``group_rank_flip_q1`` in ``acf_accept_group``) through 48 cells of the
ranking stage into the closing-store ranks, 46 cells and 2,818 ps of logic. These ten groups
hold 99,773 of the 100,000 endpoints, so every other register of the block has
at least 605 ps of slack. The core flush, which set the last top timing at
-2,488 ps when it left the scheduler through one gate, is now registered in
each unit and is not among the worst endpoints.

The closing store was rebuilt for this release. It keeps the block slot in each
entry instead of dividing the flip-map address by 20, and it places its stored
bits as a decode of each entry's bit index, masked by the entry's hit and column
match and XORed over the entries. The generic netlist has 18,592 multiplexers
against 136,573 before, and ABC maps it in 424 s to 124,651 cells.

Data registers of 32 bits or more load only with the valid of their stage, or
carry a one-line reason where they load every cycle (the line input, which has
no valid, and the pipeline control). Yosys infers no clock gates, so each
enabled flop maps to a flop behind a multiplexer. The output merge grew from
74,351 to 107,705 cells with its enables. A flow that infers clock gates turns
these multiplexers into gating cells.

The table below gives each unit of the same ``make synth-flat`` run, with the
worst slack of its endpoints in the flat timing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Worst slack in the flat timing (ps)
   * - acf_ctl
     - 1
     - 4,767
     - 832
     - 0
     - 605 or more
   * - acf_client_tx
     - 1
     - 92,341
     - 15,492
     - 0
     - 605 or more
   * - acf_tx_framer
     - 1
     - 32,344
     - 7,902
     - 0
     - 605 or more
   * - acf_stc_encoder
     - 1
     - 314,217
     - 48,950
     - 0
     - 605 or more
   * - acf_line_stage
     - 1
     - 64,558
     - 6,000
     - 0
     - 605 or more
   * - acf_frame_aligner
     - 1
     - 195,508
     - 9,160
     - 0
     - 605 or more
   * - acf_syn_gen
     - 1
     - 316,719
     - 46,464
     - 0
     - 605 or more
   * - acf_iter_sched
     - 1
     - 565
     - 68
     - 0
     - 605 or more
   * - acf_set_mem
     - 7
     - 164,958
     - 23,041
     - 0
     - 605 or more
   * - acf_lane_read_mux
     - 1
     - 3,888
     - 552
     - 0
     - 605 or more
   * - acf_accept_group
     - 1
     - 230,475
     - 6,279
     - 0
     - 605 or more
   * - acf_accept_syn_mux
     - 256
     - 1,144
     - 0
     - 0
     - 605 or more
   * - acf_accept_fm_mux
     - 160
     - 457
     - 0
     - 0
     - 605 or more
   * - acf_accept_word_mask
     - 40
     - 1,431
     - 0
     - 0
     - 605 or more
   * - acf_accept_fm_port
     - 160
     - 366
     - 0
     - 0
     - 605 or more
   * - acf_syn_queue
     - 128
     - 750
     - 156
     - 0
     - 605
   * - acf_gen_buffer
     - 1
     - 29,851
     - 5,380
     - 0
     - 605 or more
   * - acf_set_write
     - 1
     - 108,159
     - 567
     - 0
     - 605 or more
   * - acf_retire_scan
     - 1
     - 6,234
     - 17
     - 0
     - 605 or more
   * - acf_block_table
     - 1
     - 685
     - 127
     - 0
     - 605 or more
   * - acf_out_seq
     - 1
     - 661
     - 52
     - 0
     - 605 or more
   * - acf_delay_line
     - 1
     - 38,219
     - 6,446
     - 40
     - 605 or more
   * - acf_close_store
     - 1
     - 124,651
     - 3,800
     - 0
     - 488
   * - acf_out_merge
     - 1
     - 107,705
     - 17,463
     - 0
     - 605 or more
   * - acf_rx_deframer
     - 1
     - 63,502
     - 13,697
     - 0
     - 605 or more
   * - acf_client_rx
     - 1
     - 80,042
     - 5,077
     - 0
     - 605 or more
   * - acf_top, own logic with the units as black boxes
     - 1
     - 5,260
     - 688
     - 0
     - 566 (``core_ctl_deferred``)
   * - The whole block, flat
     - 1
     - 5,740,720
     - 524,318
     - 120
     - 174


The ranking stage, the acceptance cycle and the flip map hold their selection
modules and flip-map banks as black boxes mapped once. Their rows count each
box instance as one cell, and each box has a row of its own. The top and
these units buffer every net that reaches ten or more box inputs
(``syn/box_buffers.py``), because ABC never sees a net that runs from a port or
a box output straight to box inputs and leaves it on one gate. The flat timing
times the buffered nets as they are. The script puts one buffer on every box
input of such a net and leaves the tree to ABC, so the ranking stage's count
holds 545,024 of these buffers on 2,312 nets that reach its 416 boxes. A
layout would build these trees with far fewer cells.

``make synth`` takes a second route to the top. It times each unit on its own
and then the top over models of the units' port paths, which are the cells
from the inputs to the first flops and from the last flops to the outputs, or
a Liberty timing model where that logic exceeds 40,000 cells
(``SYN_ILM_CELLS``). Its model step stalled twice in the extracted models of
the wide units, which take one timing search per input bit (37 minutes for the
1,682 inputs of ``acf_accept_group``), so the flat timing above is the figure
of this release. The last top timing by that route, over 23 unit models and
before the flush was registered, gave -2,488 ps through the core flush, which
then left the scheduler from one inverter driving about 680 pins. An earlier
flat timing gave -119,305 ps from the reset synchronizer to ``pready`` and about
-3,150 ps into the set memories' ``word_nonzero_q`` flags. All three were fixed
in the RTL and none appears in the flat timing of this release.

The retire scan starts at a scheduler flop and at the set memories' nonzero
flags. Timed with those registers in front of it (``make unit-synth
UNIT=acf_retire_scan_unit UNIT_LIST=syn/acf_retire_scan_unit.f``, 10,396 cells,
4,500 flops), it had 748 ps, so its input is not registered again. The lane
has seven stages, and its slowest stage holds the inverse table and two
multiplications.

Gate level
==========

The runs of the first table below were made on the RTL before this release's
registered flush, closing store and enables, and have not been repeated on it.
The large units were run later, on the RTL before the size parameters of the
closing store, set memory, output merge and frame aligner and before the flip
map's read side moved into ``acf_fm_read`` (see Large units in the top-level
testbench). Those units must be run again on their present RTL.

Gate-level checks (``make gls``), with every netlist rebuilt by ``make synth``'s
unit rule from this RTL. The X check runs 8 cycles in reset and 200 after
release with random inputs. A scratch copy of the ``acf_ctl`` netlist with every
reset pin tied off fails the same check, with 1,109 errors. The top-level run
builds ``tb_top`` with the netlists of the units marked below in place of their
RTL at once (142,508 cell instances, 96,128 of them in the 128 syndrome
queues), and ``rx_clean_w2`` compares every client word with the model, as in
the RTL runs. With the eight netlists, ``rx_clean_w2`` (seed 21) passed, with
240 checks passed, 0 failed and 5,268 client word cycles checked, in 78 s after
a build of 2,744 s at a load average of about 33. The transmit framer, both
client adapters, the deframer and the line stage were then each swapped into
``tb_top`` alone (``GLS_STEPS=each``), and ``rx_clean_w2`` (seed 21) passed with each,
240 checks passed, 0 failed and 5,268 client word cycles checked every time,
after builds of 636 to 915 s. The X checks in the table ran on the netlists of
the main run, before the latest changes to the line stage and the deframer.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Outputs checked
     - X check
     - In ``tb_top``
   * - acf_ctl
     - 4,678
     - ``pready``, ``pslverr``, ``irq``, ``prdata``, soft resets, mode, W, BDI
     - pass, ``pready`` high from the first edge after release
     - yes
   * - acf_iter_sched
     - 525
     - every output but ``sched_upd_forming``
     - pass
     - yes
   * - acf_out_seq
     - 768
     - ``seq_start``, ``seq_read_q``
     - pass
     - yes
   * - acf_block_table
     - 701
     - ``table_due``, ``table_waited``
     - pass
     - yes
   * - acf_retire_scan
     - 6,031
     - ``upd_window_scan``
     - pass
     - yes
   * - acf_lane_read_mux
     - 3,880
     - ``lane_in_valid_q1``, ``lane_in_issue_q1``
     - pass
     - yes
   * - acf_syn_queue
     - 751
     - ``queue_occ``
     - pass
     - yes, all 128
   * - acf_gen_buffer
     - 29,797
     - ``gen_bank_count``
     - pass
     - yes
   * - acf_tx_framer
     - 32,344
     - ``s_gcc_tready``
     - pass
     - alone, passed
   * - acf_client_tx
     - 91,878
     - ``s_client_tready``, ``client_ctl_underrun``, ``client_ctl_drop_count``, ``client_ctl_frame_end``
     - pass
     - alone, passed
   * - acf_line_stage
     - 63,272
     - ``line_ctl_prbs_err``
     - pass
     - alone, passed with the netlist of the present RTL (62,790 cells)
   * - acf_rx_deframer
     - 63,467
     - ``m_gcc_tvalid`` and the status and event outputs to the control unit
     - pass
     - alone, passed with the netlist of the present RTL (63,502 cells)
   * - acf_client_rx
     - 80,042
     - ``m_client_tvalid``
     - pass
     - alone, passed
   * - acf_fm_bank
     - 10,706 and one RAM macro
     - ``bank_state``, ``bank_inflight``, ``bank_ram_en``, ``bank_ram_we``
     - pass
     - no
   * - acf_delay_line
     - 38,170 and 40 RAM macros
     - ``delay_buffer_valid``, ``delay_buffer_load``
     - pass
     - no


The RAM model replaces the word on a write and holds ``rd_out`` while ``ce_in`` is
low. The PDK's own model ORs the write data into the old word and drives X when
not enabled. The X check of ``acf_fm_bank`` also passes with the PDK's model
(its timing block removed, which Icarus cannot parse), because none of the
checked outputs depends on the read data.

Planted netlist fault
---------------------

A planted netlist fault is a deliberate test bug that shows the gate-level
run can fail. ``make gls`` applies the sed script of ``GLS_FAULT_FILE`` to a
scratch copy of the netlist of ``GLS_FAULT_UNIT``, swaps the copy into
``tb_top`` alone and requires ``rx_clean_w2`` to fail. A script that changes
nothing, a missing netlist or a build error fails the check.

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Netlist
     - Change
     - Test
     - Result
   * - acf_iter_sched, unmodified
     - none
     - ``rx_clean_w2`` (seed 21)
     - passed, 257 checks, 5,268 client word cycles
   * - acf_iter_sched, scratch copy
     - D input of the ``sched_window_close[0]`` flop inverted
       (``dv/tests/cases/gls_fault_iter_sched.sed``)
     - ``rx_clean_w2`` (seed 21)
     - failed, as it must, on an assertion of ``acf_rx_timing_chk``

The run was made with ``GLS_UNITS=acf_iter_sched GLS_TOP_UNITS=acf_iter_sched
GLS_STEPS=top`` on the RTL of commit c819191, each build about 370 s.

Large units in the top-level testbench
--------------------------------------

The large units in the table below were swapped into ``tb_top`` one at a
time, each with the netlist that ``make synth``'s unit rule mapped from the
same RTL, and ``rx_clean_w2`` (seed 21) compared every client word with
the model. You run one unit this way with::

   make gls GLS_STEPS=each GLS_EACH_UNITS=acf_close_store GLS_HIER="acf_close_store"

A module named in ``GLS_HIER`` is verilated and compiled on its own into a
library, and every instance of it in ``tb_top`` calls that library, so the 16
lanes, the 7 set memories and the 80 flip-map banks are each compiled once. The
closing store and the output merge, which occur once, were built this way too,
which keeps their verilation apart from that of the testbench. The flip map's
own netlist is verilated with ``tb_top``, and its banks come from the
``acf_fm_bank`` library. Verilator's own ``--hierarchical`` option cannot be
used with ``tb_top``, because it elaborates each block together with the
testbench packages, and Verilator refuses their delays in a library built with
``--timing``. The lane is mapped with
``TAG_W = 6``, so the script declares that parameter on its netlist and stops
at elaboration if the RTL overrides it with another value.

The script leaves out every checker that is bound into a swapped unit or reads
its internal signals by name, because the netlists keep no internal names.
With the set memories, it drops the stored-syndrome checker, so that run will
report no checked slots (this path has not run yet). With the output sequencer of the first table,
it drops the window memory checker. The comparison of the client words with
the model and the receive timing checker at the top are kept for every unit.

Build times and peak memory are those of the whole process tree of each
build, measured by ``make gls`` with three or four parallel jobs on a shared
machine. Every run below that passed had 240 checks passed, 0 failed and 5,268
client word cycles checked. The test itself ran in 13 to 25 s.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Instances
     - Library build
     - ``tb_top`` build
     - ``rx_clean_w2`` (seed 21)
   * - acf_dec_lane
     - 19,946
     - 16
     - 71 s, 1.2 GB
     - 369 s, 3.3 GB
     - passed
   * - acf_fm_bank
     - 11,277 and one RAM macro
     - 80
     - 56 s, 1.3 GB
     - 412 s, 2.9 GB
     - passed
   * - acf_flip_map
     - 83,405 and 80 banks
     - 1, banks from the ``acf_fm_bank`` library
     - none, netlist in ``tb_top``
     - 770 s, 7.2 GB
     - passed
   * - acf_close_store
     - 124,651
     - 1
     - 735 s, 4.7 GB
     - 312 s, 3.4 GB
     - passed
   * - acf_out_merge
     - 107,705
     - 1
     - 403 s, 3.7 GB
     - 592 s, 3.3 GB
     - passed
   * - acf_set_mem
     - 164,958
     - 7
     - stopped at 12.6 GB (see below)
     - not run
     - not run

The first ``acf_fm_bank`` build stopped at its final link, because the script
then passed the library by a relative path. With the path fixed, ``make gls``
built it again in 111 s from the cached objects, and the test passed. The build of the
``acf_set_mem`` library was stopped after 19 minutes with 90 of its 120 C++
files compiled, because it had reached about 12.6 GB: Verilator stays resident
at 3.7 GB while it compiles, and one compiler took 6.1 GB. To run it within
9 GB, you must verilate and compile in two steps with fewer jobs. The encoder,
the frame aligner, the syndrome generator and the three acceptance stages were
not swapped into ``tb_top``, because there was no time left. Each of them can be
built as a library in the same way, but has more cells than the set memory
(the ranking stage has 791,775), so each needs a longer build.

The X check from reset (``make gls GLS_STEPS=x GLS_UNITS=...``) ran on the
large units in the table below, each with the outputs that ``run_gls.sh``
lists for it. A scratch copy of the lane netlist with its reset pins tied off
fails the check with 11 errors, one of the closing store with 10 errors and
one of the frame aligner with 856 errors.
The acceptance cycle (``acf_accept``) is combinational and has no X check.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs checked
     - X check
   * - acf_dec_lane
     - ``lane_out_valid``, low in reset
     - passed
   * - acf_accept_group
     - ``group_rank_valid_q1``, low in reset
     - passed
   * - acf_close_store
     - ``window_upd_cs_free``, ``window_upd_cs_rows``, ``window_upd_cs_set``
     - passed
   * - acf_out_merge
     - as in the table above
     - passed
   * - acf_frame_aligner
     - ``align_gen_primer``, ``align_ctl_state``, ``align_ctl_in_frame``, ``align_ctl_lof_event``, all but the state low in reset
     - passed
   * - acf_set_mem
     - ``mem_nonzero`` (low in reset), ``mem_read_data``
     - not run: Icarus had not finished elaborating the netlist after 1,183 s (1.2 GB), and was stopped
   * - acf_stc_encoder
     - valid and start-of-frame bits of ``encoder_line_word``, valid low in reset
     - not run: Icarus had not finished elaborating the netlist after about 9 minutes, and was stopped when the machine ran short of memory
   * - acf_syn_gen
     - valid bit of ``gen_upd_write``, ``gen_sched_write_next``, ``gen_sched_block_start``, the first and last low in reset
     - not run: Icarus had not finished elaborating the netlist after about 7 minutes (2.1 GB), and was stopped
   * - acf_flip_map, acf_accept_rank
     - listed in ``run_gls.sh``
     - not run, for lack of time


Layout
======

Each unit is placed and routed on its own with the stock OpenROAD flow for
ASAP7. One flow configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/acf.sdc``) serve every unit, and the unit name and its parameters
are passed in by ``make pnr``. The flow synthesizes the unit again from the RTL
with slang and the RAM macro defined, so its cell counts differ from those of
``make synth``. ``dv/scripts/pnr_report.py`` reads the flow's reports of each
unit into the table below and fails on a missing or unparsed report.

The clock is 3.0 ns. Every input has a maximum delay of 600 ps and a minimum
of 20 ps, and every output a maximum of 600 ps and a minimum of 0 ps, which
leaves 20% of the period to the neighbouring unit on each side. Three kinds of
port differ, because they are ends of paths whose gates lie in the unit at the
other end or in both units (architecture document, section Timing between
units). Inputs named ``*_early`` are registered at once and have a maximum
delay of 2,500 ps. The registered outputs ``ctl_rx_srst``,
``ctl_rx_srst_next``, ``ctl_core_w``, ``ctl_core_w_loaded``,
``align_ctl_in_frame``, ``deframer_ctl_frame_start``, ``gen_sched_write_next``
and ``gen_upd_write`` have a maximum output delay of 2,500 ps. The ports of
the link entries in ``syn/pnr/links.tcl`` get a maximum output delay of
3,000 ps less the entry's time at the driving unit, and a maximum input delay
of the entry's time plus 100 ps at the loading unit. The constraint file stops
with an error when an entry names a port that the unit does not have. The
flow's final report writes the worst setup slack through the ports of each
entry (``6_link_slack.rpt``), and ``pnr_report.py`` lists it. ``rst_n`` is
timed like the other inputs, because it leaves a reset stage on ``clk``. The
port delays are counted from the clock at one flop of the unit
(``-reference_pin``), because every input leaves a flop of a neighbouring unit
and every output enters one, on the same balanced clock tree. Counted from the
clock port, the unit's own insertion delay showed up as hold violations at
every input register (-320 ps at acf_lane_read_mux) that the chip never has.
Slack is taken after detailed routing with extracted parasitics, at the slow
corner (WC: SS, 0.63 V, 100 C) and the fast corner (BC: FF, 0.77 V, 25 C). A
unit is done when every net is routed, the router reports no DRC violation,
and setup and hold slack are not negative at both corners. Cells include the
tap, tie and buffer cells that the flow adds, but not the fill cells. Slack is
in ps.

The RTL commit column gives the last commit of ``rtl/`` that the layout was
run on, which ``make pnr`` writes into the unit's folder when the flow
finishes. Every row was compared with the RTL of commit 0d77478. The files
that slang elaborates for the unit (its modules and the packages they import)
were compared with ``git diff`` between the row's commit and 0d77478, outside
the repository. No file changed for acf_dec_lane, acf_tx_framer,
acf_iter_sched, acf_ctl, acf_lane_read_mux, acf_line_stage, acf_fm_read and
acf_fm_bank. The files of acf_chan_track, acf_accept_fm_port,
acf_accept_fm_mux, acf_accept_word_mask, acf_accept_syn_mux,
acf_row_xor_tree_unit, acf_chan_fifo, acf_col_acc_bank, acf_scrambler and
acf_gcc_rx_fifo changed up to commit 1941087 in comments, register names,
package definitions that they do not use and a size parameter whose full-size
default keeps the logic, and none changed after it. Each of these units was
proved equal to its elaboration at 1941087, with the row's parameters, by a
Yosys miter and ABC's ``dprove``, also outside the repository. The other rows
were run on 0d77478.

The constraint file gained the link budgets, and the wire allowance of the
``*_early`` inputs and the registered outputs, after the older rows were run.
The units that have such ports were laid out again with the present file:
acf_fm_bank, acf_fm_read, acf_syn_queue, acf_block_table, acf_out_seq,
acf_align_fsm and acf_accept_group. acf_iter_sched, acf_ctl,
acf_lane_read_mux, acf_tx_framer and acf_line_stage were timed again on their
routed layouts with ``make pnr-retime`` and the present file, and the table
gives those figures. The row of acf_accept_rank was laid out on 1941087 with
the file as it was before, which gave its ``*_early`` inputs 100 ps more. Its
layout on 0d77478 with the present file reached the second iteration of
detailed routing and was stopped so that the CI run had the machine alone, so
that row does not show the present constraints. The units of the other rows
have none of these ports, so their constraints are the same as now.

The slack through the ports of each link entry, from ``6_link_slack.rpt``, is
below for every laid-out unit that has such ports. The time is the settle time
at an output and the arrival time at an input. It is already part of the
worst slack in the table further down, and the slack at BC is larger in every
row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Time (ps)
     - WC setup slack (ps)
   * - acf_fm_bank
     - ``bank_out_forward``
     - 1,600
     - 195
   * - acf_fm_bank
     - ``bank_out_tag``
     - 1,600
     - 380
   * - acf_fm_bank
     - ``bank_state``
     - 1,000
     - 180
   * - acf_fm_bank
     - ``bank_port``
     - 2,100
     - 59
   * - acf_fm_read
     - ``bank_out_forward``
     - 1,700
     - 883
   * - acf_fm_read
     - ``bank_out_tag``
     - 1,700
     - 909
   * - acf_fm_read
     - ``map_ram_word``
     - 2,300
     - 1,247
   * - acf_fm_read
     - ``read_row``
     - 1,900
     - 918
   * - acf_fm_read
     - ``read_rotate``
     - 1,900
     - 797
   * - acf_syn_queue
     - ``queue_commit``
     - 600
     - 171
   * - acf_syn_queue
     - ``accept_queue_port``
     - 2,100
     - 358
   * - acf_block_table
     - ``table_read_info``
     - 1,900
     - 783
   * - acf_block_table
     - ``table_start``
     - 2,300
     - 401
   * - acf_out_seq
     - ``seq_read_early``
     - 1,800
     - 698
   * - acf_out_seq
     - ``seq_start``
     - 2,200
     - 993
   * - acf_lane_read_mux
     - ``mem_read_data``
     - 2,000
     - 643

``make pnr-retime UNIT=...`` times a routed unit again with the present
constraints. ``PNR_INPUT_MAX`` raises the input budget of the unit's ports,
and ``PNR_LINK_SHIFT`` takes the given time from the unit at each of its link
ports. Each was run once past the measured slack and failed, and
``pnr_report.py`` reported each unit as a miss:

- acf_iter_sched with 2,000 ps of input budget (worst input path 1,189 ps at
  WC, through the scheduler to ``sched_upd_issue_valid_early``) failed by
  211 ps at WC.
- acf_ctl with 1,800 ps (970 ps at WC, from the APB inputs to ``prdata``)
  failed by 230 ps.
- acf_fm_bank with a link shift of 100 ps (59 ps at WC, from ``bank_port``)
  failed by 41 ps.

This shows that the layouts bound the paths from the block's APB ports,
through the scheduler and along the link budgets with the stated figures.
The architecture document and the README list what the unit layouts leave
unbounded.

acf_chan_fifo is a submodule of the transmit slot
selection, acf_chan_track and acf_gcc_rx_fifo of the receive deframer, and
acf_align_fsm of the frame aligner. The encoder's and generator's row trees
(acf_stc_row_rem and acf_syn_row) were also routed clean on 08a46a6, before
they were folded into acf_row_xor_tree, so they have no row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size run
     - RTL commit
     - Cells
     - Area (um^2)
     - Macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Nets routed / unrouted
     - DRC
   * - acf_chan_track
     - full
     - 08a46a6
     - 272
     - 29
     - 0
     - 2,061
     - 18
     - 2,244
     - 22
     - 237 / 0
     - 0
   * - acf_iter_sched
     - full
     - 1941087
     - 1,012
     - 104
     - 0
     - 1,189
     - 24
     - 1,523
     - 17
     - 914 / 0
     - 0
   * - acf_accept_fm_port
     - full
     - 08a46a6
     - 970
     - 77
     - 0
     - 1,346
     - 20
     - 1,590
     - 20
     - 1,137 / 0
     - 0
   * - acf_out_seq
     - full
     - 0d77478
     - 1,808
     - 199
     - 0
     - 440
     - 4
     - 472
     - 11
     - 1,695 / 0
     - 0
   * - acf_accept_fm_mux
     - full
     - 08a46a6
     - 1,070
     - 92
     - 0
     - 1,426
     - 87
     - 1,631
     - 53
     - 1,491 / 0
     - 0
   * - acf_syn_queue
     - full
     - 0d77478
     - 1,083
     - 149
     - 0
     - 171
     - 8
     - 416
     - 13
     - 1,015 / 0
     - 0
   * - acf_block_table
     - full
     - 0d77478
     - 1,176
     - 132
     - 0
     - 401
     - 6
     - 471
     - 12
     - 1,067 / 0
     - 0
   * - acf_align_fsm
     - full
     - 0d77478
     - 1,191
     - 128
     - 0
     - 363
     - 21
     - 439
     - 20
     - 1,222 / 0
     - 0
   * - acf_accept_word_mask
     - full
     - 08a46a6
     - 1,763
     - 187
     - 0
     - 1,428
     - 129
     - 1,627
     - 68
     - 1,659 / 0
     - 0
   * - acf_accept_syn_mux
     - full
     - 08a46a6
     - 3,786
     - 315
     - 0
     - 1,217
     - 132
     - 1,515
     - 75
     - 5,074 / 0
     - 0
   * - acf_ctl
     - full
     - 1941087
     - 7,668
     - 924
     - 0
     - 292
     - 17
     - 407
     - 15
     - 7,345 / 0
     - 0
   * - acf_row_xor_tree_unit
     - full
     - 9003b01
     - 9,180
     - 1,388
     - 0
     - 1,761
     - 67
     - 2,118
     - 44
     - 9,149 / 0
     - 0
   * - acf_fm_read
     - SEG_W 16
     - f341c40
     - 9,973
     - 1,036
     - 0
     - 797
     - 8
     - 960
     - 10
     - 11,469 / 0
     - 0
   * - acf_lane_read_mux
     - full
     - 1941087
     - 11,226
     - 1,143
     - 0
     - 416
     - 30
     - 456
     - 18
     - 13,433 / 0
     - 0
   * - acf_chan_fifo
     - full
     - 08a46a6
     - 14,617
     - 1,952
     - 0
     - 1,499
     - 29
     - 1,950
     - 18
     - 14,569 / 0
     - 0
   * - acf_col_acc_bank
     - COLUMNS 34 and ZERO_UNTIL_LOADED 1
     - 9003b01
     - 16,240
     - 2,277
     - 0
     - 1,497
     - 15
     - 1,963
     - 14
     - 15,452 / 0
     - 0
   * - acf_fm_bank
     - full
     - 9eaaae8
     - 16,248
     - 2,005
     - 1
     - 59
     - 1
     - 295
     - 7
     - 15,691 / 0
     - 0
   * - acf_scrambler
     - WORDS 2
     - 9003b01
     - 18,729
     - 2,651
     - 0
     - 1,267
     - 58
     - 1,863
     - 33
     - 16,739 / 0
     - 0
   * - acf_gcc_rx_fifo
     - full
     - 08a46a6
     - 22,516
     - 3,167
     - 0
     - 1,426
     - 15
     - 1,628
     - 15
     - 21,190 / 0
     - 0

   * - acf_accept_group
     - LANE_COUNT 2
     - 0d77478
     - 15,561
     - 1,798
     - 0
     - 443
     - 8
     - 471
     - 10
     - 15,006 / 0
     - 0
   * - acf_accept_rank
     - LANE_COUNT 2 and QUEUES 16
     - 1941087
     - 20,891
     - 2,750
     - 0
     - 514
     - 11
     - 555
     - 9
     - 19,994 / 0
     - 0
   * - acf_dec_lane
     - TAG_W 6, at 25%
     - c819191
     - 25,729
     - 2,668
     - 0
     - 435
     - 64
     - 1,449
     - 27
     - 24,194 / 0
     - 0
   * - acf_tx_framer
     - full
     - d46f477
     - 34,936
     - 5,753
     - 0
     - 1,137
     - 5
     - 1,651
     - 9
     - 34,098 / 0
     - 0
   * - acf_line_stage
     - WIDTH 448
     - 1941087
     - 29,774
     - 3,814
     - 0
     - 572
     - 5
     - 1,397
     - 7
     - 29,361 / 0
     - 0

Units whose pins need more die edge than their cells give are placed at a lower
core utilization, which the Makefile sets per unit with a reason. The units
below did not get through ``make pnr UNIT=<unit>``. The layouts ran two at a
time, smallest first, each with four threads, beside simulations of two jobs
or less. The detailed routers of the units with a low utilization took 6 to
10 GB each.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Unit
     - Furthest stage
     - Reason
   * - acf_retire_scan (6%)
     - detailed routing
     - first run on 9003b01. After global routing it has 8% of the core used, 19,942 routed nets, no overflow and no hold violation. The detailed router reached 60% of its first iteration with 1,926 violations and was ended by the kernel's out-of-memory killer at 10.1 GB while the flip-map bank's router (7 GB) ran beside it. An earlier run on an older RTL also reached detailed routing
   * - acf_tx_gearbox
     - detailed routing
     - first run, on 9003b01 at 40%. After global routing it has 36,974 cells, 41% of the core used, 27% of the routing resources, no overflow, 1,070 ps of setup slack and no hold violation. The detailed router ended its first iteration with 20,920 violations and was stopped early in its second, after 29 minutes, so that the CI run had the machine alone. It needs a lower utilization
   * - acf_slot_select (30%)
     - detailed routing
     - first run, on 9003b01. After global routing it has 52,008 cells, 32% of the core used, 14% of the routing resources, no overflow, 588 ps of setup slack and no hold violation. The detailed router was stopped in pin access for the same reason
   * - acf_gen_buffer
     - detailed routing
     - two runs on c819191 at 40%. After global routing it has 32,272 cells, 42% of the core used, no overflow, 959 ps of setup slack and no hold violation. The first detailed router was ended by the kernel's out-of-memory killer at 10.1 GB at 80% of its first iteration with 5,146 violations, beside another router and simulations. The second was stopped at 50% of its first iteration with 1,758 violations at 8.1 GB, so that the CI run had the machine alone
   * - acf_delay_line
     - detailed placement
     - two runs on c819191. With the macro placer, the power grid could not repair the 1.1 um channels it left between rows of the 40 macros (PDN-0179). With the macros stacked in columns at the core edge by ``syn/pnr/macro_edge.tcl``, the grid was built, and detailed placement failed to place 97 of the standard cells. The macros take 111,720 um^2 of the 116,959 um^2 of cells and macros
   * - acf_rx_deframer
     - not run
     - not reached in the order of size. 37,580 generic cells at full size (``make pnr-count``)
   * - acf_out_merge (SEGMENTS 2)
     - detailed routing
     - first run, on c819191. Ended by the out-of-memory killer at 23.9 GB at 20% of the first iteration (no violations so far), with the receive client adapter's router beside it
   * - acf_client_rx (IN_WORDS 1)
     - detailed routing
     - first run, on c819191. 7,922 violations at 80% of the first iteration, at 20.0 GB. It was stopped when it left under 1 GB for the rest of the machine, and the kernel's out-of-memory killer ended it
   * - acf_frame_aligner (OFFSETS 128)
     - detailed routing
     - first run, on 1941087 with the constraint file before the link budgets. Global routing routed 52,987 nets. The detailed router ended its first three iterations with 10,696, 1,845 and 1,194 violations and was at 948 in the fourth, at 14.9 GB, when it was stopped, because the ranking stage's router beside it had left the machine under 1 GB. An earlier run in the same round was stopped at the start of detailed routing for the same reason, with the line stage's router beside it
   * - acf_set_write, MEMS 3 and BANKS 32 (5%)
     - not run
     - moved to the end of the order, because its 8,547 pins need a die as spread as that of the retire scan, whose router ran out of memory. 19,973 generic cells (``make pnr-count``)
   * - acf_set_mem, BANKS 32 and WORDS 4
     - detailed routing
     - first run, on c819191. The first iteration ended with 1,606 violations, and the out-of-memory killer ended the router at 15.0 GB at the start of the second, with another router beside it. 26,385 generic cells (``make pnr-count``)
   * - acf_close_store, DEPTH 4 (25%)
     - detailed routing
     - first run, on c819191. Ended by the out-of-memory killer at 15.4 GB at 50% of the first iteration with 9,540 violations, with another router beside it. 29,290 generic cells and 3,431 pins (``make pnr-count``)
   * - acf_accept, LANE_COUNT 2 and QUEUES 16 (5%)
     - not run
     - added to the list, not yet laid out. 37,059 generic cells and 10,717 pins, of which the flip-map port outputs are 5,320 (``make pnr-count``). The full-size count did not finish in 35 minutes

A unit that needs a wrapper for layout has one in ``syn/`` under its own name,
which the flow configuration and ``make pnr-count`` read with the RTL.
acf_row_xor_tree_unit gives the row tree the masks of the syndrome generator,
the wider of its two users.

The units above 40,000 cells have not been taken through the flow. Each has to
be laid out as its submodules or at a reduced size through a parameter that its
RTL already derives its structure from. Counts marked "about" are Yosys generic
gate counts, which were close to the flow's count before clock tree synthesis
where both exist. You get the generic count of a unit at the parameters of its
layout with ``make pnr-count UNIT=<unit>``, and at full size by adding
``PNR_PARAMS_<unit>=`` to the command line. The counts in the table below come
from that target. Every size parameter defaults to the full size, so the design
does not change with it. For the acceptance stages this was checked outside the
repository on the Yosys netlists before technology mapping, at full size, against
the RTL before the parameters. acf_accept_group, acf_accept and the submodules
give the same netlists, acf_accept_fm_mux an equivalent one. acf_accept_rank
gives the same netlist except for the names of internal nets, and its
equivalence check ran out of memory at 11 GB.

A layout at reduced size is not a layout of the unit. It shows that the
unit's structure places, routes and meets timing with fewer of its repeated
parts, and the full unit still has no layout of its own.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Way to a layout
   * - acf_client_tx
     - 50,387 cells. Split into the slot selection (acf_slot_select, 25,838 cells with the channel FIFOs) and acf_tx_gearbox (24,562 cells), both in the list at full size. acf_chan_fifo is routed
   * - acf_rx_deframer
     - 37,580 cells, under the limit by this count (63,502 after mapping in ``make synth``), so it is in the list at full size. Every submodule is routed except acf_scrambler (WORDS 2), whose detailed routing needs about 8 GB, so the deframer needs at least as much
   * - acf_client_rx
     - IN_WORDS 1, one row pair a cycle: 32,040 cells, against 49,941 with two (acf_rx_gearbox alone 47,233). In the list
   * - acf_frame_aligner
     - OFFSETS 128 of the 1,280 offsets, for the marker search and the window shift: 32,215 cells. In the list. acf_align_fsm is routed. The marker search alone has 23,566 cells at 192 offsets, 39,009 at 320 and about 215,000 at 1,280
   * - acf_stc_encoder, acf_syn_gen
     - acf_col_acc_bank at COLUMNS 34, which is the encoder's parity bank, and acf_row_xor_tree through its wrapper acf_row_xor_tree_unit, both in the list. At 606 and 640 columns the bank is about 165,000 cells
   * - acf_set_mem
     - BANKS 32 and WORDS 4, in the list. The module parameters default to SET_BANKS and SET_BANK_WORDS of the core package. At the full 64 banks of 10 words the memory has 117,515 cells
   * - acf_set_write
     - MEMS 3 and BANKS 32, in the list. The module parameters default to SET_MEMS and SET_BANKS. At full size the unit has 90,686 cells and 27,523 pins
   * - acf_accept_group, acf_accept_rank, acf_accept
     - LANE_COUNT 2, one lane pair, and QUEUES 16 of the 128 syndrome queues for the ranking stage and the acceptance cycle, in the list. At this size they have 11,787, 22,498 and 37,059 generic cells (``make pnr-count``). With all 128 queues at 2 lanes they have 14,197 and 29,869 pins. The module parameters default to LANES and SYN_QUEUES, and the lane count also sets the flips, the lane pairs and the flip-map rows and banks. At full size the group stage has 194,101 cells and 8,173 pins. ``make pnr-count`` did not finish the other two at full size, because ABC was still running after 35 minutes on their own logic, which it receives as 1,299,731 generic gates in the ranking stage and 294,445 in the acceptance cycle, besides their submodules. The flip and group types of the update-path package keep their mask of 16 lanes and their index widths at the reduced size, so a reduced stage carries unused mask bits on its pins and places a backward flip in the flip-map word by the issue index as at 16 lanes. Its layout shows the structure of the stage, not a working decoder of 2 lanes
   * - acf_close_store
     - DEPTH 4, in the list. The module parameter defaults to CS_DEPTH. At the full depth of 16 the store has 122,329 cells
   * - acf_flip_map
     - its 80 acf_fm_bank instances and its read side acf_fm_read, which holds the row and column selects and the segment multiplexers. acf_fm_read is in the list at SEG_W 16. At the full segment of 256 bits it has 207,937 cells and 46,187 pins. What remains in the flip map itself is the row read decode and its 144 flops
   * - acf_line_stage
     - WIDTH 448 bits of the line word: 34,111 cells, against 86,703 at 1,280. In the list
   * - acf_out_merge
     - SEGMENTS 2 of the five 256-bit segments of a row pair: 27,900 cells, against 69,385 with five. In the list

Proofs and mutants
==================

``make formal`` proves the two request stages and the syndrome side of the
acceptance at 2 lanes, k-induction of depth 1 with Bitwuzla in 30 to 90 s each.
The mask job ``acf_accept_masks`` had not closed after 1,350 s on the shared
machine (955 s of process time) in its second attempt, and is kept in
``dv/formal/open_jobs.txt`` for ``make formal-open``. Its planted fault F7 is
caught by a bounded run of depth 5, and the checker ``acf_accept_chk`` holds the
same properties as assertions in every ``dec_core_*`` test. ``make
formal-faults`` was last run on the four acceptance faults (F7 to F10, each
caught), not over the whole table.

M26 is waived as equivalent in ``dv/mutants/waived.tsv``. Its miter (``make
mutant-equiv``) asserts in every cycle that both copies hold the same error
offset and positions and that the offset is at most 65,535, which by hand makes
the step inductive at depth 1. It assumes that a transmit stream starts at word
0 or in TX_SRST after a reset, and it now pairs the line register's new load
flag of the two copies. The base case passes. The induction step had not
finished after 30 minutes of Yices.

Continuous integration
======================

A clean clone of main ran ``.ci/run`` with an empty HOME on the 8-core
machine with nothing heavy beside it, and every check passed in 1,567 s with
12,173 s of CPU in its steps.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall (s)
     - CPU (s)
   * - ``make lint``
     - passed
     - 174
     - 151
   * - ``make elab``
     - passed
     - 267
     - 274
   * - ``make formal``
     - 10 proofs passed
     - 104
     - 104
   * - ``make test``
     - 225 tests passed, none known to fail
     - 1,552
     - 8,251
   * - ``make mutants``
     - 30 of 30 killed
     - 1,157
     - 3,385
   * - ``make coverage``
     - 99.9% of 2,914 lines, 99.5% of 810 branches, 48 of 48 cover properties and every bin that is not excluded
     - 9
     - 9

``dv/tests/durations.txt`` holds the CPU seconds of each test of this run. The
last run on 2 cores (``taskset -c 0,1``, 177 tests) passed in 5,132 s. The
present list has not been timed on 2 cores. It takes 12,173 s of CPU on 8 cores
against 10,175 s in that run.

