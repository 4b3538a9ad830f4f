=======================
Arcata-FEC architecture
=======================

Arcata-FEC runs on one clock, ``clk``, at 333.33 MHz. The transmit path turns
the client stream into one 1,280-bit line word every cycle. The receive path
finds the frame in the line stream, decodes it iteratively over a window of W
blocks and returns the client stream. This document describes how each unit
does its job. The ports, the frame and the registers are in the interface
specification.

Transmit path
=============

The transmit path is a fixed pipeline that moves one line word every cycle.
Each stage passes the word index, the start-of-frame flag and the frame's
transmit mode along with the data, and a stage uses the mode it receives with
its own word 0, so every stage switches on the same frame.

Client adapter
--------------

The client adapter owns the transmit word counter. Each channel has a
two-word FIFO, and a word is taken into the FIFO of its ``tdest``. The slot
multiplexer takes at most one word a cycle, because a line word of 1,212
information bits can hold the start of at most one 1,280-bit client word. It
pops slot j a fixed number of cycles before line word k(j), the first that
carries the slot, which keeps the transmit latency constant. The gearbox
holds the unsent remainder of the last client word and shifts the next one in
behind it, and it leaves information bits 0..3,839 of the frame empty for the
framer.

Framer
------

The framer fills the overhead and scrambles. GCC bytes are double-buffered: a
fill buffer takes bytes from ``s_gcc`` while the frame buffer of the previous
snapshot is being sent. The buffer size is a parameter, 256 bytes in the
product and 4 in its proof. The snapshot is taken when the framer receives word 0
of a frame, and the GCC field lies in words 0 and 1. The scrambler produces
1,212 keystream bits a cycle from a 31-bit state with constant XOR masks. Its
state at word 0 is a constant chosen so that the sequence is in the all-ones
state at information bit 128.

BDI and BEI come from the control unit. BEI is a running sum there
(``acf_bei_sum``) that adds each uncorrectable count in the cycle in which
UNCORR takes it, D(g, 319), saturates at 65,535 and is cleared only by
``rst_n``. It goes on adding out of frame, in loss of multiframe and under
either soft reset. The framer takes the sum with word 0 of frame f, in cycle
T(f) - 7, and reports the take to the control unit through a flop,
``framer_ctl_bei_take``, in T(f) - 6. In that cycle the sum restarts from what
was added in the take cycle, so a count added in T(f) - 7 goes to the next
frame. A TX_SRST that covers T(f) - 8 or T(f) - 7 stops the take itself,
because the client adapter then sends no word 0 to the framer.

The control unit keeps the taken value until T(f). If ``ctl_tx_srst`` is high
in any cycle from T(f) - 6 to T(f), or if PRBS_GEN_EN or LINE_LOOPBACK of the
transmit shadow is one in T(f) - 2, the cycle in which the line stage takes
its settings with word 0, the frame is not sent. The taken value is then added
back in that cycle, in one saturating sum with the running sum and the new
count, and the next frame sent carries it.

Staircase encoder
-----------------

The encoder keeps two banks of 640 column remainders of 34 bits, each a
33-bit BCH remainder and a parity bit. As row pair k of block B_t streams
past, the parity of rows 2k and 2k+1 is formed from the stored remainders of
columns 2k and 2k+1 of B_(t-1) and a constant XOR network over the 606
information bits of each row. The whole row pair, parity included, is then
added into the remainders of B_t, each bit through the constant x^(1278-i)
mod g(x) of its row i. At the block boundary the banks swap roles, so no block
is stored and no transpose is needed.

Line stage
----------

The line stage takes its settings at word 0 of each frame, replaces the word
with the line PRBS when the generator is on, flips the error bits and drives
``tx_line_data`` from a register. The error positions of a word are the
current offset plus multiples of the gap, and 14 multiples always reach past
the word for a gap of at least 100, so the next offset is found in the same
cycle. On the receive side the line stage registers ``rx_line_data`` for the
aligner and runs the PRBS checker with a two-stage population count.

Receive front end
=================

Aligner
-------

The aligner keeps the last two line words and searches all 1,280 offsets of
the older one in three register stages. Each 4-bit nibble value of the marker
is decoded once per bit position and shared by every offset that needs it, so
an offset costs only the AND of its nibble matches and a 16-input count of
exact chunks. A binary tree picks the lowest offset with at least 8 exact
chunks, and the 128 bits there are selected and their errors counted per chunk
for the comparison with T. The state machine samples T, N_LOCK and N_LOSS in
the cycle it uses them. Once locked, a 1,280-bit shifter in one stage takes
the row pair at the locked offset from the two words, and a word counter
numbers the row pairs. The search registers load only in hunt.

Each of the two words carries a valid bit, which ``rst_n`` and RX_SRST clear
and which only a word received after the release sets. The search starts
only on a window of two valid words, and RX_SRST also clears the valid bits
of the three search stages, so a candidate from a word received before or
during a reset never reaches the state machine. After a release the first
hunt exit can come 6 cycles after the last cycle of RX_SRST.

Syndrome generator
------------------

The generator forms the row syndromes of both rows of a row pair with two
constant XOR networks over 640 bits each and adds the previous block's column
partial syndromes of the same two columns, read from the shadow bank. In the
same pass it adds each bit of the row pair into its column accumulator through
the constant S(i) of the row. The accumulators restart at every word 0, so a
break in the aligned stream needs no clearing, and the aligner marks the
first block after each gap as the primer, for which no write is made. The
latency is 3 cycles (``GEN_LAT``).

The row networks and the column bank are the encoder's modules
(``acf_row_xor_tree`` and ``acf_col_acc_bank``), given the syndrome terms and
640 columns. The encoder's banks read zero until their first block has been
handed over. The generator's bank does not, because the block that reads the
bank before the first handover is the primer, whose writes are dropped.

Deframer and client adapter
---------------------------

The deframer descrambles with the same keystream generator as the framer,
extracts the overhead of each output frame, deletes the parity columns and
passes 1,212 information bits per row pair to the client adapter. It decides
the channelization of each frame by the rules of the interface specification
and keeps the GCC bytes in a 512-byte FIFO of flip-flops, whose depth is a
parameter so that ``make formal`` can prove it at a depth of 4. The client adapter's
gearbox collects payload bits and emits a client word in the cycle its last
bit arrives, with ``tdest`` from the frame's channelization. Each takes 2
cycles.

The deframer starts a frame, and the receive shadows load, 2 cycles after row
pair 0 of the frame leaves the window. The received FEC_BYPASS flag is
compared with the shadow in that cycle, before the load, so the check uses
the value that the output merge took for the frame. The PRE_FEC logic in the
control unit delays ``window_ctl_corr_ones`` and ``window_ctl_corr_zeros`` by
the same 2 cycles, so each run opens and closes on row pair 0 of a frame.

Reset distribution
==================

The release of ``rst_n`` passes through a two-flop synchronizer and then
through one register stage for each unit, so every flop of the block leaves
reset on the same edge and no stage drives the reset pins of more than one
unit. The stages of the transmit units, the aligner, the syndrome generator,
the deframer and the receive client adapter are placed in the top level. The
control unit, the decoding core and the window memory take the synchronized
reset and place one stage for each of their subunits inside, which gives the
scheduler, the update path, the output sequencer, the block table, the delay
line, the flip map, the closing store and the output merge a stage each. A stage clears at once
when the synchronizer clears, so the assertion stays asynchronous. The output
of the synchronizer and of every stage is the AND of its flop and its reset
input, so it is low whenever its input is low, also when the input was low from
power-up and never fell. The AND only passes an assertion, because the flop is
still clear when the input rises.

``pready`` is driven by a flop of its own that is cleared and released like
the control unit's stage. No port or data path reads a reset net.

Timing between units
====================

