=============
Design review
=============

The plan was reviewed before design work by reviewers who saw only the
requirements and the plan. Each finding below has a concrete failing case,
and the plan was changed for it. A second reading of the plan against the
requirements added the cases marked SR. The last column names the test or run
that would fail on the old plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A 16-bit burst along one row gives 16 column codewords one error each at the same row, so all their crossing updates aim at one queue. With a queue depth of 4, most lanes were deferred and 11 bits stayed wrong at W = 2.
     - Data corruption
     - Queue entries merge per target word, within an issue cycle and with entries already queued. Acceptance counts entries, and flip-map segment banks rotate with the row pair.
     - Model only: ``rx_model_burst_16``, ``rx_model_burst_96`` and ``rx_model_burst_640`` correct every burst with no deferred lane for W = 2 to 6 when the bursts are in non-adjacent blocks. At W = 2 two bursts in adjacent blocks leave their crossing bit. At the RTL, ``dec_core_burst_16_w2`` and ``dec_core_burst_640_w6`` match the model in every cycle, ``dec_core_burst_16_adjacent_w2`` places bursts in adjacent blocks with and without a crossing and in separate blocks and leaves only the crossing bit, and ``rx_burst_*`` run end to end at W = 2 and 6
   * - DR-2
     - At W = 2 a slot-0 flip into row pair 0 of the outgoing block had its flip-map word read, but its write was pushed one cycle by the output read. The output saw the old word and no queued entry.
     - Data corruption
     - The output merge also forwards a read-modify-write that has read its word and not yet written it.
     - ``window_mem_queues`` and ``window_mem_dense`` place flip-map updates just before the output reads of their block and require reads that forward in-flight and queued entries, checked against a queue model. ``dec_core_inflight_w2`` places slot-0 flips whose read-modify-write reads one and two cycles before the output read of their row pair, and one still queued at the read, against the model in every cycle
   * - DR-3
     - A slot-0 flip into the outgoing block has its crossing codeword in set m-W, which the plan had already dropped, so that stored syndrome no longer matched the data.
     - Invariant broken, wrong m_client_tuser
     - Seven set memories. Set m-W retires after slot 0 has drained, is scanned once for the uncorrectable count and m_client_tuser, and is then freed.
     - Model only: the ``rx_model_ratio_*`` tests check the syndrome invariant over every stored set including the retiring one. At the RTL, ``dec_core_ratio_*`` compare the uncorrectable count and flag with the model in every cycle
   * - DR-4
     - The first block after lock has no previous block, so its row codewords were delivered undecoded, with about 60 errors at 1e-3.
     - Corrupted frame at every lock
     - The first block after sync only primes the column partials and is never output.
     - ``syn_gen_random`` checks that the primer block writes nothing, and ``rx_model_flush`` that the first delivered frame is the second block after sync in the model. ``dec_core_relock`` checks loss of frame and soft reset in mid-frame and the next lock against the model at the RTL. At the top level, ``rx_first_frame`` locks from reset, after RX_SRST and after a loss of frame, and checks that the first 300 client words each time are the slots of the frame after the sync frame, taken from the line
   * - DR-5
     - Raising W during a catch-up needed 2,265 row pairs of a 2,048-row-pair delay line (6 to 5 to 6), and 4 to 2 to 3 left the latency 618 cycles above target.
     - Data loss and duplication
     - One rule for every change of W. At each frame boundary the output pauses below the target latency and catches up above it, so the latency never exceeds the W = 6 figure.
     - Model only: ``rx_model_wseq_*`` reproduce the table in the architecture document with no row pair lost or repeated. At the RTL, ``dec_core_wseq_6-2`` and ``dec_core_wseq_4-2-3`` match the model in every cycle, and ``rx_w_change_6_2``, ``rx_w_change_2_6``, ``rx_w_change_6_5_6``, ``rx_w_change_4_2_3`` and ``rx_w_change_random`` carry W changes end to end through the transmitter and receiver with no word lost or repeated
   * - DR-6
     - In 4x100G with receive FEC bypass at 1e-6, one flipped channelization bit sent a whole frame to channel 0 about twice a second.
     - Data leaks between channels
     - Changes are announced in band for three frames with the frame at which they take effect. The receiver switches only on two identical announcements.
     - ``deframer_mode_errors`` at the deframer: single errors in every mode ID bit never change the demultiplexing. A single error in the middle announcement frame breaks both pairs and delays the change by two frames through rule 3. ``rx_chan_mode_errors`` repeats this end to end with receive FEC bypass, and no word is misrouted
   * - DR-7
     - After 2x200G to 1x400G, FIFO 1 stayed full, the next word for channel 1 held tready low and FIFO 0 ran dry.
     - Transmit hang
     - A change flushes the FIFOs of channels that lose their slots, and words for inactive channels are accepted, dropped and counted.
     - ``tx_chan_change`` and ``tx_inactive`` in the top-level testbench, and ``rx_chan_inactive`` end to end through the receiver
   * - DR-8
     - A receive soft reset dropped m_gcc_tvalid in the middle of a transfer.
     - AXI4-Stream violation
     - A byte already offered on m_gcc stays valid until taken. Only rst_n clears it.
     - ``deframer_gcc_srst`` at the deframer, with the handshake checker bound. At the top level, ``ln_tx_srst``, ``ln_rx_srst`` and ``ln_rst_n`` watch every port in every cycle through each reset and its release. The same watch found that a byte loaded on the edge that starts RX_SRST was offered in the first reset cycle, and ``deframer_gcc_srst`` now starts RX_SRST on such an edge with the sink always ready
   * - SR-1
     - A receiver that misses the three announcement frames, or locks while the far end already runs 2x200G, stays at 1x400G for good and sends every word to channel 0.
     - Data leaks between channels
     - The current channelization is sent in every frame beside the announcement. The receiver adopts it on the first frame after lock and whenever three frames in a row agree on a new value.
     - ``deframer_chan_relock`` at the deframer: lock onto a 4x100G stream, and announcements lost out of frame and in errors. End to end, ``rx_chan_lock_after`` and ``rx_chan_lock_during`` release the receiver after and during an announcement, and the first delivered frame is in the announced channelization
   * - SR-2
     - Receive writes wait for a receive frame boundary, so a limit T written while the aligner hunts never takes effect, and the receiver can never relock.
     - Receiver stuck out of frame
     - While the receiver is out of frame or in reset, its shadow copies load every cycle. Soft reset bits have no shadow.
     - ``rx_limit_hunt`` at the top level
   * - SR-3
     - When W falls from 6 to 2, the four sets dropped at once are never the retiring set, so their blocks leave with no uncorrectable scan, no tuser and no count.
     - Errored frames not marked
     - Every dropped set is scanned before its memory is reused, and its flag stays with its block until the block is output.
     - ``dec_core_shrink_fail_6-2``: W falls from 6 to 2 with error squares that the code cannot correct in the five dropped blocks, whose sets hold 4, 8, 12, 16 and 20 uncorrectable codewords. Each of those frames, and the next one with 12, is flagged with its own count, equal to the model in every cycle
   * - SR-4
     - During a catch-up a later slot flips a bit of a block whose set was already scanned and freed, and the crossing update lands in a memory about to be reused.
     - Data corruption
     - In every epoch B_(m-W) and every older block close once slot 0 has decided its flips, even when their output starts later.
     - ``dec_core_catchup_6-4``: after a 6 to 4 change, slot 0 of four epochs in catch-up makes 12 flips each into the block behind the retiring one. The output matches the model with no residual bit, and the invariant checker finds no write to a freed set
   * - SR-5
     - Lanes 0 and 1 of one issue cycle target word X of a full queue that does not hold X. Lane 0 is deferred, and lane 1 was accepted by merging into the entry that lane 0 never made.
     - Lost syndrome update
     - Acceptance counts, per queue, the distinct words not yet queued that this lane and every lower lane request, and accepts the lane only if they all fit.
     - ``rx_model_accept`` in the model. At the RTL, ``dec_core_accept_w2`` places six cases against the model in every cycle (three forward groups in one queue with a primer flip in the deferred lane, three backward groups in one syndrome queue, a rank-1 group deferred by occupancy at free = 1, a lane-pair flip-map group that appends one bit, a forward group deferred whole for its flip-map bank, and lanes 0 and 1 aiming at one word of a full flip-map queue), and DEFERRED is 1, 4, 4, 1, 2 and 2 in those cycles