Every unit is laid out on its own, with 600 ps of each cycle outside the unit
at every port (sign-off report, section Layout). These budgets add up to one
cycle where gates lie in one unit at most along a path between units, that is,
where a signal leaves a register of the unit it comes from or enters a
register of the unit it goes to, with no gate between. Glue logic in a parent
module is never laid out on its own, so a signal that passes the glue between
two units must not meet a gate there, and a glue register whose output reaches
the gates of a unit must reach them directly. The parents' own logic between
glue registers is timed only by ``make synth-flat``, before placement.

Signals decided a cycle ahead carry the suffix ``_early``. The unit that forms
them can use the cycle up to its last 600 ps, and every load registers them at
once, except where the table below gives the load a share of the cycle
(``seq_read_early`` at the flip map's read side). The layouts give these
inputs 2,500 ps of input delay, which leaves the 100 ps wire allowance used
throughout this section. The registers that feed the scheduler's gates from
other units must leave by 500 ps, which the layouts check with 2,500 ps of
output delay on ``ctl_rx_srst``, ``ctl_rx_srst_next``, ``ctl_core_w``,
``ctl_core_w_loaded``, ``align_ctl_in_frame``, ``deframer_ctl_frame_start``,
``gen_sched_write_next`` and ``gen_upd_write``. The flush, the W of the next
cycle and the set-memory clears of the decoding core are built that way. The
APB read path runs through the gates of the control unit from the APB inputs
to ``prdata`` and ``pslverr``, so the interface specification gives budgets
for the block's ports. The reset of each unit leaves the last stage of the
reset synchronizer through one AND gate, which lies in the top level, and the
unit layouts give ``rst_n`` the 600 ps of any input.

The signals below have gates on both sides, mostly because their two ends are
submodules of one parent that is laid out in parts. Each gets a share of the
cycle. The driving unit must settle the signal by the time given, counted
from the clock edge at its registers, and the loading unit sees it 100 ps
later, after the wire. A unit that passes a signal on through its own gates is
the load of one entry and the driver of the next, so along the write routing
the syndrome queues settle their commits by 600 ps, the write routing its bank
busy flags by 1,150 ps, the generator buffers their bank writes by 1,850 ps
and the write routing the set-memory writes by 2,350 ps. The layout of each
unit times its ends of the entries with these figures, which it reads from
``syn/pnr/links.tcl``. An entry binds only the load named in it, and a unit
that has no layout leaves its ends of the entries untimed (sign-off report,
section Layout).

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Driver and port
     - Load and port
     - Settled by (ps)
   * - ``acf_syn_queue.queue_commit``
     - ``acf_set_write.queue_commit``
     - 600
   * - ``acf_close_store.window_upd_cs_free``
     - ``acf_accept.window_upd_cs_free``
     - 900
   * - ``acf_fm_bank.bank_state``
     - ``acf_accept.window_upd_fm_state``
     - 1,000
   * - ``acf_tx_gearbox.head_start``
     - ``acf_slot_select.head_start``
     - 1,000
   * - ``acf_set_write.bank_busy``
     - ``acf_gen_buffer.bank_busy``
     - 1,150
   * - ``acf_fm_bank.bank_out_forward``, ``bank_out_tag``
     - ``acf_fm_read``, same ports
     - 1,600
   * - ``acf_out_seq.seq_read_early``
     - ``acf_fm_read.read_row``, ``read_rotate``
     - 1,800
   * - ``acf_gen_buffer.gen_bank_write``, ``gen_bank_mem``
     - ``acf_set_write``, same ports
     - 1,850
   * - ``acf_block_table.table_read_info``
     - ``acf_out_merge.table_read_info``
     - 1,900
   * - ``acf_delay_line.delay_read_data``
     - ``acf_out_merge.delay_read_data``
     - 1,900
   * - ``acf_set_mem.mem_read_data``
     - ``acf_lane_read_mux.mem_read_data``
     - 1,900
   * - ``acf_accept.upd_window_fm_port``
     - ``acf_fm_bank.bank_port``
     - 2,000
   * - ``acf_accept.accept_syn_port``
     - ``acf_syn_queue.accept_queue_port``
     - 2,000
   * - ``acf_accept.upd_window_cs_port``
     - ``acf_close_store.upd_window_cs_port``
     - 2,000
   * - ``acf_accept.accept_own``
     - ``acf_set_write.accept_own``
     - 2,000
   * - ``acf_out_seq.seq_start``
     - ``acf_block_table.table_start``
     - 2,200
   * - ``acf_slot_select.client_rx_slot``
     - ``acf_client_rx.client_rx_slot``
     - 2,200
   * - ``acf_fm_read.map_ram_word``
     - ``acf_out_merge.map_ram_word``
     - 2,300
   * - ``acf_slot_select.slot_data``
     - ``acf_tx_gearbox.slot_data``
     - 2,300
   * - ``acf_set_write.mem_write``
     - ``acf_set_mem.mem_write``
     - 2,350

The acceptance cycle is the tightest. Its inputs leave the ranking stage's
registers, the syndrome queues' occupancy registers and, through the gates
above, the flip-map banks and the closing store (``acf_close_store``), and its outputs must settle
by 2,000 ps, so that each flip-map bank has 900 ps from ``bank_port`` to its
registers.

Receive decoding core
=====================

The decoding core corrects the aligned receive stream with an iterative
staircase decoder over a window of W blocks, W from 2 to 6. The syndrome
generator gives it the 34-bit syndrome of every codeword of each arriving set,
so decoding never reads block data. Sixteen decoder lanes read syndromes from
the set memories and return up to three flips each. An accepted flip is
written back into the lane's own syndrome, queued for the syndrome of the crossing
codeword and queued for the flip map. The raw blocks wait in a delay line, and
the output XORs the flip map into them.

The core is ``acf_dec_core``, which contains three units.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Contents
   * - ``acf_iter_sched``
     - Epoch and slot counters, adoption of W, window bookkeeping, the set
       decoded by each slot, block open state, the retire list and the due
       cycle of each output block
   * - ``acf_upd_path``
     - Seven set memories, their write routing with the held own
       write-backs, generator buffers, the lane read mux, 16
       ``acf_dec_lane`` instances, acceptance, forward and backward syndrome
       queues and the retire scanner
   * - ``acf_window_mem``
     - Delay line, flip map with its queues, closing store, block table,
       output sequencer, output merge and the corrected ones and zeros counts

This chapter fixes the decoding schedule to the cycle. The reference model
implements it as written, and the RTL must match the model in every corrected
bit, deferred lane, uncorrectable count, ``m_client_tuser`` and output cycle.
The interface specification, section Decoding schedule, names the sections of
this chapter that are part of the specification.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 16 48

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and asynchronous reset, active low
   * - ``rx_srst``
     - in
     - 1
     - Receive soft reset, flushes the core while high
   * - ``rx_srst_next``
     - in
     - 1
     - The value of ``rx_srst`` in the next cycle, from a register of the
       control unit
   * - ``align_window_pair``
     - in
     - ``line_word_t``
     - Aligned row pair from the aligner, the same signal as
       ``align_gen_pair``
   * - ``align_window_primer``
     - in
     - 1
     - The same signal as ``align_gen_primer``
   * - ``gen_upd_write``
     - in
     - ``gen_write_t``
     - Syndromes of words 2k and 2k+1 of the forming set
   * - ``gen_sched_write_next``
     - in
     - 1
     - The write register of the syndrome generator, the valid bit of
       ``gen_upd_write`` in the next cycle unless ``rx_srst`` is high in
       this one
   * - ``ctl_core_w``
     - in
     - 3
     - W shadow, 2..6
   * - ``ctl_core_w_loaded``
     - in
     - 3
     - The W that the W shadow loads, RX_CFG.W clamped to 2..6, from a
       register of the control unit
   * - ``align_core_in_frame``
     - in
     - 1
     - In-frame register of the aligner (STATUS.IN_FRAME)
   * - ``deframer_core_frame_start``
     - in
     - 1
     - Frame start register of the deframer, high in the cycle of each
       receive boundary
   * - ``ctl_window_fec_bypass``
     - in
     - 1
     - Receive FEC bypass shadow
   * - ``window_deframer_word``
     - out
     - ``rx_word_t``
     - First row pair of the cycle
   * - ``window_deframer_next_word``
     - out
     - ``rx_word_t``
     - Second row pair of the cycle during a catch-up, the row pair after
       the first in the same frame, valid only together with the first
   * - ``window_ctl_corr_ones``, ``window_ctl_corr_zeros``
     - out
     - 12 each
     - Corrected ones and zeros in the row pairs output this cycle
   * - ``window_ctl_adjusting``
     - out
     - 1
     - STATUS.OUT_ADJUSTING
   * - ``core_ctl_uncorr_valid``, ``core_ctl_uncorr_count``
     - out
     - 1, 11
     - Uncorrectable count of a frame, once per output frame
   * - ``core_ctl_deferred``
     - out
     - 5
     - Lanes with a deferred flip in the last acceptance cycle, 0..16
   * - ``core_ctl_w_in_use``
     - out
     - 3
     - Effective window w of the running epoch, 0 while idle

Constants
---------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Name
     - Value
     - Meaning
   * - ``EPOCH_CYCLES``
     - 320
     - Length of an epoch
   * - ``EPOCH_LEAD``
     - 7
     - Epoch m starts this many cycles before the last generator write of
       set m-1
   * - ``SLOT_CYCLES``
     - 53
     - Length of a slot, 40 issue cycles and 13 commit cycles
   * - ``LANE_LAT``
     - 5
     - Lane latency (``acf_pkg``)
   * - ``REQ_STAGES``
     - 2
     - Request stages between the lane output and the acceptance cycle
   * - ``ACCEPT_DELAY``
     - 8
     - Issue cycle to acceptance cycle, 1 + ``LANE_LAT`` + ``REQ_STAGES``
   * - ``SYN_NEW_MAX``
     - 2
     - Groups a syndrome queue can take in one acceptance cycle
   * - ``FM_NEW_MAX``
     - 2
     - Groups a flip-map queue can take in one acceptance cycle
   * - ``SYN_Q_DEPTH``
     - 4
     - Entries per syndrome queue
   * - ``FM_Q_DEPTH``
     - 4
     - Entries per flip-map queue
   * - ``FM_KEEP``
     - 1
     - Flip-map entries that a forward group leaves free in a closing slot
   * - ``CS_DEPTH``
     - 16
     - Entries of the closing store
   * - ``SCAN_OFFSET``
     - 52
     - First retire scan, cycles after the epoch start
   * - ``DUE_OFFSET``
     - 48
     - Due cycle of a block, cycles after the start of the epoch that closes
       it
   * - ``WIN_OUT_LAT``
     - 6
     - Row-pair read cycle to ``window_deframer_word``
   * - ``CATCHUP_PAIRS``
     - 18
     - Row-pair pairs per frame in a catch-up, so cycles gained per frame
   * - ``GEN_LAT``
     - 3
     - ``align_gen_pair`` to ``gen_upd_write``
   * - ``ALIGN_LAT``
     - 5
     - ``rx_line_data`` to ``align_gen_pair``, the line stage's input
       register and 4 cycles in the aligner

Numbering
---------

Blocks, sets, codeword positions and the contribution S(i) are those of the
interface specification, section Component code. After each lock the core
numbers blocks from the primer block B_0, so set 1 (column half B_0, row half
B_1) is the first set it stores and B_1 is the first block it outputs. Set t
lives in set memory t mod 7 and block t in flip-map block slot t mod 7.

g_t(k) is the cycle in which ``gen_upd_write`` carries pair k of set t, and
G_t = g_t(319). The input has no gaps while in frame, so
g_t(k) = G_t - 319 + k and G_(t+1) = G_t + 320.

Epochs and slots
----------------

Epoch m starts in cycle E_m = G_(m-1) - 7 and lasts 320 cycles. The generator
therefore writes pairs 312..319 of set m-1 in cycles E_m .. E_m + 7 and pair k
of set m in cycle E_m + 8 + k. The core is idle after reset, while ``rx_srst``
is high and after a flush. The aligner and the generator restart with a
primer block after every flush, so the first generator write in idle is pair 0
of set 1. That write starts the core, and epoch 2 begins 312 cycles after it.
Epoch 1 is the part before epoch 2 and has no slots.

In cycle E_m the core takes W_m from ``ctl_core_w`` and keeps it for the
epoch. The effective window is

.. code-block:: text

   w_1 = 1
   w_m = min(W_m, w_(m-1) + 1)        for m >= 2
   a_m = m - w_m + 1                  oldest window set

The window sets of epoch m are a_m .. m-1 and set m is forming. Every stored
set below a_m retires in epoch m. An epoch with w_m = w_(m-1) + 1 is a growth
epoch, in which no set retires. An epoch with w_m < w_(m-1) drops
w_(m-1) - w_m + 1 sets at once.

Slot j of epoch m starts in cycle S_j = E_m + 53 j and decodes the set given
below. Within a pass the sets go oldest first.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 62

   * - w_m
     - Passes
     - Slots J_m
     - Set decoded by slot j (0 <= j < J_m)
   * - 1
     - 0
     - 0
     - none
   * - 2
     - 6
     - 6
     - a_m
   * - 3
     - 3
     - 6
     - a_m + (j mod 2)
   * - 4
     - 2
     - 6
     - a_m + (j mod 3)
   * - 5
     - 1
     - 4
     - a_m + j
   * - 6
     - 1
     - 5
     - a_m + j

Issue cycle c (0..39) of slot j is cycle S_j + c, and every issue cycle of a
slot issues. One issue cycle moves through the pipeline as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Action
   * - S_j + c
     - Lane l reads codeword 16c + l of the slot's set s from bank
       (16c + l) mod 64
   * - S_j + c + 1
     - ``lane_in_valid`` with the syndrome
   * - S_j + c + 6
     - ``lane_out_valid``, and the first request stage
   * - S_j + c + 7
     - Second request stage
   * - S_j + c + 8
     - Acceptance cycle u. Queue pushes and tail merges take effect at the
       end of u
   * - S_j + c + 9
     - Own write-backs of u take effect at the end of u + 1
   * - S_j + c + 9 onward
     - Syndrome queues commit, one entry per queue per cycle

The last acceptance of a slot is in S_j + 47, and its own write-backs land at
the end of S_j + 48. A syndrome queue holds at most 4 entries at the start of
S_j + 48 and commits one per cycle, so the last
syndrome update of the slot is written at the end of S_j + 51. The next slot
reads in S_j + 53, and the retire scan of slot 0 runs in E_m + 52. Slot 5
writes its last update at the end of E_m + 316, before slot 0 of the next
epoch reads in E_m + 320.

Slot 0 of epoch m may decode set m-1 (w_m = 2). Codeword 16c + 15 of that set
is written in cycle E_m - 305 + 8c at the latest, before its read in E_m + c
for every c up to 39, and the first own write-back lands at the end of
E_m + 9, after the last generator write of the set.

Set memories
------------

Each of the 7 set memories holds 640 words of 34 bits in 64 banks of 10
words, codeword i in bank i mod 64 at word i div 64, in flip-flops. Every word
has a valid bit and a nonzero bit. A word whose valid bit is clear reads as
zero, and every write is an XOR write:

.. code-block:: text

   new     = (valid ? old : 0) ^ delta
   valid   = 1
   nonzero = (new != 0)

Freeing a memory clears all its valid and nonzero bits in one cycle. A bank
has one read port and one write path, and the write path reads its own word
for the XOR. In any cycle a memory has one role, and the role decides who uses
its ports.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Role
     - Read port
     - Write path
   * - Decoded set s of the running slot
     - Lane reads
     - Own write-backs
   * - Crossing target s-1 or s+1
     - none
     - Syndrome queue commits
   * - Forming set
     - none
     - Syndrome queue commits when it is s+1, otherwise generator words
   * - Retiring set after slot 0
     - none
     - none, the scan reads the nonzero bits

The own write-backs of acceptance cycle u are held in a register and written
at the end of u + 1, in S_j + 9 .. S_j + 48. The acceptance cycle has no
time left for the XOR write, and with the register every write into a set
memory and the choice of the generator FIFO depend on registers only. No read
sees the delay. Codeword 16c + l of set s is read only in issue cycle c of a slot, and
the next read of set s is in the following slot at the earliest, in
S_j + 53. Invariant 1 is checked in S_j + 52 and the retire scan reads only
the retiring set, which is never the decoded one.

The forward and backward targets are different memories, so a bank never
sees two commits in one cycle. Each bank of the forming memory has a two-entry
FIFO for generator words. A generator word is written at once when the bank
has no commit in that cycle and its FIFO is empty, and is appended to the FIFO
otherwise. In every cycle without a commit the FIFO writes its oldest word. A
bank receives one generator word every 32 cycles and commits only in
S_j + 9 .. S_j + 51, so at most two words wait, and both are written by
S_j + 53. The FIFO never delays a word that is read. The forming set is never
decoded, and every word of set t is in its memory by E_(t+1) + 8, because no
commit reaches set t between E_(t+1) - 4 and E_(t+1) + 8.

Lane results
------------

Lane l of issue cycle c decodes codeword r = 16c + l of set s. A lane that
fails, or that finds no error, changes nothing. Otherwise each flip position p
is one bit of the window.

.. list-table::
   :header-rows: 1
   :widths: 12 28 26 16 18

   * - Position
     - Bit
     - Crossing codeword
     - Crossing term
     - Queue
   * - p < 640
     - row p, column r of B_(s-1)
     - codeword p of set s-1
     - S(640 + r)
     - backward bank p mod 64
   * - p >= 640
     - row r, column p - 640 of B_s
     - codeword p - 640 of set s+1
     - S(r)
     - forward bank (p - 640) mod 64

The flip-map word of bit (row x, column y) of block u is found as follows.

.. code-block:: text

   k       = x div 2                       row pair
   b       = 640 (x mod 2) + y             bit in the row pair
   segment = b div 256,  bit b mod 256 of the word
   bank    = (k mod 16, (segment + k) mod 5)
   address = 20 (u mod 7) + k div 16       0..139

Bank (row, column) is bank number 5 row + column (0..79), which also numbers
its flip-map queue and its instance in the flip map.

Block B_u is open in slot j of epoch m when u >= a_m, or when u = a_m - 1,
j = 0 and epoch m is not a growth epoch. Each flip is handled by the state of
its block, checked in this order:

- The primer block B_0, in any slot. The flip is applied to the own syndrome
  only, because there is no set 0 and no flip-map slot for the primer, which is
  never output. It is never deferred.
- An open block. The flip is eligible. It needs one syndrome queue entry
  (queue, crossing codeword, crossing term) and one flip-map entry (bank,
  address, mask bit), and acceptance decides whether it is applied.
- A closed block. The flip is dropped. The bit is not flipped, neither
  syndrome changes for it, and it is never deferred.

At the end of the cycle after the acceptance cycle (u + 1) a lane XOR-writes
into its own codeword r of set s the XOR of S(p) over its accepted, stored and
primer flips, when it has any. Stored flips are closing flips kept in the
closing store (see Closing flips).
The part of the syndrome that belongs to dropped and deferred flips stays in
place, and the lane's other flips still apply.

Acceptance and queues
---------------------

Syndrome queues
~~~~~~~~~~~~~~~

A slot has a forward queue set (target set s+1) and a backward queue set
(target set s-1), each of 64 queues, one per target bank, with 4 entries each.
An entry holds a target codeword and a 34-bit delta. The queues are empty at
the start of every slot. In every cycle in which a queue is not empty at the
start of the cycle, it commits its head. The delta is XOR-written into the
target word at the end of the cycle and the head leaves.

Flip-map queues
~~~~~~~~~~~~~~~

Each of the 80 flip-map banks has one queue of 4 entries and at most one
read-modify-write in flight. An entry holds an address and a 256-bit mask.
These queues run across slots and epochs, and only a flush empties them. The
port of bank b in cycle u goes to the first of these that applies:

1. the output read, when the output reads a row pair k with
   k mod 16 equal to the row of b in cycle u,
2. the write of the in-flight read-modify-write, when its read was issued
   before u. It writes ``(tag ? data : 0) ^ mask`` and sets the tag,
3. when nothing is in flight and the queue is not empty, the read of the head.
   The head leaves the queue (a pop) and becomes the in-flight entry.

A read-modify-write therefore takes at least two cycles, and an output read
that falls between its read and its write delays the write.

Groups
~~~~~~

Acceptance works on groups of flips rather than on lanes. Every eligible flip
(see Lane results) joins one syndrome group and one flip-map group. Primer and
dropped flips join no group.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Flip
     - Syndrome group
     - Flip-map group
   * - Backward, p < 640
     - Every backward flip of the issue cycle with the same p. Target
       codeword p in backward queue p mod 64, value the XOR of S(640 + 16c + l)
       over the member lanes l
     - The same flips, because flips into one flip-map word of B_(s-1) in one
       issue cycle share p. Mask bits at columns 16c + l of row p
   * - Forward, p >= 640
     - Every forward flip of the issue cycle with the same p. Target codeword
       p - 640 in forward queue (p - 640) mod 64, value the XOR of S(16c + l)
       over the member lanes l
     - Every forward flip of the issue cycle into the same flip-map word.
       These come from lanes 2i and 2i + 1, which share row pair 8c + i, so a
       group has at most six flips

Within each queue, the groups of an acceptance cycle are ranked from 0. In a
flip-map queue every backward group ranks before every forward group. Groups
of one direction rank by their lowest member lane, then by ascending target
(codeword or flip-map address). A syndrome queue only ever holds groups of one
direction. The rank counts every group, whatever happens to it.

The request stages form the groups, their ranks and their values from the
lane results alone, because nothing in them depends on the queues. The
acceptance cycle then only compares ranks with occupancies and selects.
``acf_accept_pipe`` holds the two request stages (``acf_accept_group`` and
``acf_accept_rank``) and the acceptance cycle (``acf_accept``).

Acceptance rule
~~~~~~~~~~~~~~~

For every queue q in acceptance cycle u, occ[q] is the number of entries at
the start of u, pop[q] says that q removes its head in u, and
free[q] = DEPTH - occ[q] + pop[q] is the room left once the head has gone. A
syndrome queue never merges into an entry it already holds. A flip-map queue
has a tail when occ[q] - pop[q] >= 1, and the tail is its newest entry, which
stays past u. A slot is closing when it is slot 0 and its backward flips are
eligible, that is when epoch m is not a growth epoch and a_m >= 2, so that
B_(a_m - 1) closes at the end of the slot.

.. code-block:: text

   syndrome group g of rank n in queue q:
       fits[g]  = n < SYN_NEW_MAX  and  n < free[q]

   flip-map group g of rank n in queue q:
       merge[g] = q has a tail and the target of g equals the tail's address
       m        = 1 when a group of lower rank in q has merge set, else 0
       keep[g]  = FM_KEEP when g is forward and the slot is closing, else 0
       fits[g]  = n < FM_NEW_MAX  and  (merge[g]  or  n - m < free[q] - keep[g])

   syndrome group g:
       accepted[g] = fits[g]  and  fits[h] for the flip-map group h
                     of every flip of g

   eligible flip f:
       accepted[f] = accepted[syndrome group of f]
       stored[f]   = f is a closing flip  and  not accepted[f]
                     and  crank[f] < cs_free
       deferred[f] = not accepted[f]  and  not stored[f]

The closing flips of an acceptance cycle are the eligible backward flips of a
closing slot. crank[f] is the closing rank of f, counted from 0 over every
closing flip of the issue cycle, accepted or not, by ascending lane and within
a lane by ascending position p. cs_free is the number of free closing store entries at
the start of u.

merge[g] and m depend only on the queue state and the ranks, never on which
flips are accepted. A syndrome group is therefore accepted or deferred whole,
and its value is known before u. A backward syndrome group has one flip-map
group, which holds the same flips. A forward syndrome group can span flip-map
groups of several lane pairs, and a forward flip-map group can lose some of its
flips when their syndrome groups are deferred. A lane with at least one
deferred flip is counted once on ``core_ctl_deferred`` in cycle u + 1, which is
0 in every cycle that does not follow an acceptance cycle. Deferred flips stay
in the lane's syndrome and are found again on the set's next decode, unless
their block has closed by then. A stored flip is not deferred and does not
count.

At the end of u the queues take their accepted groups in rank order.

.. code-block:: text

   syndrome group g, when accepted[g]:
       append entry (target, value of g)

   flip-map group h, when at least one of its flips is accepted:
       v = mask of the accepted flips of h
       if merge[h]:  XOR v into the tail entry
       else:         append entry (target, v)

   the head leaves at the end of u when pop[q]

A queue never holds more than its depth, because a group that appends has
n - m < free[q] and at most n - m groups append before it. For the same reason
a forward group that appends in a closing slot leaves at least ``FM_KEEP``
entries free at the end of u. A target can be held by more than one entry of a
queue. The syndrome commits and the output merge XOR every entry, so this
changes no result.

Closing flips
~~~~~~~~~~~~~

The backward flips of a closing slot are its closing flips. They correct
B_(a_m - 1), which closes at the end of the slot, so a closing flip found
again by a later slot is dropped, and at W = 5 and 6 set a_m is not decoded
again in the epoch at all. Every closing flip is therefore decided in its own
acceptance cycle. The queues take it when they can, and a closing flip that
they cannot take is kept in the closing store (see Window memory), which the
output merge applies to the block like the flip map.

The queues still favour closing flips. Their flip-map groups rank before
forward groups, and in a closing slot a forward flip-map group keeps
``FM_KEEP`` entries of its queue free. The backward syndrome queues of a
closing slot carry closing groups only, and the flip-map queues are empty at
E_m + 8, because the last acceptance of the previous epoch is in E_m - 8 at the
latest and a bank writes its four queued entries and one in flight within 12
cycles. The queues alone cannot take every closing flip. A flip-map bank takes
at most ``FM_NEW_MAX`` groups a cycle, and the three errors of codeword 16c of
set a_m in rows 0, 160 and 320 of column 16c of B_(a_m - 1) fall into three
words of bank (0, 16c div 256). Ten closing flips in rows q, q + 64, ...,
q + 576 of one issue cycle need ten entries of backward syndrome queue q at
once.

A stored flip is applied to the data and to its own codeword. Its update of
the crossing codeword p of set a_m - 1 stays pending in the store and is never
committed, because that set is never decoded again and retires in the same
epoch. The syndrome of codeword p of set a_m - 1 is therefore the stored word
XOR the crossing terms of the store entries in row p. Only the retire scan
reads the set, and it counts codeword p as uncorrectable when its nonzero bit
is set or a store entry of B_(a_m - 1) lies in row p. A row whose last errors
were stored flips is counted and marks its frame, although its bits are
corrected. A stored miscorrection, which the stored word alone would not show,
is never left unmarked. Committing the crossing updates before the scan would
need up to ``CS_DEPTH`` more writes into one bank of set a_m - 1 between
E_m + 48 and E_m + 51, or reads of ``CS_DEPTH`` words of the retiring set in the
scan cycle, and the flag of the block is read in E_m + 53 for row pair 0.

A closing flip is lost only when it is not accepted and its closing rank is
at least cs_free. It then counts as deferred, and it is dropped in the later
slots. No closing flip of a slot is lost when, in each of its acceptance
cycles, the closing flips of the issue cycle and the entries held at the start
of the cycle number at most ``CS_DEPTH``, since every closing rank is then
below cs_free. In steady state the entries of B_(a_m - 1) are freed as its row
pairs are output from E_m + 48 to E_m + 367, so a closing slot shares the
store only with the entries of the previous closing block in row pairs not
yet output. After a decrease of W a closed block can wait several epochs for
its output, and its entries lower cs_free in the closing slots until then. A
pattern that overflows the store is the one of 16 lanes that each flip two
bits of B_(a_m - 1) in rows q, q + 64, ..., q + 448. Queue q takes the two
groups of rank 0 and 1, and of the other flips only those of closing rank
below cs_free are stored. Because the closing rank also counts the accepted
closing flips, a flip can be lost while entries are free. When each of the 16
lanes flips rows 0, 64 and 128 of one backward queue, the group of row 128 is
refused by the port limit, its flips have closing ranks 2, 5, ..., 47, and only
those of lanes 0 to 4 are stored.

Queue budget
~~~~~~~~~~~~

The 13 cycles after the last issue cycle (whose read is in the issue cycle
itself) hold the lane (5), the request stages (2), acceptance (1) and four
commits, and leave one cycle spare. The own write-backs of the last acceptance
land in S_j + 48, in the cycle of the first of these commits, and use the
decoded set's memory, which no commit reaches. A syndrome queue holds at most 4 entries
after the last acceptance in S_j + 47 and commits them by the end of S_j + 51.
The retire scan of slot 0 starts in S_j + 52 and overlaps the reads of slot 1,
which use other memories. A flip-map queue has no drain deadline, because the
output merge forwards what it holds, and its depth only limits acceptance.

A burst along a row of B_(s-1) is seen by set s as one error at the same
position in many column codewords. It gives one backward syndrome group and
one flip-map group per issue cycle, because the 16 lanes of an issue cycle
cover 16 adjacent columns of one segment. The syndrome entry leaves in the
next cycle, and the flip-map groups of successive issue cycles alternate
between a new entry and a merge into the tail, so neither queue fills. A burst
along a column, or a line error pattern that repeats every 1,280 bits, gives
forward flips at the same p in many lanes of an issue cycle, which make one
syndrome group.

Block state and retirement
--------------------------

Block B_t closes once, at the end of cycle E_m + 47 (the last acceptance of
slot 0) in the first epoch m with m - w_m >= t. That epoch is c(t). Since
m - w_m never decreases, a closed block stays closed. Closing depends only on
the epoch and never on when the block is output.

In epoch m every stored set t below a_m retires. The scanner takes one set per
cycle in ascending order, starting at E_m + 52, after slot 0's commits. It
computes the OR and the count of the set's 640 nonzero bits (for set a_m - 1
with the rows of the closing store, see Closing flips), writes them as
the flag and the uncorrectable count of block t into the block table (7
entries in ``acf_window_mem``, block t in entry t mod 7), and frees the memory
at the end of the cycle. Set t retires in c(t), the epoch that closes B_t. At
most 5 sets retire in one epoch, so the scan ends by E_m + 56. The first reuse
of a retired memory is the forming set m+1 from E_(m+1) + 8.

Two cases follow from these rules.

- On a decrease of W all dropped sets retire in the same epoch. Each is
  scanned in its own cycle before its memory is reused, and each flag and count
  stays in the block table until its block is output, so every frame with an
  uncorrectable codeword is marked and counted.
- During a catch-up, output lags the schedule, but B_(a_m - 1) and every older
  block still close after slot 0 of epoch m. No later slot writes a set that
  has been scanned, because a flip into a closed block is dropped, and no scan
  runs before the last correction of its block, because the scan follows
  slot 0's commits.

In steady state the outgoing block B_(m-W) takes flips from slot 0 only, and
those flips update the retiring set like any other crossing set. These are the
closing flips of the Acceptance and queues section. A stored closing flip does
not update the retiring set, and the scan counts its row from a word that
still holds the flip's crossing term. A closing flip that is lost is dropped
later, so it stays wrong, and the scan still counts the row that holds it.

Window changes and loss of frame
--------------------------------

When you write RX_CFG.W, the value reaches ``ctl_core_w`` at the receive frame
boundary given in the interface specification, section Registers, and the core
adopts it at the next epoch start. After lock the window grows by one set per
epoch as sets are formed, since w_m grows by at most one. The first block
closes in epoch W + 1, so output starts after the primer and W further blocks.
A later increase of W grows the window the same way, and the output pauses,
because no block closes during growth. A decrease of W drops the oldest sets at
once in the epoch that adopts it.