Review of the pipelined acceptance
==================================

Acceptance was later split into two request stages and one acceptance cycle,
with groups of flips judged by rank against the queue occupancy and a
flip-map merge into the tail entry only, so that it closes timing at 3.0 ns.
The changed schedule was reviewed by a reviewer who saw only the requirements
and the changed specification. The cases marked AR are the faults found, and
the specification was changed for each before its RTL landed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - AR-1
     - Line errors every 1,280 bits put one error at column 639 of every odd row. Each forward flip was its own syndrome group, so eight groups a cycle aimed at one forward queue that takes two, and 71 bits a frame stayed wrong at W = 2. A 16-row column burst left 4 bits.
     - Data corruption
     - Forward flips of one issue cycle at the same position form one syndrome group, as backward flips do. A syndrome group is accepted whole when it and the flip-map groups of all its flips fit, so its value is known before the acceptance cycle.
     - ``rx_model_period_1280`` and ``rx_model_column_16`` correct every bit with no deferred lane for W = 2 to 6, and ``rx_model_accept`` checks the merged forward group and its deferral when one member's flip-map bank is full
   * - AR-2
     - A flip-map group that matches the tail but is deferred by its syndrome group left it open whether the group above it counts the merge, so the model and the RTL could differ.
     - Ambiguity
     - m counts a lower-ranked group with merge set, whether or not its flips are accepted.
     - ``rx_model_accept``, case "merge below an append"
   * - AR-3
     - A lane with a dropped flip (closed block) counted as deferred, which at W = 2 raised DEFERRED in nearly every noisy slot.
     - Wrong counter and interrupt
     - Only eligible flips can be deferred. Dropped and primer flips never are.
     - ``rx_model_ratio_*`` report no deferred lane at W = 2 although later slots drop flips every epoch
   * - AR-4
     - The text called every flip of an open block "applied", so the second invariant, read literally, failed whenever a flip was deferred.
     - Invariant wording
     - Flips of an open block are eligible, and the invariants are stated over accepted flips.
     - The crossing and own write-back checks of the model run in every ``rx_model_*`` test
   * - AR-5
     - A syndrome queue pops whenever it holds an entry, so with free = DEPTH - occ it never held more than three entries, the planned full-queue case could not occur, and a fourth entry of flops was never used.
     - Test plan gap, unused storage
     - free counts the head that leaves in the same cycle, and the test plan cases were rewritten to reachable states.
     - ``rx_model_accept``, cases "full forward queue" and "one free syndrome entry"
   * - AR-6
     - A flip of slot 0 into B_(a_m - 1) that is deferred is dropped in every later slot of the epoch, because its block has closed, so it is lost.
     - Residual error
     - Backward groups rank before forward groups in every flip-map queue, and in a closing slot a forward flip-map group leaves ``FM_KEEP`` entries free. That rule alone still lost closing flips, such as three closing flips into one flip-map bank in one issue cycle. A closing flip that the queues do not take is now kept in a closing store of ``CS_DEPTH`` = 16 entries and applied by the output merge when its row pair is read. A stored flip updates its own syndrome, and its crossing update stays pending because the crossing set retires, so the retire scan counts every row of the closing block that holds a stored flip. A closing flip is lost only when its closing rank reaches the free entries of the store, and it then counts as deferred.
     - ``rx_model_squeeze_1e-3``, ``rx_model_squeeze_4e-3`` and ``rx_model_squeeze_rows4_4e-3`` add clusters of stalled rows and trains of forward words and stalled rows into one flip-map bank to random errors, fail on any lost closing flip, and the model checks in every run that a closing flip is lost only when the closing flips of its issue cycle and the held entries exceed the store. ``dec_core_accept_w2`` makes slot-0 closing flips that a syndrome-queue port limit, a full syndrome queue and a flip-map queue filled by closing groups keep out of the queues. The 10 flips are stored and every bit is corrected, in the RTL and the model alike. ``dec_core_store_full_w2`` gives 16 lanes of one issue cycle two closing flips each in eight rows of one backward queue. The queue takes 8 flips, the store 12, and the 12 flips of closing rank 16 and above are lost in 6 deferred lanes. ``rx_model_accept``, case "closing store", checks the rank limit against the free entries
   * - AR-7
     - The deferred-lane output could be read as held between acceptance cycles, which would count one deferral many times.
     - Wrong counter
     - ``core_ctl_deferred`` is 0 in every cycle that does not follow an acceptance cycle.
     - The decoding-core testbench compares ``core_ctl_deferred`` with the model in every cycle
   * - AR-8
     - The slot-gap budget summed to 14 cycles, and the row-burst text named the wrong block.
     - Text error
     - The budget and the text were corrected.
     - None needed