The primer block (the first block after sync, marked by
``align_window_primer``) primes the generator and is written to the delay
line. Its bits are corrected only as the column half of set 1, and it is never
output. The delay line write pointer is set to 0 at row pair 0 of the primer,
so block t starts at row pair 320 t mod 2,048.

While running, the core expects a generator write in every cycle. A cycle
without one (loss of frame) and every cycle with ``rx_srst`` high flush the
core. The flush clears all set memories, flip-map tags and the block table,
drops every queue and in-flight entry, ignores lane results in flight and
leaves the core idle. ``window_deframer_word`` is low from the cycle after the
flush, even in the middle of a frame, and the rest of that frame is never
output and never counted.

A few further rules hold at the edges of these cases. A W outside 2..6 is
taken as the nearest limit when the core takes it. While idle, the core starts
only on a generator write of pair 0 with ``rx_srst`` low, and other writes
are ignored. A flush cycle has no effect of its own: no flip is accepted, stored or
deferred, no write lands (an own write-back held from the cycle before is
lost with its memory), a generator write in it is dropped and a retire scan
in it gives no result. ``core_ctl_deferred`` is 0 in the cycle after a flush,
and the core is idle from then on. ``core_ctl_w_in_use`` shows w_m from
E_m + 1 to E_(m+1), 1 during epoch 1 and 0 while idle.

The core is flushed in every cycle in which ``rx_srst`` is high, and in every
cycle in which it runs (``core_ctl_w_in_use`` above zero) and the generator
writes no row pair. The flush reaches about 700 input pins of the units across
the core, so it is decided a cycle ahead and registered next to its loads.
Every signal on the way leaves a register of the unit it comes from, so gates
lie in the scheduler alone (section Timing between units). The control unit
gives ``rx_srst_next`` from a register that it loads with the RX_SRST of the
cycle after next. It decodes a write to CTRL already in the APB setup phase,
in which the address, direction, write data and strobes are valid, because
the access phase follows in the next cycle and completes there, ``pready``
being high from cycle R on. In a setup phase of a CTRL write, and in an access
phase of one that ``pready`` holds before R, the register takes the RX_SRST
that the write will leave, and in every other cycle the RX_SRST of the next
cycle from the register file's next-state logic. It is cleared and released
like the flop that drives ``pready``, a cycle before the control unit's own
reset stage, so that a CTRL write that waits through the reset and completes
in R flushes from R + 1. The syndrome generator gives
``gen_sched_write_next`` straight from its write register, and the scheduler
forms ``sched_core_flush_early`` from ``rx_srst_next``, that write register
and the next value of its own running flag, which is clear in every cycle
of ``rx_srst``. Every unit that uses the flush keeps a flop of it (``flush_q``) that
loads ``sched_core_flush_early`` directly: the scheduler, the update path, the
lane read mux, both request stages, each of the 128 syndrome queues, the
generator buffers, the write routing, the retire scanner, the output
sequencer, the block table, the delay line and each of the 80 flip-map banks.
The window memory registers two further copies for the closing store and the
output merge in the same way. Every copy resets to low. The flush therefore
acts in exactly the cycle given above, and no port moves. If you drive the
core from a testbench, you must give ``rx_srst_next`` a cycle before
``rx_srst``. The bound checkers assert that ``rx_srst_next`` equals
``rx_srst`` of the following cycle, that the control unit's register equals
the next RX_SRST of the register file's next-state logic in every cycle, which
holds only for an APB master that keeps the rules above, that the generator's
write register masked by ``rx_srst`` equals the write valid of the following
cycle, and that the registered flush equals the rule of the first sentence.