Review of the held write-backs, the closing flips and the reset release
=======================================================================

Three later changes were reviewed together by a reviewer who saw only the
requirements and the changed specification: own write-backs held for one
cycle after the acceptance cycle, the acceptance rule for closing flips, and
the reset release through one register stage per unit with the aligner
ignoring line words received in reset. The reviewer found no fault in the
held write-backs. The cases marked RR are the findings, and the specification
was changed for each before the RTL landed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RR-1
     - After ``rst_n`` the text did not say whether the receive input register is reset. If it is, the first word the aligner searches is the one received in the cycle the block leaves reset, and a marker starting in the word before is found one frame later than the text states.
     - Ambiguity
     - The receive input register is a data register without reset that loads in every cycle, so the first word searched is the one on ``rx_line_data`` in the cycle before the block leaves reset.
     - ``rs_*`` and ``ln_rst_n*`` lock after ``rst_n`` against the aligner model at random offsets. ``cn_lock_rst_n_edge`` pulses ``rst_n`` six times and places the marker in the last word received in reset and in the first word searched, each within the word and across its end, and requires sync at the second marker from the first word searched
   * - RR-2
     - The conditions of Closing flips said a queue or bank "receives" closing groups. Counting only accepted groups, a third closing group deferred by the port limit of its syndrome queue met both conditions while the first was deferred by its bank.
     - Ambiguity
     - A group counts for its queue and its bank when it aims at them, accepted or not, as the rank counts it.
     - The model's closing-flip check counted every closing group aimed at a queue or bank, in ``rx_model_squeeze_1e-3`` and ``rx_model_squeeze_4e-3``. The closing store of AR-6 replaced the conditions and this check
   * - RR-3
     - The example of an unavoidable deferral named flip-map bank (0, 0) for every issue cycle, which holds only for c below 16.
     - Text error
     - The bank is (0, 16c div 256).
     - None needed
   * - RR-4
     - The text placed the retirement of the closing flips' crossing set in E_m + 52. After a decrease of W that set is scanned last, up to E_m + 56.
     - Text error
     - The crossing set is a_m - 1, which retires in epoch m after slot 0's commits.
     - None needed
   * - RR-5
     - The text of the flip-map bank checker kept the XOR of every mask accepted for a word without saying when it is cleared. A word reused seven blocks later would then be expected to hold the old mask.
     - Ambiguity in the checker text
     - The checker clears a word's XOR with its tag, on a block-slot clear and on a flush. The checker already did so, and the text now says it.
     - ``window_mem_*`` and ``dec_core_*`` run longer than seven blocks with the checker bound