The other wide signals between the units are registered in the same way, from
a value decided a cycle ahead. The scheduler gives each of the seven set
memories its clear of the next cycle (``sched_upd_clear_early``), formed from
the flush and the retire event of the next cycle, and the memory registers it.
The flip-map banks register the block slot clear, the generator buffers keep
their own copy of the forming memory, and the update path registers the issue
valid and issue cycle. The output sequencer gives the read of the next cycle.
The delay line registers it, the window memory registers one copy for the
closing store and one for the output merge, and the flip map registers it as a
read and an address for each of its 16 rows and as the row and column selects
of its segments. The slot state (``sched_upd_slot``) leaves the scheduler
straight from its slot register. Its decoded set reaches the lane read mux,
which selects one of the seven set memories for the 16 lanes, and the four
slot registers of the update path.

Slot 0 takes its sets and column kind from the W adopted in its own first
cycle E_m, so in cycle E_m - 1 the scheduler needs the value that the W shadow
holds in the next cycle. It forms that value itself from register outputs:
when ``deframer_core_frame_start`` is high, ``align_core_in_frame`` is low or
``rx_srst`` is high, the shadow loads and the value is ``ctl_core_w_loaded``,
and otherwise it is the shadow's W, ``ctl_core_w``. This repeats the load rule
of the receive shadow in the control unit. In cycle E_m - 1 the scheduler
forms slot 0 from that value and from the epoch set, epoch count and
effective window of the next cycle, and in cycle E_m it still adopts W_m from
``ctl_core_w`` for its own epoch registers. Both paths clamp their input to
2..6 and then take the effective window w_m = min(W, w_(m-1) + 1), so slot 0
decodes a_m = m - w_m + 1 and closes a block unless w_m > w_(m-1). Slots 1 to
J_m - 1 take their sets from the epoch registers only. If you drive the core
from a testbench, you can hold ``align_core_in_frame`` low, so that the
scheduler takes ``ctl_core_w_loaded`` as the next W in every cycle, and give
``ctl_core_w`` that value a cycle later, as ``tb_dec_core`` does. The core
tests then never select the shadow's held W or its load at a frame start, and
only the top-level tests, where the control unit's shadow is the reference,
check that part. The checkers assert that the scheduler's next W equals
``ctl_core_w`` of the following cycle, that ``ctl_core_w_loaded`` equals the
W that the shadow would load, and that slot 0 decodes a_m of the effective
window w_m and closes a block exactly when w_m <= w_(m-1). The test
``dec_core_w_at_start`` drives the planned W only in the cycle of each epoch
start, and 6 (or 2 where the plan is 6) in every other cycle. The selects
inside the output merge stay as they are, because they come from
registers of the output merge and the flip map. Note that Yosys merges flops
with the same inputs, so the copies are kept apart only where each sits in a
unit that ``make synth`` maps on its own.