Review of the closing store
===========================

The closing store was reviewed by a reviewer who saw only the requirements and
the changed specification. The cases marked CS are the findings. Each was
answered in the specification before the RTL was tested, except CS-4, which
is recorded and left as specified.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CS-1
     - A frame whose last errors were corrected by stored flips is marked uncorrectable and counted, because the crossing codeword of each stored flip keeps its term, and the interface specification did not say so.
     - Undocumented behaviour
     - The interface specification states that a row with a stored flip is always counted. Invariant 1 defines the syndrome of such a codeword as the stored word XOR the pending crossing terms of the store entries in its row.
     - ``dec_core_accept_w2`` and ``dec_core_store_full_w2`` compare every flag and count with the model, and the model and ``acf_syn_inv_chk`` check invariant 1 with the pending terms
   * - CS-2
     - A stored miscorrection flips an output bit while its crossing codeword never shows it, so the frame could leave unmarked.
     - Silent data error
     - The retire scan counts codeword p of set a_m - 1 as uncorrectable when its nonzero bit is set or a store entry of B_(a_m - 1) lies in row p. The store registers the mask of those rows in E_m + 48, before any of them is read.
     - The model applies the same rule, and the ``dec_core_*`` tests compare the counts with it. No test stores a miscorrection yet
   * - CS-3
     - Invariant 1 named the corrected block as the output merge forms it, but a store entry is freed when its row pair is read, so the check in E_m + 52 would miss it.
     - Wrong invariant
     - The corrected block includes every stored flip, also after its entry is freed, and ``acf_syn_inv_chk`` applies the stored flips of each acceptance cycle to its copy of the blocks.
     - ``acf_syn_inv_chk`` in ``dec_core_accept_w2`` (10 stored flips) and ``dec_core_store_full_w2`` (12)
   * - CS-4
     - The closing rank counts accepted closing flips too, so a flip can be lost while entries are free. With 16 lanes that each flip rows 0, 64 and 128 of one backward queue, only the flips of lanes 0 to 4 are stored.
     - Lost correction capacity
     - Not changed. Ranking only the refused closing flips needs a count over 48 flips after the acceptance decision in the acceptance cycle, whose timing has not been measured with it. The specification states the loss and this pattern.
     - ``rx_model_accept``, case "closing store", checks the rank against the free entries with an accepted flip of rank 0
   * - CS-5
     - After a decrease of W a closed block can wait several epochs for its output, and its entries lower the room of later closing slots. The text did not say so.
     - Missing statement
     - Closing flips states it.
     - None
   * - CS-6
     - The text left open whether a store write in a flush cycle survives the flush, and whether ``rst_n`` clears the store, which has its own reset stage.
     - Ambiguity
     - A flush and ``rst_n`` free every entry, a flush cycle stores no flip, and the reset distribution names the store's stage. The RTL already did so.
     - ``dec_core_relock`` and ``rx_model_flush`` flush the core, but no test flushes it with entries in the store
   * - CS-7
     - The pass condition of the queue-pressure case could not be derived from the rules once the conditions of the queue rule were gone.
     - Test plan gap
     - The case now states that no closing flip is lost with the seeds of the test list, and that the model checks the store's condition in every run.
     - ``rx_model_squeeze_1e-3``, ``rx_model_squeeze_4e-3`` and ``rx_model_squeeze_rows4_4e-3``
   * - CS-8
     - The lane order of the closing rank and the meaning of a nonzero syndrome in the interface specification were open, and no checker named the store.
     - Ambiguity
     - The closing rank is by ascending lane. The window memory checker holds a reference copy of the store and asserts its free count and the bits of every read.
     - ``dec_core_*`` tests with the window memory checker bound

Reading of the interface specification
======================================

The interface specification was read as a verifier would read it to write a
testbench, and its gaps were filled from the architecture document, the model
and the tests. Four behaviours found in that reading disagreed with the
specification. The cases marked IR are these, each with the directed test
that was written from the specification before the RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - IR-1
     - A PRE_FEC run opened and closed on the deframer's frame start, two cycles after the window outputs row pair 0, while the corrected counts arrive at the window output. A run counted row pair 2 of its first frame through row pair 1 of the frame after its last. Five flips in row pairs 0 and 1 of a run's first frame and three in those of the next frame gave PRE_FEC 3 instead of 5.
     - Wrong counter value
     - The corrected counts are delayed by the two deframer stages before they are summed, so a run opens and closes on row pair 0.
     - ``rx_bound_pre_fec``
   * - IR-2
     - A new RX_CFG.FEC_BYPASS applied to the output from the frame after its boundary, but MODE_MISMATCH and its interrupt compared the received flag of the boundary frame with the new value already, one frame early.
     - Wrong status and interrupt
     - The deframer compares the flag in the frame-start cycle, before the receive shadows load, against the value the output merge took for that frame. The model had the same fault and was fixed with it.
     - ``rx_bound_bypass``, ``rx_bound_shadow``
   * - IR-3
     - The testbench predictor loaded the receive shadows in the cycle row pair 0 leaves the decoder, two cycles before the cycle the specification now names. No test wrote a shadowed register in those two cycles.
     - Model fault
     - The predictor loads the receive shadows two cycles after row pair 0 leaves the window.
     - ``rx_bound_shadow`` writes RX_CFG.FEC_BYPASS and LINE_CFG.PRBS_CHK_EN from four cycles before to two cycles after the boundary
   * - IR-4
     - The specification holds the line PRBS generator and the error insertion in reset while TX_SRST is set, but the line stage kept both running across it, so after the release the errors fell at other bits than from a restart.
     - Wrong line stimulus
     - Both are held in their start state while TX_SRST is set.
     - ``tx_srst_line`` for the error insertion, ``tx_srst_prbs`` for the PRBS generator alone and with the error insertion. Where the generator replaces the marker of frame 0, the transmit scoreboard takes frame 0 from the reset timing of the interface specification

Review of the registered slot state
===================================