Window memory
-------------

Delay line
~~~~~~~~~~

The delay line holds 2,048 row pairs as 1,024 entries of two row pairs, entry
e = (row-pair index div 2) mod 1,024 in bank e mod 2 at address e div 2. Each
bank is one ``acf_ram_sp`` of 512 x 2,560 bits. An entry is written once its
odd row pair has arrived, through a one-entry write buffer per bank that
writes in the first cycle the bank is not read. The output reads an entry in
the cycle its first row pair is due and keeps the second row pair for the
following cycle, so it reads at most one entry per cycle and each bank at most
every other cycle. A bank takes a new entry every fourth cycle, so the write
buffer never holds more than one. A row pair stays in the delay line at most
1,960 + ``GEN_LAT`` cycles, less than the 2,048 cycles after which its entry
is overwritten.

Flip map
~~~~~~~~

The flip map holds one bit for every bit of 7 blocks. A row pair is five
segments of 256 bits, and the words of the previous section fill 80 banks
(16 rows by 5 columns) of 140 words x 256 bits, each an ``acf_ram_sp``, with
the 11,200 tags in flip-flops. A tag that is clear makes its word read as
zero. The tags of block slot m mod 7 are cleared at the end of cycle
E_(m+1), before block m takes its first flip in epoch m+1 and after block
m-7 has left the output. A flip-map entry is written at most 10 cycles after
its push, because a bank holds at most four queued entries and one in flight
and sees at most one output read in any 14 cycles, so nothing of block m-7 is
pending then.

Closing store
~~~~~~~~~~~~~

The closing store holds the stored closing flips in ``CS_DEPTH`` entries of
flip-flops. An entry holds a valid bit, the block slot, the row p, the row pair
k and the bit of the row pair, 640 (p mod 2) + r for the flip at row p and
column r. In acceptance cycle u the update path presents the closing flips of closing rank
0 to ``CS_DEPTH`` - 1 with their stored flags, and the stored flip of closing
rank n is written at the end of u into the free entry that has n free entries
below it. Because n < cs_free, that entry exists, and no two stored flips
share one.

An entry is freed at the end of the read cycle R of its row pair, in which the
output merge applies it, whether the row pair is the first or the second of
the cycle. A flush and ``rst_n`` free every entry, and a flush cycle writes
none, because it accepts and stores no flip. A stored flip of epoch m is
written by the end of E_m + 47, and its block is read from N = E_m + 48 on, so every
stored flip is in place for the read of its row pair. Every block is output
once, so every entry is freed exactly once.

In E_m + 48 the store registers a 640-bit mask with a one for every row of the
last block closed in E_m + 47 that holds an entry, taken from the entries at
the start of the cycle, before any of them is freed. The retire scan ORs the
mask into the nonzero bits of that set.

Output merge
~~~~~~~~~~~~

Row pair k of a block is read in its read cycle R (see Output timing), from
the delay line and from its five flip-map words. For each word the merge forms

.. code-block:: text

   flips = (tag ? ram : 0)
         ^ (mask of the in-flight read-modify-write when its address matches)
         ^ (masks of every queued entry for the address)
         ^ (bits of every closing store entry of the row pair)

with the tag, the in-flight entry, the queue entries and the closing store
taken at the start of R. Every
flip of the block has been requested by then, since the block closed before
its due cycle. The merge forwards the in-flight entry because its write can be
held back by this very read. The output row pair is ``raw ^ flips``, or
``raw`` when FEC bypass is set. ``ctl_window_fec_bypass`` is sampled in the
read cycle of row pair 0 and held for the frame.

The counts are taken from the flips whatever the bypass setting. Corrected
ones are ``popcount(raw & flips)`` and corrected zeros are
``popcount(~raw & flips)`` over all 1,280 bits. They appear on
``window_ctl_corr_ones`` and ``window_ctl_corr_zeros`` in the cycle the row
pairs are on ``window_deframer_word``, summed over both row pairs in a
catch-up cycle.

Each output row pair carries ``sof`` on row pair 0, its index in ``word``, and
in ``uncorr`` the flag of its block, taken from the block table in cycle
R + 5. The flag is valid from row pair 0. The i-th set retired in epoch m
(i from 0) is scanned in E_m + 52 + i, and its block is the i-th block output
from E_m + 48 on, so row pair 0 of that block is read in E_m + 48 + 302 i or
later. ``core_ctl_uncorr_valid`` pulses with the count in the cycle row pair
319 of a block is on the output.

Output timing
-------------

Each block B_t (t >= 1) has a due cycle N_t = E_(c(t)) + 48, the first cycle
after slot 0 of c(t) has decided all of its flips. The output starts B_t at
O_t and gains g_t cycles on it:

.. code-block:: text

   O_1 = N_1
   O_t = max(N_t, O_(t-1) + 320 - g_(t-1))       t >= 2
   g_t = min(18, O_t - N_t)

At each frame boundary the output therefore compares its present position with
the due cycle. A block that is due later than the end of the previous one
waits, and the output pauses. A block that starts late is output in catch-up,
with two row pairs in g_t of its cycles. The pairs are used in frame order from
this list, and in each pair the first row pair completes no client word, so no
cycle completes more than one client word.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Pair
     - First row pair k of the pair (k, k+1)
   * - 1..2
     - 0, 2
   * - 3..18
     - 18, 37, 56, 75, 94, 112, 131, 150, 169, 188, 207, 225, 244, 263, 282,
       301

Row pair k of B_t is read in cycle R_t(k) = O_t + k - n, where n is the
number of used pairs whose second row pair is at most k. It is on
``window_deframer_word`` (or on ``window_deframer_next_word`` when it is the
second of a pair) in R_t(k) + 6. A frame in catch-up takes 320 - g_t cycles,
and ``m_client_tvalid`` then stays high except in the two cycles that carry
row pairs 0 to 3, so a full catch-up gains 18 cycles per frame.

In steady state N_t = E_(t+W) + 48, and row pair k of every block leaves the
window 320 W + 46 cycles after its generator write. The latency at the ports
is 320 W + 46 + ``ALIGN_LAT`` + ``GEN_LAT`` + the deframer and client adapter
latency + 2 (a client word spans up to three row pairs). The target of
320 W + 64 holds when the aligner, the generator, the deframer and the client
adapter together take at most 16 cycles. No term depends on data.

The output never exceeds the W = 6 latency, whatever the sequence of W. By
induction, O_t <= E_(t+6) + 48 for all t. N_t meets it because c(t) <= t + 6
(w_m <= 6), and O_(t-1) + 320 - g_(t-1) meets it because
O_(t-1) <= E_(t+5) + 48. Catch-up only lowers the latency of later row pairs.

After a decrease from 6 to 2, the block that is due first is output at its due
cycle, and the next 72 frames catch up (71 of 302 cycles and one of 318,
1,280 cycles in all). The 74th frame output after the change is at the W = 2
target. The following table gives the outcome of sequences with each change
one epoch after the last, as latency from generator write to window output.

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 16 32

   * - W sequence
     - Highest latency
     - Catch-up frames
     - Pause cycles
     - Settled latency
   * - 6-2
     - 1,966 (W = 6)
     - 72
     - 0
     - 686 (W = 2)
   * - 6-2-6
     - 1,966 (W = 6)
     - 4
     - 72
     - 1,966 (W = 6)
   * - 6-5-6
     - 1,966 (W = 6)
     - 1
     - 18
     - 1,966 (W = 6)
   * - 4-2-3
     - 1,326 (W = 4)
     - 18
     - 0
     - 1,006 (W = 3)
   * - 2-6-2
     - 1,006 (W = 3)
     - 18
     - 320
     - 686 (W = 2)