The slot state of the scheduler now leaves it from a register, with slot 0
formed a cycle ahead from ``ctl_core_w_next``. The change was reviewed by a
reviewer who saw only the requirements and the changed specification, after
the RTL was written and before it landed. The cases marked WA are the
findings. All three were faults of the text, and each was answered in the
specification. The RTL already clamped both inputs and took the effective
window for slot 0.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - WA-1
     - The text did not say that the path forming slot 0 clamps W. With W = 6 held and 7 given on both W ports, a slot 0 formed from the raw value would decode set m - 6, whose memory is the forming set's, while the epoch registers clamp to 6.
     - Ambiguous rule
     - The specification states that both paths clamp their input to 2..6 before they take the effective window.
     - The scheduler checker's slot 0 assertion clamps as the epoch registers do. No test drives a W outside 2..6 at the core's ports, because the shadow clamps it first
   * - WA-2
     - The checker rule read "slot 0 decodes the oldest set of the W taken in E_m", which is wrong in an epoch where the window grows (W from 2 to 6 with w_(m-1) = 2 decodes m - 2, not m - 5).
     - Wrong rule in the text
     - The rule is written as a_m = m - w_m + 1 with w_m = min(W, w_(m-1) + 1), which is what the checker asserts.
     - Scheduler checker in every ``dec_core_*`` and top-level test, ``dec_core_wseq_4-2-3`` and ``rx_w_change_2_6``
   * - WA-3
     - The text did not say that slots 1 to J_m - 1 take their sets from the epoch registers only. A design forming every slot from ``ctl_core_w_next`` would decode set m - 1 in slot 2 when the shadow loads 2 at E_m + 56 under W = 6.
     - Ambiguous rule
     - The specification states that only slot 0 uses ``ctl_core_w_next``.
     - ``rx_w_change_6_2`` compares every client word with the model

Review of the BEI sum
=====================

The transmitted BEI became the sum of the uncorrectable counts finished since
the BEI take of the last frame sent, so that the far end can add every count
once. The specification change was read by a reviewer who saw only the
requirements and the changed specification, before the RTL landed. Cases BS-1
to BS-7 were found in a first draft of the text, BS-8 to BS-15 in the text as
changed for them. Every case was a fault of the text, and each was answered in
the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - BS-1
     - The text claimed that the far end's BEI_ACC equals the local UNCORR. A far end that does not output a frame (out of frame, or frames of zeros, PRBS or line loopback) loses the counts it carried or adds words that are no counts.
     - Wrong claim
     - The specification says that BEI_ACC follows UNCORR only while the far end outputs every frame sent.
     - None, a statement about the far end
   * - BS-2
     - The reset table said that BDI and BEI report RX_SRST. Under the sum, BEI goes on carrying the counts finished before the reset.
     - Contradiction
     - The RX_SRST row says that BDI is one in the frames that report the reset.
     - ``gl_bei_sum_rx_srst``
   * - BS-3
     - A TX_SRST set around the take did not say which CTRL write cycle leaves the frame sent.
     - Ambiguous rule
     - The rule is given in the cycle c of the write. A write completing in T(f) or later leaves frame f sent.
     - ``gl_bei_sum_tx_srst``
   * - BS-4
     - The cycle in which a loss of frame stops the counting was not given, so a frame finishing just after the marker that declares the loss could be counted or not.
     - Ambiguous rule
     - The decoder is flushed in L(m) + 8 after that cycle's row pair has left it, so a frame with D(g, 319) <= L(m) + 8 is counted.
     - ``gl_bei_sum_lof``
   * - BS-5
     - The relation between BEI and UNCORR reads had no window, so a test could not tell a count sent early from one sent late.
     - Ambiguous rule
     - The BEI of a sent frame equals the increase of UNCORR first shown by reads in t(p) + 2 .. t + 1.
     - ``gl_bei_sum_*``
   * - BS-6
     - "A frame that finishes" in the take cycle could mean D(g, 319) = t or t + 1.
     - Ambiguous rule
     - A count added in t + 1, the take cycle, goes to the next frame.
     - ``ctl_bei_sum``
   * - BS-7
     - The T(f) of a frame that TX_SRST keeps off the line was not defined, so the condition on the reset window had no cycle.
     - Ambiguous rule
     - Replaced by BS-8.
     - ``gl_bei_sum_tx_srst``
   * - BS-8
     - With T(f) of a suppressed frame taken as T(f - 1) + 320, a reset from 9,981 to 9,990 after a frame at T = 9,680 made a phantom frame at 10,000 count as sent, so a count of 5 finished in 9,800 went to no frame.
     - Count lost
     - A frame is sent when the framer places its word 0 on ``tx_line_data``, p is the last frame sent in time order across TX_SRST, the framer takes nothing in reset, and a started frame is not sent when the write that sets TX_SRST completes in t + 1 .. T(f) - 1.
     - ``gl_bei_sum_tx_srst``
   * - BS-9
     - The meeting row sent the counts of a frame cut by TX_SRST to frame 0 after the release, but PRBS_GEN_EN written during the reset keeps frame 0 off the line.
     - Contradiction
     - The row sends them to the first frame sent after the release.
     - ``gl_bei_sum_loopback`` keeps the counts over PRBS and loopback frames. No test writes PRBS_GEN_EN during a TX_SRST
   * - BS-10
     - The text said that no frame finishes output in loss of multiframe, but frames with wrong counters are still output and counted.
     - Wrong statement
     - The sum is kept, and only frames that finish output add to it, also while BDI is one.
     - ``gl_bei_sum_*`` with the BDI check of every decoded transmit frame
   * - BS-11
     - "Outputs in full" disagreed with the count at D(g, 319), because RX_SRST set in D(g, 319) keeps the last words of a counted frame off ``m_client``.
     - Ambiguous rule
     - The count is defined by row pair 319 leaving the decoder.
     - ``gl_bei_sum_rx_srst`` writes RX_SRST in the cycle an uncorrectable frame ends
   * - BS-12
     - The overhead row "since the last frame sent" did not match the window (t(p), t], and "each count once" ignored saturation.
     - Wording
     - The row names the takes, and the text says "up to the saturation of the field".
     - ``gl_bei_sum_saturate``
   * - BS-13
     - A returned sum and a new count in one cycle had no row among the requests that meet.
     - Missing case
     - A row says that both add, saturating, so the order is free.
     - ``ctl_bei_sum``
   * - BS-14
     - The Resets text listed the framer among what TX_SRST clears, against the table that keeps the BEI sum.
     - Contradiction
     - The text excepts the BEI sum.
     - ``gl_bei_sum_tx_srst``
   * - BS-15
     - The flush cycle after a loss of frame was given only for BEI, though it also governs UNCORR, RX_FRAMES and ``m_client``.
     - Wording
     - Section Receive path gives it once for every count.
     - ``gl_bei_sum_lof``

Review of the registered flush and W sources
============================================

RX_SRST and the W of the next cycle now reach the scheduler from registers,
with a write to CTRL decoded in its APB setup phase, and the scheduler forms
the set-memory clears. The change was read, before the RTL landed, by a
reviewer who saw only the requirements and the changed specification. The
reviewer worked APB sequences, resets and W writes through it cycle by cycle
and found the flush in c + 1 and the next W correct in each. The findings
were faults of the text and of the port budgets.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RF-1
     - With 600 ps outside every port, a register in the control unit could take 2,400 ps to its port, the scheduler 1,800 ps and a flush register's load another 2,400 ps, 6,600 ps in all, although every unit met its own constraints.
     - Wrong timing inside the block
     - The layouts give every ``*_early`` input 2,500 ps of input delay and the registers that feed the scheduler's gates 2,500 ps of output delay, so the ends of each path that have no gates must fit in 600 ps with the wire (RL-4).
     - ``make pnr`` of the units with such ports (sign-off report, section Layout)
   * - RF-2
     - The output budget read as valid from 0 ps after the edge to 600 ps before the next one, which ``prdata`` cannot meet when ``psel`` arrives at 600 ps.
     - Wrong port timing
     - Outputs settle by 600 ps before the next edge and can change from 0 ps after the edge.
     - The layout constraints (600 ps maximum and 0 ps minimum output delay)
   * - RF-3
     - ``pready`` was named both as a register and as following the APB inputs through gates.
     - Contradiction
     - ``pready`` leaves a register, and only ``prdata`` and ``pslverr`` follow the APB inputs.
     - None, a text fault
   * - RF-4
     - The checker's flush rule had no running flag, while the early flush used one, and the rule itself was given nowhere.
     - Ambiguous rule
     - The rule is given once: flushed while ``rx_srst`` is high or while the core runs and the generator writes no row pair, and the checker asserts that rule.
     - Scheduler checker in every ``dec_core_*`` and top-level test
   * - RF-5
     - ``tb_dec_core`` holds the in-frame input low, so the core tests never select the shadow's held W or its load at a frame start, and a scheduler that ignored the frame start would pass them.
     - Verification gap
     - The text says so. At the top level the control unit's shadow is the reference of the scheduler's next W.
     - Top-level tests with the scheduler checker. A deliberate test bug applied to a copy, a scheduler that leaves the frame start out of its load rule, fails ``rx_w_change_6_2`` and ``rx_bound_w`` on the checker's next-W assertion and passes ``dec_core_w_at_start`` and ``dec_core_wseq_6-2``
   * - RF-6
     - A master reset after the setup phase of a CTRL write that sets RX_SRST flushes the decoder for one cycle with CTRL unchanged, and the text gave no outcome.
     - Frames lost on a protocol fault
     - The specification states the APB4 rule and this outcome.
     - No test drops a transfer. The testbench's APB master keeps the rules, and the control unit's checker asserts the prediction in every test