No row pair is skipped or repeated in any of them, because every block is
output once, whole and in order. ``window_ctl_adjusting`` is high in every
cycle of a frame output with g_t > 0, and in every cycle without an output row
pair after the first output since lock.

Invariants
----------

You can check each of these statements from the ports and the state of the
core alone. The reference model checks all three in every run. The bound
checkers of the update path, the window memory and the scheduler assert the
parts of the second and third that their own ports show: each accepted flip
pushed once to each of its queues with its crossing term, every flip-map word
equal to the XOR of the masks requested for it, and the slot and output
timing. A bound checker (``acf_syn_inv_chk``) keeps its own copy of the
blocks of the window, applies every committed flip, and asserts the first
statement in cycle S_j + 52 of every slot, together with the commit, own
write-back and freed-set parts of the second. It also asserts that the own
write-backs of every acceptance cycle u are the only writes into the decoded
set's memory in u + 1. Each syndrome queue has a
checker of its own (``acf_syn_queue_chk``) that holds a reference queue and
asserts that entries leave in order, once each, within four cycles, and
SymbiYosys proves the same properties for every input sequence
(``make formal``), together with the drain of a queue fed only in the
acceptance cycles of its slot. Each flip-map bank has a checker
(``acf_fm_bank_chk``) that holds a reference queue of addresses and the XOR of
every mask accepted for each word, which it clears when the word's block slot is cleared. It asserts the port order, the occupancy,
the tail and that every output read returns that XOR, and SymbiYosys proves
the same for any one word of a bank. The window memory checker also holds a
reference copy of the closing store, and it asserts the free count and the
bits that the store gives every read. ``acf_syn_inv_chk`` takes the stored
flips of each acceptance cycle and applies them to its copy of the blocks,
with their crossing terms left pending as invariant 1 states. At the top level a further checker (``acf_rx_timing_chk``)
rebuilds the schedule from the generator writes, ``ctl_core_w`` and RX_SRST
alone, and asserts in every cycle that each slot issues, is accepted and
drains on time, that the window outputs the planned row pair, and that
``m_client_tvalid`` is high in exactly the cycles of the slot map, at a
latency of at most 320 W + 64. All of these checkers are bound in the
decoding-core testbench and in every top-level test.

1. **Syndromes match the corrected data.** In cycle S_j + 52 of every slot,
   for every stored set t other than the forming set, including a retiring set
   that is not yet freed, and for every codeword r, the stored word equals the
   syndrome of codeword r of set t computed from the corrected blocks. A
   corrected block is the received block XOR its flips as the output merge
   forms them (tagged word, in-flight mask, queued mask) and its stored flips,
   also those whose entries have been freed.
   The primer block is the received block XOR the primer flips applied so far. In
   set a_m - 1 the stored word of codeword p also holds the crossing terms of
   the stored flips in row p.
2. **Every accepted flip updates both codewords exactly once.** An entry
   leaves its queue exactly once and is committed exactly once. Over a slot,
   the XOR of the deltas committed to each codeword equals the XOR of the
   crossing terms of the accepted flips aimed at it, and each own write-back
   equals the XOR of S(p) over the lane's accepted, stored and primer flips.
   A stored flip updates its own codeword exactly once and is applied to the
   output exactly once. Over the
   life of a block slot, the XOR of all masks committed to each flip-map word
   equals the accepted flips in it. No commit reaches a set outside s-1 and s+1 of its
   slot, and no write reaches a freed set before its reuse.
3. **Output timing does not depend on data.** The valid, ``sof`` and ``word``
   fields of both output ports follow the recurrence of Output timing,
   computed from the lock cycle and the W_m sequence alone.

Decoding core test plan
-----------------------

The cases cover the failing cases of the design review and the two cases of
retirement above. Every case compares the output bit for bit with the
reference model and runs with the three invariants bound, so you can rely on
the checker to catch a broken invariant even when the output still matches.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Stimulus and pass condition
   * - Row bursts
     - Bursts of 16, 96 and 640 bits along one row, at W = 2 and W = 6. All
       bits are corrected and no lane is deferred.
   * - In-flight forward
     - At W = 2, a flip into row pair k of the outgoing block whose flip-map
       read-modify-write reads its word one cycle before the output read of
       row pair k, and a second one two cycles before.
   * - Retiring set
     - Error ratios where some frames fail. Invariant 1 holds on the retiring
       set, and ``m_client_tuser`` and the uncorrectable count match the model.
   * - Lock and re-lock
     - Lock and re-lock at 1e-3 and 2e-3. The first delivered frame is the
       second block after sync, and set 1 is decoded with its primer flips.
   * - W sequences
     - 6-2-6, 6-5-6, 4-2-3 and 2-6-2 with each change one epoch after the
       last, and 6-2 alone. No word is lost or repeated, the latency never
       exceeds the W = 6 figure, and catch-up frames, pauses and settled
       latency match the table in Output timing.
   * - Shrink with failures
     - A decrease from 6 to 2 with an uncorrectable codeword in each of the
       five sets dropped at once. Each of the five frames has
       ``m_client_tuser`` high and its own count.
   * - Correction during catch-up
     - Errors placed so that slot 0 flips bits of B_(a_m - 1) in epochs of a
       catch-up. No write reaches a freed set, and every scan follows the last
       correction of its block.
   * - Full queues and port limits
     - Three backward groups of one issue cycle aim at one syndrome queue, so
       the group of rank 2 is deferred whole by the port limit while ranks 0
       and 1 append. A rank-1 group into a syndrome queue with free = 1 is
       deferred by occupancy. A forward flip-map group whose flips come from
       lanes 2i and 2i + 1 loses one flip whose forward syndrome group is
       deferred and appends only the other flips' bits. A forward syndrome
       group is deferred whole when the flip-map group of one of its flips
       does not fit. In a closing slot, a backward group takes the flip-map
       port ahead of a forward word of a lower lane, and a forward group is
       deferred when it would leave fewer than ``FM_KEEP`` entries free.
       DEFERRED counts each lane with a deferred flip once, and dropped,
       stored and primer flips never count. The residual bits of each block
       match the model.
   * - Closing store
     - At W = 2, closing flips that slot 0 cannot queue because of a
       syndrome-queue port limit, a full syndrome queue and a flip-map queue
       filled by closing groups. They are stored, every bit is corrected, and
       the uncorrectable count of each block matches the model. A case with
       16 lanes that each flip two bits in eight rows of one backward queue
       fills the store, and exactly the flips of closing rank cs_free and
       above are lost and counted as deferred lanes.
   * - Closing flips under queue pressure
     - Random errors at 1e-3 and at 4e-3 at every W. Every block also gets
       eight clusters of two rows of one backward syndrome queue, with four
       errors each in one issue cycle, and four trains into one flip-map bank,
       with a forward word every other issue cycle and a row with four errors
       every third, and a further run at 4e-3 puts four stalled rows of one
       backward queue into one issue cycle. The model checks in every run that
       a closing flip is lost only in a cycle whose closing flips and held
       entries exceed ``CS_DEPTH``, and it reports the stored and lost closing
       flips. With the seeds of the test list no closing flip is lost and at
       W = 2 some closing flip is stored.
   * - Column patterns
     - Line errors every 1,280 bits (ERR_GAP = 1280), which put an error at
       column 639 of every odd row, and a column burst of 16 rows within one
       issue cycle. Each issue cycle makes one forward syndrome group, nothing
       is deferred and every bit is corrected.
   * - Tail merge
     - A flip-map group whose address equals the tail of a queue that pops in
       the same cycle merges only when another entry stays. A target held by
       two entries is committed and forwarded to the output from both.
   * - Loss of frame and reset
     - Loss of frame and ``rx_srst`` in the middle of an output frame, then a
       new lock. Output stops at once and restarts after W blocks.