Review of the link budgets
==========================

Signals between units with gates on both sides now share the cycle by link
budgets (architecture document, section Timing between units), and glue gates
between units were moved into the units. The changed section was read by a
reviewer who saw only the requirements, that section and the port budgets of
the interface specification. The reviewer recomputed every chain of the table
and found that each adds up to 3,000 ps with a positive share for every unit.
The findings concern what the budgets leave out.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RL-1
     - A driver's output may change from 0 ps while its load assumes 20 ps, and each unit counts its port delays from its own registers with no allowance for skew between the units' clock trees. A unit with 200 ps less insertion delay than its load breaks hold, and one with 200 ps more takes that from a link of exactly one cycle.
     - Untimed hold and skew between units
     - None in the layouts. The constraints assume a clock tree that balances the units, and the README lists the missing allowance among the known issues.
     - None
   * - RL-2
     - The 100 ps wire allowance of a link, and the 600 ps outside a unit, hold only for short wires. The 2,560 bits of ``delay_read_data`` cross a delay line far wider than the 0.2 mm that 100 ps reaches without repeaters.
     - Untimed wires between units
     - None in the layouts. The allowance assumes linked units placed side by side with repeaters on long wires, which no run here checks. Listed in the README.
     - None
   * - RL-3
     - Nothing showed that every crossing outside the table has a register at one end, and an entry binds only the load it names.
     - Unbounded paths
     - A structural reading of the elaborated design, outside the repository, matched every crossing with gates on both sides against the table. It found no unit-to-unit crossing without an entry, one missed crossing once a flop enable counts as a gate (``slot_data`` into the transmit gearbox, now an entry), and glue gates in 16 groups, which were moved into the units except the reset AND.
     - The structural reading, outside the repository and CI
   * - RL-4
     - The registered outputs had to settle by 600 ps at their port and their loads assumed 600 ps at theirs, leaving nothing for the wire, and the same held for ``*_early`` signals at 2,400 ps.
     - Wrong timing between units
     - Registered outputs settle by 500 ps and ``*_early`` inputs arrive at 2,500 ps.
     - ``make pnr`` of the units with such ports
   * - RL-5
     - The reset of each unit leaves the synchronizer through an AND gate in the top level, and the reset net reaches every unit without repeaters.
     - Untimed reset release
     - None. The AND keeps the reset asserted from power-up when ``rst_n`` never fell. Listed in the README.
     - None
   * - RL-6
     - Glue registers lie in no layout, so their setup and hold against the neighbouring units are checked nowhere after placement.
     - Untimed registers
     - The flip map's row registers moved into the output sequencer. The other glue registers and the parents' own logic are timed only by ``make synth-flat``, which the README lists.
     - ``window_mem_*``, ``dec_core_*`` and top-level tests of the moved registers
   * - RL-7
     - The entries name submodule ports, some of which belong to units without a layout or with a reduced one, so the claim that the layouts time every entry went further than the flow.
     - Overstated claim
     - The section says that an entry binds only its named load and that a unit without a layout leaves its ends untimed. The sign-off report lists the link slack of each laid-out end.
     - ``make pnr`` (``6_link_slack.rpt``)
   * - RL-8
     - The registered outputs were described, not named, and the rule that every load registers an ``*_early`` signal at once contradicted the table's entry for ``seq_read_early``.
     - Unclear text
     - The ports are named and the exception is stated.
     - None, a text fault

