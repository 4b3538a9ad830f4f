=====================
Arcata-FEC interface
=====================

Arcata-FEC carries one 400 Gb/s client in a 426.67 Gb/s line. You feed it
1,280-bit client words on ``s_client`` and it sends one 1,280-bit line word on
``tx_line_data`` every cycle. On receive it finds the frame in
``rx_line_data`` at any bit offset, corrects it with an iterative staircase
decoder over a window of W blocks and returns the client words on
``m_client``. Everything runs on ``clk`` at 333.33 MHz.

This document gives what is seen at the ports and registers, fully enough to
build a reference model from. The microarchitecture is in the architecture
document.

Ports
=====

All ports are synchronous to ``clk`` and sampled on its rising edge. The
reset column gives the value of an output while ``rst_n`` holds the block in
reset. The block leaves reset in cycle R, and section Resets gives R and when
each output starts after it.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 10 54

   * - Port
     - Dir
     - Width
     - Reset
     - Meaning
   * - ``clk``
     - in
     - 1
     - –
     - Clock, 333.33 MHz
   * - ``rst_n``
     - in
     - 1
     - –
     - Asynchronous reset, active low, release synchronized inside
   * - ``paddr``
     - in
     - 12
     - –
     - APB4 byte address
   * - ``psel``
     - in
     - 1
     - –
     - APB4 select
   * - ``penable``
     - in
     - 1
     - –
     - APB4 enable
   * - ``pwrite``
     - in
     - 1
     - –
     - APB4 write
   * - ``pwdata``
     - in
     - 32
     - –
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - –
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - –
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - 0
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - 0
     - Low while the block is in reset and high otherwise, so every access
       completes in its first access cycle
   * - ``pslverr``
     - out
     - 1
     - 0
     - High in the completing cycle of an access to an unmapped address, low
       otherwise
   * - ``irq``
     - out
     - 1
     - 0
     - Interrupt request, level, high while an enabled interrupt status bit is
       set
   * - ``s_client_tvalid``
     - in
     - 1
     - –
     - Transmit client word valid
   * - ``s_client_tready``
     - out
     - 1
     - 0
     - Transmit client word ready, depends on ``s_client_tdest``
   * - ``s_client_tdata``
     - in
     - 1,280
     - –
     - Transmit client word, bit 0 sent first
   * - ``s_client_tdest``
     - in
     - 2
     - –
     - Channel of the transmit client word
   * - ``m_client_tvalid``
     - out
     - 1
     - 0
     - Receive client word valid, no ``tready``
   * - ``m_client_tdata``
     - out
     - 1,280
     - not reset
     - Receive client word, bit 0 received first
   * - ``m_client_tdest``
     - out
     - 2
     - not reset
     - Channel of the receive client word
   * - ``m_client_tuser``
     - out
     - 1
     - not reset
     - The word belongs to a frame that kept an uncorrectable codeword
   * - ``s_gcc_tvalid``
     - in
     - 1
     - –
     - Transmit GCC byte valid
   * - ``s_gcc_tready``
     - out
     - 1
     - 0
     - Transmit GCC byte ready
   * - ``s_gcc_tdata``
     - in
     - 8
     - –
     - Transmit GCC byte, bit 0 sent first
   * - ``m_gcc_tvalid``
     - out
     - 1
     - 0
     - Receive GCC byte valid
   * - ``m_gcc_tready``
     - in
     - 1
     - –
     - Receive GCC byte ready
   * - ``m_gcc_tdata``
     - out
     - 8
     - not reset
     - Receive GCC byte, bit 0 received first
   * - ``tx_line_data``
     - out
     - 1,280
     - 0
     - Transmit line word, one every cycle, bit 0 first
   * - ``rx_line_data``
     - in
     - 1,280
     - –
     - Receive line word, one every cycle, bit 0 first, any bit offset

The receive client port has no ``tready`` because the client mapper must take
the stream at line rate. The data, ``tdest`` and ``tuser`` outputs of
``m_client`` and the data of ``m_gcc`` are defined only while their
``tvalid`` is high.

Every input except ``rst_n`` must be valid from 600 ps after the rising edge
of ``clk`` and held until 20 ps after the next one. Every output settles by
600 ps before the next rising edge and can change from 0 ps after the edge.
These budgets hold at the slow and the fast corner, and the units at the ports
are laid out with them (sign-off report, section Layout). ``prdata`` and
``pslverr`` follow ``psel``, ``penable``, ``pwrite`` and ``paddr`` through
gates in the same cycle, and ``s_client_tready`` follows ``s_client_tdest``,
so a path from your APB master or client source through the block and back
to it must fit in one cycle with both budgets. ``pready`` leaves a register.
``rst_n`` is synchronized inside the block.

Frame format
============

A frame is 320 line words. Line word k of a frame (k = 0..319) carries row
2k of the block in bits 0..639 and row 2k+1 in bits 640..1,279, and bit c of
a row is column c of the block. Columns 0..605 of a row carry information and
columns 606..639 its parity.

The information bits of a frame are numbered 0..387,839 in the order they are
sent. Information bit 1,212k + j is column j of row 2k for j < 606, and column
j - 606 of row 2k + 1 otherwise. Bits 0..3,839 are the overhead and bits
3,840..387,839 the payload. Payload bit b is bit (b mod 1,280) of client word
(b div 1,280), so a frame carries client words 0..299, called slots.

Overhead
--------

Multi-bit fields are sent least significant bit first, so field bit i is
information bit (start + i).

.. list-table::
   :header-rows: 1

   * - Information bits
     - Field
     - Content
   * - 0..127
     - Marker
     - ``128'h1A3C_89F6_BA46_2A65_6A5F_8139_184F_DAF4``, bit i of the constant is information bit i, never scrambled
   * - 128..159
     - Frame counter
     - Counts frames from 0 after a transmit reset and wraps, its low 8 bits number the multiframe
   * - 160..175
     - Mode ID
     - See below
   * - 176..183
     - BDI
     - Bit 0 is the backward defect indication, bits 1..7 are zero
   * - 184..199
     - BEI
     - Sum of the uncorrectable counts of the frames that the local receiver finished outputting from the BEI take of the last frame sent to that of this frame, saturating at 65,535
   * - 200..215
     - GCC count
     - Number of GCC bytes in this frame, 0..256
   * - 216..2,263
     - GCC bytes
     - Byte n occupies bits 216 + 8n .. 223 + 8n, bit 0 of the byte first
   * - 2,264..3,839
     - Reserved
     - Zero before scrambling

.. list-table:: Mode ID
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 1:0
     - CUR_CHAN
     - Channelization of this frame: 0 is 1x400G, 1 is 2x200G, 2 is 4x100G, 3 is reserved
   * - 2
     - FEC_BYPASS
     - The transmitter sends zero parity
   * - 3
     - ANN_VALID
     - This frame announces a channelization change
   * - 5:4
     - ANN_CHAN
     - Channelization after the change
   * - 7:6
     - Reserved
     - Zero, ignored by the receiver
   * - 15:8
     - ANN_FC
     - Low 8 bits of the frame counter of the first frame with the new channelization

ANN_CHAN and ANN_FC are zero when ANN_VALID is clear, and GCC bytes beyond
the count are zero before scrambling.

BDI is set while the local receiver is out of frame (aligner in hunt or
presync) or in loss of multiframe, or while the receive path is in reset.
BEI carries the uncorrectable count of every frame that finishes output in the
local receiver (its row pair 319 leaves the decoder), each in one transmit
frame up to the saturation of the field, and is zero when no counted frame
finished since the take of the previous frame sent. Section Counter and interrupt timing gives the cycle of the
receive state that each frame reports.

Scrambler
---------

Information bits 128..387,839 are XORed with the sequence b(n), where
information bit 128 + n takes b(n). The sequence follows
b(n) = b(n - 28) XOR b(n - 31) with b(-1) .. b(-31) all one, so it restarts
from the all-ones state at information bit 128 of every frame. The marker is
sent as it is. Parity is computed over the scrambled information and is never
scrambled.

Component code
--------------

Blocks are numbered B_t in the order they are sent. Codeword r (r = 0..639)
of set t is column r of B_(t-1) followed by row r of B_t, 1,280 positions:
position i < 640 is row i of column r of B_(t-1), and position 640 + c is
column c of row r of B_t. Positions 0..1,245 carry information, 1,246..1,278
the BCH parity and 1,279 the overall parity.

The field is GF(2^11) with the primitive polynomial x^11 + x^2 + 1, and alpha
is a root of it. Field elements are 11-bit vectors in the polynomial basis,
bit j the coefficient of alpha^j. Position i < 1,279 is the coefficient of
x^(1278 - i). The code is the narrow-sense BCH(2047, 2014) code with t = 3,
whose generator is the product of the minimal polynomials of alpha,
alpha^3 and alpha^5 (degree 33), shortened to 1,279 bits. The BCH parity is
the remainder of the information polynomial times x^33 divided by the
generator, and position 1,246 + j holds the coefficient of x^(32 - j).
Position 1,279 is the XOR of positions 0..1,278.

The syndrome of a codeword is 34 bits: S1, S3 and S5 of 11 bits each and the
overall parity P. A one at position i < 1,279 contributes
S(i) = (alpha^e, alpha^(3e), alpha^(5e), 1) with e = 1278 - i, and a one at
position 1,279 contributes (0, 0, 0, 1). A valid codeword has syndrome zero.
In the 34-bit vector S1 is bits 10:0, S3 bits 21:11, S5 bits 32:22 and P bit
33.

The transmitter takes B_(-1) as all zeros after its reset, so the first frame
after a transmit reset is a valid codeword set on its own. With transmit FEC
bypass the parity columns are sent as zeros. Otherwise the parity of frame f
covers B_(f-1) as the encoder formed it for frame f - 1, with zero parity
columns when that frame was sent in bypass. A frame that the line PRBS
generator or line loopback kept off the line counts with the parity it was
formed with.

Channelization
==============

Slot k of a frame belongs to channel k mod N, where N is 1, 2 or 4 by the
frame's channelization. The client word of slot k is the oldest word of that
channel's FIFO. Channel c is active when c < N for the channelization in use,
or for the announced one while an announcement runs.

.. list-table::
   :header-rows: 1

   * - CHAN
     - Mode
     - N
     - Channels
   * - 0
     - 1x400G
     - 1
     - 0
   * - 1
     - 2x200G
     - 2
     - 0, 1
   * - 2
     - 4x100G
     - 4
     - 0..3

A change is announced in band. When the transmit channelization register
differs from the channelization in use and no announcement runs, the
transmitter announces the new value in the three frames F0, F0 + 1 and
F0 + 2 that start after the write took effect, with ANN_FC equal to the low
byte of the frame counter of F0 + 3, and switches at F0 + 3. A write during an
announcement waits for the switch, and if the register then differs from the
new channelization, the next announcement starts with frame F0 + 4. At the
switch the FIFOs of channels that lose their slots are flushed and their
words counted as drops. The first frame after a transmit reset uses the
register value at once.

The receiver decides the channelization of each frame it outputs from that
frame's own mode ID and the ones before it. After reset the channelization in
use is 1x400G.

1. On the first frame delivered after lock it adopts CUR_CHAN, unless it is 3,
   and clears any armed switch. Rules 2 and 3 do not apply to that frame.
2. It arms a switch when two consecutive frames carry identical announcements
   (ANN_VALID set, same ANN_CHAN and ANN_FC, ANN_CHAN not 3), and switches at
   the frame whose counter low byte equals the armed ANN_FC. That frame
   disarms, and a frame that completes a new identical pair arms again, even
   the frame where the old arming switches.
3. When three consecutive frames carry the same CUR_CHAN, other than 3 and
   different from the channelization of the frame before, it adopts that value
   for the third of them. Rule 3 takes priority over rule 2.

The first frame after lock counts as the first of the three frames of rule 3,
and its announcement can pair with that of the next frame for rule 2. The
armed switch is used up at the frame whose counter equals ANN_FC, also when
rule 3 decides that frame.

A single errored mode ID therefore never changes the demultiplexing, and a
receiver that missed an announcement recovers within three frames.

Transmit path
=============

``s_client`` is AXI4-Stream. A word is taken into the two-word FIFO of its
``tdest`` channel. ``s_client_tready`` is high exactly when the transmit path
is running and the channel of ``tdest`` is inactive or holds fewer than two
words, so it depends on ``tdest``. A word leaving the FIFO in the same cycle
does not make room for an accept in that cycle. A word whose channel is not
active is accepted, dropped and counted in TX_DROP of that channel. At each
slot the transmitter takes the oldest word of the slot's channel, or sends a
fill word of zeros and counts an underrun of that channel when its FIFO is
empty. The cycles in which the ports start after a reset are given in the
section Resets.

Transmit latency L_TX runs from the cycle in which a client word leaves its
channel FIFO to the cycle in which ``tx_line_data`` carries the first bit of
that word. It is the same for every slot of every frame and at most 32
cycles. Slot j of a frame starts in line word k(j) = floor((3,840 + 1,280 j)
/ 1,212), so if T(f) is the cycle in which ``tx_line_data`` carries word 0 of
frame f, slot j leaves its FIFO in cycle T(f) + k(j) - L_TX. It takes the
oldest word of its channel that was accepted before that cycle. A word
accepted in cycle a can leave its FIFO in cycle a + 1 at the earliest.

Channel activity, the flush at a switch and the drop of inactive words all
change in the cycle in which slot 0 of the frame leaves its FIFO, before
that slot is taken. A word accepted in that cycle is judged by the new
activity.

After a reset the activity of frame 0 holds from the first cycle in which
``s_client_tready`` can be high (R + 1 after ``rst_n``, c' + 2 after
TX_SRST, section Resets), so every word accepted before slot 0 of frame 0 is
judged by the channelization of frame 0. After TX_SRST that is the
TX_CFG.CHAN value held in cycle c', which is the transmit boundary of frame 0
(section Shadow copies), or the channelization in use before when that value
is 3. A CHAN write during the reset therefore applies to frame 0, and a word
for a channel that frame 0 does not carry is dropped and counted from c' + 2.

.. list-table:: Transmit timing constants
   :header-rows: 1

   * - Constant
     - Cycles
     - Meaning
   * - L_TX
     - 10
     - Slot FIFO exit to the first bit on ``tx_line_data``
   * - L_GCC
     - 7
     - Lead of the GCC snapshot of frame f before T(f)
   * - L_CFG
     - 12
     - Lead of the transmit frame boundary of frame f before T(f)
   * - L_BACK
     - 8
     - Lead of the receive state that BDI and BEI of frame f report, before
       T(f)

GCC bytes on ``s_gcc`` go into a transmit buffer. Frame f carries the bytes
accepted before cycle T(f) - L_GCC and not yet sent, up to 256, in order, and
sets the GCC count. ``s_gcc_tready`` is low in a cycle that starts with 256
bytes not yet assigned to a frame, also when the snapshot of the next frame
takes bytes in that cycle, and while the transmit path is in reset or has not
yet started after it. A frame takes its snapshot whether or not it reaches
the line, so the bytes of a frame that the line PRBS generator or line
loopback replaces are lost, as are its client words. No byte is lost or
repeated otherwise, outside a transmit reset.

Line stage
----------

The line PRBS31 generator, when enabled, replaces the whole transmitted word.
Line bit n of its sequence is p(n) = p(n - 28) XOR p(n - 31), with n counted
from bit 0 of word 0 of the frame in which the generator was switched on and
p(-1) .. p(-31) all one, so word w after that carries p(1280w) ..
p(1280w + 1279) in bits 0..1,279. The generator only replaces the data, so
the frame timing goes on underneath it.

The PRBS checker looks at ``rx_line_data`` as it arrives, without alignment.
For each received bit r(n) it predicts r(n - 28) XOR r(n - 31) and counts a
mismatch as one error. A single line error therefore counts three times once
the checker has seen 31 bits. The checker counts the words that arrive while
the PRBS_CHK_EN value in use is one, as section Shadow copies gives. It
predicts the first word it counts from the last 31 bits of the word before it
on ``rx_line_data``, so it keeps no history across a disable, RX_SRST or
``rst_n``, and a clean PRBS31 stream gives no error from the first word.

The line stage takes its transmit settings (PRBS_GEN_EN, LINE_LOOPBACK,
ERR_RATIO_EN, ERR_GAP, ERR_BURST_EN and ERR_BURST) when it sends word 0 of a
frame, so a setting applies to whole frames on the line. While TX_SRST holds the transmit path in
reset, the line stage takes them in every cycle, so a LINE_LOOPBACK write that
completes in cycle w is in use from w + 2 (section Shadow copies), and
``tx_line_data`` carries the looped words, or zeros, from w + 4 on, for a
write of one and of zero alike.

Error insertion flips transmitted bits after the PRBS generator and the
encoder. With ERR_RATIO_EN set, the last bit of every group of G consecutive
line bits is flipped, where G is the value of ERR_GAP in use. Groups are
counted from bit 0 of word 0 of the frame in which ERR_RATIO_EN was switched
on or the G in use changed, and run on across frames. The G in use is the
limited value, so a write of 50 over a G of 100 restarts nothing. With
ERR_BURST_EN set, bits POS .. min(POS + LEN, 1280) - 1 of line word WORD of
every transmitted frame are flipped. Both can run at once, in which case a bit
in both is flipped once.

Line loopback drives ``tx_line_data`` from ``rx_line_data``, unchanged, two
cycles later. It takes priority over the PRBS generator, and no error is
inserted into the looped words. The transmit path keeps running behind it, so
its FIFOs drain and count underruns as before, and a PRBS generator or error
insertion in use advances with every word as if its words were sent.

Client loopback drives ``m_client`` from the transmit slot stream, each
slot's word with its channel as ``tdest`` and ``tuser`` low, one cycle after
the word leaves its FIFO, so slot j of
transmit frame f is on ``m_client`` in cycle T(f) + k(j) - L_TX + 1. A fill
word is looped like a client word, and ``m_client_tvalid`` is low in every
looped cycle that follows no slot exit. The decoded receive output is then
not sent, while ``m_gcc``, the counters and STATUS still follow the line
receiver.

Receive path
============

The aligner searches ``rx_line_data`` for the marker at every bit offset. The
marker of a frame lies at offset o (0..1,279) of a word when its bit i is bit
o + i of that word, or bit o + i - 1,280 of the next word for o + i > 1,279.
In hunt the aligner searches every received word once, as a window of its
1,280 offsets. An offset of a window is a candidate when at least 8 of the 16
eight-bit chunks of the marker (marker bits 8i .. 8i + 7) match exactly, so
every offset within a Hamming distance of 8 is a candidate. Only the lowest
candidate of a window is compared with T, and it is a hit when its distance
to the marker is at most T. A window whose lowest candidate fails therefore
gives no hit, even when a higher candidate would pass. The window of the word in
cycle x is compared with the T in use in x + 6. After a marker returns the
aligner to hunt, the first word searched is the one in L(m) + 2. Outside hunt the
aligner checks only the expected marker, at offset o every 320 words, and the
marker is good when its distance is at most T and bad otherwise.

.. list-table:: Aligner states
   :header-rows: 1

   * - State
     - Event
     - Next state
   * - Hunt
     - Hit at offset o
     - Presync, expecting the marker 320 words later at o
   * - Presync
     - Good marker that makes N_LOCK good markers in a row, counting the hit
     - Sync (lock)
   * - Presync
     - Bad marker
     - Hunt
   * - Sync
     - Bad marker, N_LOSS of one
     - Hunt, loss of frame
   * - Sync
     - Bad marker, N_LOSS above one
     - Loss
   * - Loss
     - Good marker
     - Sync
   * - Loss
     - Bad marker that makes N_LOSS bad markers in a row, counting the one
       that left sync
     - Hunt, loss of frame

A lock is an entry into sync from presync. A return from loss to sync is not
a lock: the decoder keeps running, and no block primes it again.

No port accepts a transfer while the logic behind it is in reset, so line bits
that reach the aligner while the receive path is held in reset by ``rst_n`` or
RX_SRST never count toward a marker. The search starts with the first word
after the release. Because ``rx_line_data`` is registered once on its way to
the aligner, by a data register that has no reset and loads in every cycle,
that word is the one on ``rx_line_data`` in the last cycle of the reset. That
is the cycle in which the CTRL write that clears RX_SRST completes, or the
cycle before the block leaves reset after ``rst_n``. A marker in earlier
words is ignored even if its last bits arrive after the release.

The aligner latency, from the cycle in which ``rx_line_data`` carries the
first bit of a row pair to the cycle in which the aligned row pair leaves the
aligner, is 5 cycles.

The receiver is in frame in sync and loss. The aligner enters loss of frame
when it goes from loss to hunt, or from sync to hunt with N_LOSS of one, and
it stays in loss of frame through hunt and presync until it reaches sync
again. A return to hunt by RX_SRST is not a loss of frame. The first block
after a lock only primes the decoder and is never output.
Output starts with the next block and stops when the aligner leaves sync and
loss. With the default thresholds the aligner is in sync at the second marker
it sees.

Receive latency runs from the cycle in which ``rx_line_data`` carries the
first bit of a client word to the cycle in which ``m_client`` carries that
word. It is at most W x 320 + 64 cycles, does not depend on data or errors,
and is the same for every word at the same frame position once any pause or
catch-up has finished.

A new W reaches the decoder at the first epoch start after its receive shadow
loads. On an increase the window grows by one block per epoch and the output
pauses between frames until the latency reaches the new target. On a decrease
the window shrinks at once, and the output catches up: it sends frames back
to back, with two row pairs in some of their cycles, until the latency
reaches the new target. No word is lost or repeated, and the latency never
exceeds the W = 6 figure. Section Decoding schedule gives the cycle of every
output row pair, and the output timing section it names works through a
change from 6 to 2.

STATUS.W_IN_USE shows the effective window of the running epoch, which grows
by one per epoch after a lock or an increase of W and falls to the new W in
the first epoch of a decrease, while the output still catches up. It is 0
while the decoder is idle (in reset, out of frame, and during the primer
block after a lock) and 1 in the first epoch after a lock. STATUS.OUT_ADJUSTING
is set in every cycle of a catch-up frame and of a pause, and it is clear
from a reset or a loss of frame until the first output after the next lock.
Section Status, counters and interrupts gives the cycles of both.

``m_client_tuser`` is high on every word of a frame whose codeword set still
held a nonzero syndrome after its last decode. The uncorrectable count of the
frame is the number of such codewords. A row of the frame that took a flip
from the closing store (architecture document, section Closing flips) is
always counted, even when the flip corrected its last error, because the
store does not update the row's syndrome. A corrected frame can therefore be
marked and counted, but a store flip that was a miscorrection is never left
unmarked.

An output frame is a frame whose row pair 0 leaves the decoder, and it
finishes output when its row pair 319 leaves the decoder, in cycle D(f, 319)
(section Counter and interrupt timing). This holds under client loopback as
well, although ``m_client`` then does not carry the decoded frames. The count
goes to UNCORR and to the BEI sum when the frame finishes output, and
RX_FRAMES counts the frame at the same time. A frame cut short by loss of
frame or RX_SRST is not counted. Loss of frame declared at the marker of line
frame m flushes the decoder in cycle L(m) + 8, after the row pair of that
cycle has left it, so a frame with D(g, 319) <= L(m) + 8 finishes output and
is counted, and the frame after it is cut short. Such a frame can finish
while STATUS.IN_FRAME is already zero. RX_SRST set by a CTRL write that completes in cycle c flushes
the decoder in cycle c + 1, after the row pair of that cycle has left it, so
a frame with D(f, 319) <= c + 1 is counted. Because ``m_client`` carries no
word from c + 1 on, a frame with D(f, 319) in c - 3 .. c + 1 is counted
although its words due on ``m_client`` from c + 1 on are never delivered.

The BEI field of a received frame is taken when its row pair 0 is output.
BEI_ACC adds it and IRQ_STATUS bit 8 is set for a nonzero value, also for a
frame that is cut short later. With receive FEC bypass the receiver still
decodes and counts, and it outputs the received data uncorrected.

Received GCC bytes are written into a 512-byte FIFO on ``m_gcc`` in order as
each frame is output, also for a frame with uncorrectable codewords. The 512
bytes include the byte offered on ``m_gcc``, and a byte taken in the same
cycle does not make room for a write. A byte that finds the FIFO full is
dropped and counted. A GCC count above 256 is taken as 256. Byte n of frame f
is written in cycle D(f, 1) + 4 + n (section Counter and interrupt timing),
so byte 0 is written in the cycle in which a client word ending in row pair 1
would be on ``m_client``. The four cycles are taken by parity deletion,
descrambling, overhead capture and byte selection ahead of the FIFO. The rule
holds for a catch-up frame, whose row pairs 0 and 1 leave the decoder in one
cycle, and for a frame after a pause. Every frame takes at least 302 cycles,
so the writes of a frame end before those of the next begin. All bytes of a
frame are written even when loss of frame cuts the frame short later, as long
as its row pair 1 is output. A frame whose row pair 1 is not output, because
the decoder is flushed between D(f, 0) and D(f, 1), writes no byte. RX_SRST
stops the writes. A byte written into an empty FIFO is offered on ``m_gcc``
two cycles later, so while ``m_gcc_tready`` is high and the FIFO holds no
older byte, byte n of frame f is on ``m_gcc`` in cycle D(f, 1) + 6 + n. A FIFO that
holds further bytes offers the next one in the cycle after a take.

The frame counter of every output frame, all 32 bits, is compared with the
counter of the previous output frame plus one, modulo 2^32. Three mismatches
in a row declare loss of multiframe, and one match clears it. The comparison
is made at the receive boundary B(f) of the frame (section Shadow copies), and
STATUS.LOMF takes its outcome in cycle B(f) + 2. The multiframe state does
not outlive a loss of frame. When the receiver goes out of frame, or RX_SRST
is set, the reference and the count of mismatches are dropped and
STATUS.LOMF clears (in L(m) + 6 for loss of frame declared at the marker of
line frame m), so it stays zero through hunt and presync. The first frame
output after the next lock only sets the reference. A return from loss to
sync keeps the reference.

``m_client_tdest`` of slot j of output frame f is j mod N, where N follows
from the channelization that the receiver decides for frame f from its own
mode ID and the ones before it (section Channelization). The decision is made
when row pair 0 of the frame reaches the deframer, before any slot of the
frame is output, and STATUS.RX_CHAN shows it. ``m_client_tuser`` of a slot is
the flag of its frame. A frame cut short by loss of frame or a reset never
delivers its incomplete slot.

A received FEC_BYPASS flag different from the RX_CFG.FEC_BYPASS value that
the receiver uses for that frame sets STATUS.MODE_MISMATCH for that frame and
raises its interrupt (table STATUS timing).

Decoding schedule
-----------------

The decoder corrects the received blocks over a window of W blocks with
parallel lanes, and the architecture document fixes its schedule to the cycle.
These sections of its chapter Receive decoding core are part of this
specification: Numbering, Epochs and slots, Lane results, Acceptance and
queues with its subsections, Block state and retirement, Window changes and
loss of frame, Closing store, Output merge, Output timing and Invariants.
Together they give every corrected bit, every DEFERRED count, the
uncorrectable count and ``m_client_tuser`` of every frame, and the cycle of
every output row pair. Their signal names label steps inside the block and are
not ports, and their notes on how the logic is built (registered copies of the
flush, synthesis) change nothing at the ports.

A lane decodes the 34-bit syndrome of its codeword (section Component code)
within the bounded distance and then applies the overall parity. It takes the
set of at most three distinct exponents e in 0..2,046 whose terms
(alpha^e, alpha^(3e), alpha^(5e)) add up to S1, S3 and S5. Such a set is
unique when it exists. The lane fails and returns no flip when there is none
or when an exponent of it is above 1,278, outside the shortened code.
Otherwise the flips are the positions 1278 - e of the set, and position 1,279
is added when P differs from the parity of their number. When the set already
holds three exponents and P differs, the lane fails instead. A syndrome of
zero therefore gives no flip, and one that is zero but for P flips position
1,279 alone.

After each lock the line frames are numbered from the primer, line frame 0,
whose marker brought the aligner into sync, and line frame t carries block
B_t. L(t) is the cycle in which ``rx_line_data`` carries the first bit of its
marker (section Counter and interrupt timing). Epoch m of the decoder starts
in cycle E_m = L(m) for m >= 2, and epoch 1 starts in L(1) + 8 with the first
syndrome of B_1. Output frame f is block B_f, and row pair k of it leaves the
decoder in D(f, k), the cycle in which the output timing section puts it on
``window_deframer_word``. With W unchanged since the lock, the first output
frame, B_1, therefore leaves at the steady-state latency.

.. list-table:: Terms of the decoding schedule
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Meaning
   * - Set t
     - The 640 codewords that join block B_(t-1) to B_t (section Component
       code)
   * - Effective window
     - w_m, the window of epoch m in blocks (section Epochs and slots). It
       grows by one per epoch up to the W taken in E_m, and falls to a lower
       W at once
   * - Slot
     - The part of an epoch in which the lanes decode one set. It begins with
       its issue cycles
   * - Lane
     - One of the decoders that work side by side. In each issue cycle every
       lane reads the syndrome of one codeword of the slot's set and returns
       up to three bit flips
   * - Acceptance cycle
     - The cycle A of section Counter and interrupt timing, a fixed number of
       cycles after an issue cycle, in which every flip of that issue cycle is
       accepted into the correction queues, kept in the closing store or
       deferred
   * - Deferred flip
     - A flip into a block that is still open which neither the queues nor
       the closing store take in its acceptance cycle. It stays in the
       syndrome of its codeword, so a later decode of the set can find it
       again unless the block has closed by then. DEFERRED counts each lane
       that has at least one deferred flip once per acceptance cycle
   * - Closing
     - B_t closes at the end of slot 0 of one epoch. It takes no flip after
       that, and its flag and uncorrectable count are then fixed
   * - Closing store
     - A small store for flips of the closing block that the queues cannot
       take, applied when the block is output
   * - Due cycle
     - The first cycle in which a closed block can be output. A block that
       is due after the previous frame ends waits for it (a pause), and a
       block that starts after its due cycle is output in catch-up

Registers
=========

Registers are 32 bits at word-aligned byte addresses. A read or write acts in
the cycle that completes it (``psel``, ``penable`` and ``pready`` high). The
address is decoded in that cycle. A write to CTRL is also decoded in its setup
phase, so that RX_SRST reaches the decoder in time. ``paddr``, ``pwrite``,
``pwdata`` and ``pstrb`` must therefore be held from the setup phase to
completion, and every setup phase must be followed by its access phase, as
APB4 requires. A master that drops a transfer after the setup phase of a CTRL
write that sets RX_SRST, for example at its own reset, flushes the decoder for
one cycle although CTRL does not change, and the frames in the decoder are
lost. A read returns the value that the
register holds at the start of that cycle, so a write or event in the same
cycle is seen by the next read. In this document the value of a register or
field in cycle n is the value that a read in cycle n returns, and a value
changes (rises, falls, is set or cleared) in cycle n when a read in cycle n
is the first to return the new value. ``prdata`` is zero outside the
completing cycle of a read of a mapped address. Writes honour ``pstrb`` byte
by byte. Reads of reserved bits return zero, and writes to them are ignored.

Every address that is not in the table below is unmapped, which includes
0x02C, 0x058, 0x05C, 0x080 to 0xFFC and every address with ``paddr[1:0]`` not
zero. An access to an unmapped address completes with ``pslverr`` high, a
read there returns zero and a write there changes nothing. A write to ID,
STATUS, PRE_FEC or a counter is ignored without an error and does not clear
the counter.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 14 8 16 14 34

   * - Address
     - Name
     - Access
     - Path
     - Reset
     - Meaning
   * - 0x000
     - ID
     - RO
     - none
     - 0x4143_4631
     - Block identifier
   * - 0x004
     - CTRL
     - RW
     - none, no shadow
     - 0x0000_0000
     - Soft resets
   * - 0x008
     - TX_CFG
     - RW
     - TX
     - 0x0000_0000
     - Transmit channelization and FEC bypass
   * - 0x00C
     - RX_CFG
     - RW
     - RX
     - 0x0000_0006
     - Decoder window and receive FEC bypass
   * - 0x010
     - ALIGN_CFG
     - RW
     - RX
     - 0x0004_0208
     - Aligner thresholds
   * - 0x014
     - LINE_CFG
     - RW
     - TX and RX, by field
     - 0x0000_0000
     - Line PRBS, loopbacks and error insertion
   * - 0x018
     - ERR_GAP
     - RW
     - TX
     - 0x0000_0064
     - Gap of the error insertion by ratio
   * - 0x01C
     - ERR_BURST
     - RW
     - TX
     - 0x0000_0000
     - Position of the error burst
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - none
     - 0x0000_0000
     - Interrupt events
   * - 0x024
     - IRQ_MASK
     - RW
     - none, no shadow
     - 0x0000_0000
     - Interrupt enables
   * - 0x028
     - STATUS
     - RO
     - none
     - 0x0000_0000
     - Receive and transmit state
   * - 0x030
     - CORR_ONES
     - RC
     - none
     - 0
     - Received ones that the decoder flips
   * - 0x034
     - CORR_ZEROS
     - RC
     - none
     - 0
     - Received zeros that the decoder flips
   * - 0x038
     - UNCORR
     - RC
     - none
     - 0
     - Uncorrectable codewords of the output frames
   * - 0x03C
     - DEFERRED
     - RC
     - none
     - 0
     - Decoder lanes with a deferred flip, one per lane and acceptance
       cycle
   * - 0x040
     - PRE_FEC
     - RO
     - none
     - 0
     - Corrected bits in the last completed run of 64 output frames
   * - 0x044
     - LOF_EVENTS
     - RC
     - none
     - 0
     - Entries into loss of frame
   * - 0x048
     - GCC_DROP
     - RC
     - none
     - 0
     - Received GCC bytes dropped at a full FIFO
   * - 0x04C
     - BEI_ACC
     - RC
     - none
     - 0
     - Sum of the received BEI fields
   * - 0x050
     - PRBS_ERR
     - RC
     - none
     - 0
     - PRBS checker errors
   * - 0x054
     - RX_FRAMES
     - RC
     - none
     - 0
     - Frames output, counted when a frame finishes output
   * - 0x060, 0x064, 0x068, 0x06C
     - UNDERRUN0..3
     - RC
     - none
     - 0
     - Fill words sent for channel 0..3
   * - 0x070, 0x074, 0x078, 0x07C
     - TX_DROP0..3
     - RC
     - none
     - 0
     - Words dropped for channel 0..3 (inactive channel or flush)

The fields of each register are listed below. Bits that are not listed are
reserved. The counters are the registers of access RC in the register map.

.. list-table:: Register fields
   :header-rows: 1
   :widths: 14 8 8 18 8 8 36

   * - Register
     - Bits
     - Width
     - Field
     - Access
     - Reset
     - Meaning
   * - ID
     - 31:0
     - 32
     - ID
     - RO
     - 0x4143_4631
     - Block identifier
   * - CTRL
     - 0
     - 1
     - TX_SRST
     - RW
     - 0
     - Holds the transmit path in reset while one
   * - CTRL
     - 1
     - 1
     - RX_SRST
     - RW
     - 0
     - Holds the receive path in reset while one
   * - TX_CFG
     - 1:0
     - 2
     - CHAN
     - RW
     - 0
     - Transmit channelization, 0 is 1x400G, 1 is 2x200G, 2 is 4x100G. A value
       of 3 reads back but is ignored, and the channelization in use stays as
       it is
   * - TX_CFG
     - 2
     - 1
     - FEC_BYPASS
     - RW
     - 0
     - Send zero parity and set FEC_BYPASS in the mode ID
   * - RX_CFG
     - 2:0
     - 3
     - W
     - RW
     - 6
     - Decoder window in blocks. A value outside 2..6 is taken as the nearest
       limit
   * - RX_CFG
     - 3
     - 1
     - FEC_BYPASS
     - RW
     - 0
     - Output the received data uncorrected
   * - ALIGN_CFG
     - 3:0
     - 4
     - T
     - RW
     - 8
     - Largest Hamming distance of a good marker, a value above 8 is taken as 8
   * - ALIGN_CFG
     - 11:8
     - 4
     - N_LOCK
     - RW
     - 2
     - Good markers in a row for sync, a value below 2 is taken as 2
   * - ALIGN_CFG
     - 19:16
     - 4
     - N_LOSS
     - RW
     - 4
     - Bad markers in a row for loss of frame, 0 is taken as 1
   * - LINE_CFG
     - 0
     - 1
     - PRBS_GEN_EN
     - RW, TX
     - 0
     - Send the line PRBS in place of the frames
   * - LINE_CFG
     - 1
     - 1
     - PRBS_CHK_EN
     - RW, RX
     - 0
     - Count PRBS errors on ``rx_line_data`` in PRBS_ERR
   * - LINE_CFG
     - 2
     - 1
     - LINE_LOOPBACK
     - RW, TX
     - 0
     - Drive ``tx_line_data`` from ``rx_line_data``
   * - LINE_CFG
     - 3
     - 1
     - CLIENT_LOOPBACK
     - RW, RX
     - 0
     - Drive ``m_client`` from the transmit slot stream
   * - LINE_CFG
     - 4
     - 1
     - ERR_RATIO_EN
     - RW, TX
     - 0
     - Flip the last bit of every G line bits
   * - LINE_CFG
     - 5
     - 1
     - ERR_BURST_EN
     - RW, TX
     - 0
     - Flip a burst in one line word of every frame
   * - ERR_GAP
     - 15:0
     - 16
     - G
     - RW
     - 100
     - Error gap in line bits, a value below 100 is taken as 100
   * - ERR_BURST
     - 10:0
     - 11
     - POS
     - RW
     - 0
     - First flipped bit of the burst in its line word, 1,280 or more flips
       nothing
   * - ERR_BURST
     - 22:12
     - 11
     - LEN
     - RW
     - 0
     - Burst length in bits, cut at bit 1,279 of the word, 0 flips nothing
   * - ERR_BURST
     - 31:23
     - 9
     - WORD
     - RW
     - 0
     - Line word of the frame that carries the burst, 320 or more flips
       nothing
   * - IRQ_STATUS
     - 10:0
     - 11
     - Events
     - RW1C
     - 0
     - One bit per event (table Interrupt events)
   * - IRQ_MASK
     - 10:0
     - 11
     - Mask
     - RW
     - 0
     - A one enables the event of the same bit onto ``irq``
   * - STATUS
     - 1:0
     - 2
     - ALIGN_STATE
     - RO
     - 0
     - Aligner state, 0 hunt, 1 presync, 2 sync, 3 loss
   * - STATUS
     - 2
     - 1
     - IN_FRAME
     - RO
     - 0
     - The aligner is in sync or loss
   * - STATUS
     - 3
     - 1
     - LOF
     - RO
     - 0
     - Loss of frame, see below
   * - STATUS
     - 4
     - 1
     - LOMF
     - RO
     - 0
     - Loss of multiframe
   * - STATUS
     - 5
     - 1
     - RX_BDI
     - RO
     - 0
     - BDI of the last received frame, 0 from the cycle after IN_FRAME falls (table STATUS timing)
   * - STATUS
     - 6
     - 1
     - MODE_MISMATCH
     - RO
     - 0
     - The frame being output carries a FEC_BYPASS flag other than the one in
       use, see below
   * - STATUS
     - 9:7
     - 3
     - W_IN_USE
     - RO
     - 0
     - Window of the running epoch, 0 while the decoder is idle
   * - STATUS
     - 11:10
     - 2
     - RX_CHAN
     - RO
     - 0
     - Channelization of the last frame the receiver started to output
   * - STATUS
     - 13:12
     - 2
     - TX_CHAN
     - RO
     - 0
     - Channelization of the transmit frame whose boundary passed last
   * - STATUS
     - 14
     - 1
     - TX_ANNOUNCING
     - RO
     - 0
     - That frame announces a channelization change
   * - STATUS
     - 15
     - 1
     - OUT_ADJUSTING
     - RO
     - 0
     - The output pauses or catches up after a change of W or a lock
   * - PRE_FEC
     - 31:0
     - 32
     - PRE_FEC
     - RO
     - 0
     - Corrected bits in the last completed run of 64 output frames
   * - Each counter
     - 31:0
     - 32
     - Count
     - RC
     - 0
     - Events since the last read, saturating at 0xFFFF_FFFF

A field with a limit (W, T, N_LOCK, N_LOSS, G) reads back as written, and the
limit applies to the value the logic uses.

Shadow copies
-------------

Every configuration field has a shadow copy for each path that uses it,
except the fields below. A write goes to the register at once and is read
back at once. It reaches the logic when the shadow of its path loads, and the
shadow then takes the value the register holds. While a path is in reset, and
for the receive path also while it is out of frame, its shadow loads in every
cycle, so a write that completes in cycle c is in use from cycle c + 2.

.. list-table:: Fields without a shadow
   :header-rows: 1
   :widths: 24 76

   * - Field
     - In use
   * - CTRL.TX_SRST, CTRL.RX_SRST
     - From the cycle after the write completes (section Resets)
   * - IRQ_MASK
     - From the cycle after the write completes, on ``irq`` as well
   * - TX_CFG.CHAN
     - Read by the transmitter in the cycles in which the transmit shadow
       loads (its frame boundary and every cycle of a transmit reset), so a
       write is in use with the same delay as a shadowed transmit field. A
       write during an announcement waits as section Channelization gives

The transmit shadow loads at the transmit boundary of frame f, cycle
T(f) - L_CFG. A transmit write that completes before that cycle applies from
frame f on, and one that completes in it or later applies from frame f + 1.
After TX_SRST the boundary of frame 0 is the last cycle of the reset, c'
(section Resets).

The receive shadow loads at the receive boundary of frame f, the cycle in
which the deframer starts the frame. That is 2 cycles after the decoder
outputs row pair 0 of the frame, and 6 cycles before ``m_client`` carries
slot 0 of the frame when frames are output back to back. A receive field
loaded there takes effect as the table gives.

.. list-table:: Receive fields loaded at the boundary B of frame f
   :header-rows: 1

   * - Field
     - Takes effect
   * - W
     - At the first epoch start of the decoder after cycle B (section Receive
       path). A boundary in the cycle of an epoch start is too late for that
       epoch, and the epoch that follows adopts the value
   * - FEC_BYPASS
     - From frame f + 1, the next frame whose row pair 0 the decoder reads,
       both for the output and for STATUS.MODE_MISMATCH
   * - CLIENT_LOOPBACK
     - On ``m_client`` from cycle B + 2, which follows the last slot of
       frame f - 1. Every cycle from B + 2 on carries the looped slot stream
       or the decoded output by the new value, so each output frame is looped
       or decoded as a whole
   * - PRBS_CHK_EN
     - For the words on ``rx_line_data`` from cycle B + 1
   * - ALIGN_CFG.T, N_LOCK, N_LOSS
     - From the next marker that the aligner judges. In hunt, the window of
       the word in cycle x is compared with the T in use in x + 6

Status, counters and interrupts
-------------------------------

The STATUS fields change in the cycles of the table. L(m), B(f) and D(f, k)
are the receive event cycles of section Counter and interrupt timing, and
T(f) is the cycle of word 0 of transmit frame f (section Transmit path).
Section Resets gives the fields under a reset.

.. list-table:: STATUS timing
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Changes in
   * - ALIGN_STATE
     - L(m) + 5 when the marker of line frame m, checked at the expected
       offset, changes the state. L(m) + 7 when a hit in the window of the
       word that carries that marker ends hunt
   * - IN_FRAME
     - With ALIGN_STATE, as section Counter and interrupt timing gives
   * - LOF
     - Set in L(m) + 6 when the marker of line frame m declares loss of
       frame. Cleared with ALIGN_STATE when the aligner reaches sync
   * - LOMF
     - As section Receive path gives
   * - RX_BDI
     - B(f) + 2, to the BDI of output frame f. Zero from L(m) + 6 when the
       marker of line frame m takes the receiver out of frame
   * - MODE_MISMATCH
     - Set in B(f) + 3 by a mismatching output frame f, and cleared in
       B(f + 1) + 1, when the next frame starts. Between two mismatching
       frames it therefore reads zero in B(f + 1) + 1 and B(f + 1) + 2.
       Cleared in L(m) + 6 when the receiver goes out of frame
   * - W_IN_USE
     - w_m in L(m) + 1 for epoch m >= 2, and 1 in L(1) + 9 for epoch 1
       (section Decoding schedule). Zero from the cycle after a flush of the
       decoder, L(m) + 9 for loss of frame declared at the marker of line
       frame m
   * - RX_CHAN
     - B(f) + 1, to the channelization of output frame f
   * - TX_CHAN, TX_ANNOUNCING
     - T(f) - 11, to the values of transmit frame f
   * - OUT_ADJUSTING
     - High in D(f, 0) .. D(f, 319) of every frame that catches up, and in
       every cycle after the first output row pair since a lock in which no
       row pair leaves the decoder (a pause). Low in every other cycle, from
       the cycle after a flush of the decoder, and until the first output
       row pair after a lock

CORR_ONES and CORR_ZEROS count the bits of each output row pair that the
decoder flips, received ones and received zeros, over all 1,280 bits of the
row pair: marker, overhead, payload and parity. They count the same flips
under receive FEC bypass, although the output is then not corrected.

PRE_FEC sums the same counts of the output frames in runs of 64, from the
first output frame after lock. A run is complete at the receive boundary of
the frame after its 64th frame, and it replaces the value there. A run cut
short by loss of frame or a receive reset is dropped, and PRE_FEC keeps the
last completed run. This includes a run whose 64 frames have all been output
when loss of frame is declared or RX_SRST is set before that boundary, for
example while the output pauses after an increase of W. The next run starts
with the first output frame after the next lock. PRE_FEC is not cleared by a
read.

Counters are 32 bits, start at zero and saturate at 0xFFFF_FFFF, where they
stay until read. RC means that a read returns the value and clears the
counter. The events of one cycle add together. For example, TX_DROP of a
channel can count the two words flushed at a switch and a word accepted for
that channel in the same cycle.

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - A frame was output with an uncorrectable codeword
   * - 1
     - A decoder lane had a deferred flip
   * - 2
     - A fill word was sent
   * - 3
     - A transmit word was dropped
   * - 4
     - A received GCC byte was dropped
   * - 5
     - Loss of frame was entered
   * - 6
     - STATUS.LOMF went from zero to one
   * - 7
     - STATUS.RX_BDI went from zero to one
   * - 8
     - A frame was received with nonzero BEI
   * - 9
     - A mode mismatch was seen
   * - 10
     - The PRBS checker counted an error

A status bit is set by its event and cleared by writing one to it. ``irq`` is
high in exactly the cycles in which IRQ_STATUS AND IRQ_MASK, as a read in that
cycle returns them, is nonzero. A status or mask change is therefore seen on
``irq`` from the cycle after the event or write.

Counter and interrupt timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counters, PRE_FEC and the interrupt status bits show each event a fixed
number of cycles after it. The timing table gives the first cycle in which a
read shows the event, as the read whose access phase falls in that cycle
returns it. A read in an earlier cycle returns the value before the event.
The cycle before the first read that shows an event is its increment cycle,
and a counter read or an IRQ_STATUS write in that cycle meets the event as
section Requests that meet gives. The receive events are placed at the ports
by the following cycles.

.. list-table:: Receive event cycles
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Meaning
   * - L(m)
     - ``rx_line_data`` carries the first bit of the marker of line frame m
   * - D(f, k)
     - Row pair k of output frame f leaves the decoder. D(f, 0) is B(f) - 2,
       where B(f) is the receive boundary of the frame (section Shadow
       copies), and a client word whose last bit is in row pair k is on
       ``m_client`` in D(f, k) + 4. In steady state D(f, k) = D(f, 0) + k, and
       D(f, k) is 320 W + 54 cycles after ``rx_line_data`` carries the first
       bit of the row pair. Outside steady state D(f, k) follows section
       Decoding schedule, which also numbers the output frames after a lock
   * - A
     - Acceptance cycle of issue cycle i (0..39) of decoder slot s in the
       epoch of line frame m, L(m) + 53 s + i + 8 (section Decoding
       schedule)

.. list-table:: Counter and interrupt timing
   :header-rows: 1
   :widths: 24 46 30

   * - Register or IRQ_STATUS bit
     - Event
     - First read that shows it
   * - CORR_ONES, CORR_ZEROS
     - Row pair k of frame f leaves the decoder with its corrected bits
     - D(f, k) + 1
   * - UNCORR, RX_FRAMES, bit 0
     - Frame f finishes output, bit 0 only for a frame with an
       uncorrectable codeword
     - D(f, 319) + 1
   * - DEFERRED, bit 1
     - Acceptance cycle A with a deferred lane
     - A + 2
   * - UNDERRUN0..3, bit 2
     - A fill word for slot j of transmit frame f, which leaves its FIFO in
       T(f) + k(j) - L_TX (section Transmit path)
     - T(f) + k(j) - L_TX + 2
   * - TX_DROP0..3, bit 3
     - A word for an inactive channel accepted on ``s_client`` in cycle a,
       or a word flushed when slot 0 of frame f leaves its FIFO
     - a + 2, or T(f) + k(0) - L_TX + 2
   * - GCC_DROP, bit 4
     - Byte n of frame f finds the receive GCC FIFO full when it is written
       in D(f, 1) + 4 + n (section Receive path)
     - D(f, 1) + 6 + n
   * - LOF_EVENTS, bit 5
     - Loss of frame declared at the marker of line frame m
     - L(m) + 6
   * - Bit 6
     - STATUS.LOMF rises at the third frame f in a row with a wrong frame
       counter
     - B(f) + 3
   * - Bit 7
     - STATUS.RX_BDI rises at frame f
     - B(f) + 3
   * - BEI_ACC, bit 8
     - Frame f carries a nonzero BEI
     - B(f) + 3
   * - Bit 9
     - Frame f carries a FEC_BYPASS flag other than the one in use
     - B(f) + 3
   * - PRBS_ERR, bit 10
     - The PRBS checker counts errors in the word on ``rx_line_data`` in
       cycle x
     - x + 5
   * - PRE_FEC
     - A run completes at the receive boundary of frame f, the frame after
       its 64th
     - B(f) + 1

The counts of one event show in one cycle, so a read never sees part of a
row pair's corrected bits or of a frame's BEI.

The BDI and BEI that transmit frame f carries report the receive state up to
cycle t = T(f) - L_BACK, where T(f) is the cycle in which ``tx_line_data``
carries word 0 of the frame (section Transmit path). A frame is sent when the
framer places its word 0 on ``tx_line_data``. Let p be the last frame sent
before f, in time order since ``rst_n`` and across TX_SRST, and t(p) =
T(p) - L_BACK.

.. list-table:: BDI and BEI of transmit frame f
   :header-rows: 1
   :widths: 12 88

   * - Field
     - Value
   * - BDI
     - One if, in cycle t, STATUS.IN_FRAME is zero, STATUS.LOMF is one or
       RX_SRST holds the receive path in reset. Zero otherwise
   * - BEI
     - The sum of the uncorrectable counts of the output frames g with
       t(p) < D(g, 319) <= t, saturating at 65,535. If no frame was sent
       since ``rst_n``, the sum starts in cycle R

The receive state changes in these cycles:

- STATUS.IN_FRAME rises in cycle L(m) + 5 when the marker of line frame m
  brings the aligner from presync into sync, and it falls in L(m) + 5 when
  that marker declares loss of frame.
- STATUS.LOMF changes in the cycle that section Receive path gives.
- RX_SRST holds the receive path in reset from cycle c + 1 to cycle c', as
  section Resets defines them.
- A frame g that finishes output adds its count to the BEI sum in D(g, 319),
  the cycle in which UNCORR takes it (UNCORR shows it from D(g, 319) + 1).
  A frame cut short by loss of frame or RX_SRST adds nothing, and section
  Receive path gives the cycle of the flush after a loss of frame.

The framer takes the sum in cycle t + 1 of each frame that it starts, and
clears it. A count added in that cycle, of a frame with D(g, 319) = t + 1,
stays for the next frame, so no count is lost or taken twice. While TX_SRST
holds the transmit path in reset the framer starts no frame and takes
nothing, and frame 0 after the release takes in c' + 5. A frame that the
framer has started is not sent when the CTRL write that sets TX_SRST
completes in t + 1 .. T(f) - 1, so that the reset holds the path in T(f), or
when PRBS_GEN_EN or LINE_LOOPBACK in use for the frame is one (section Shadow
copies). Its taken sum then returns to the sum, so the next frame sent
carries it. A frame that PRBS_GEN_EN or LINE_LOOPBACK keeps off the line is
still formed and encoded with the BDI and BEI that the rule gives it, so the
parity of the next frame covers those values (section Component code). A write that sets TX_SRST in T(f) or later leaves frame f sent.

So the BEI of a sent frame f equals the increase of UNCORR first shown by
reads in cycles t(p) + 2 .. t + 1, short of saturation. The sum is kept and
only frames that finish output add to it, also while BDI is one (out of frame,
in loss of multiframe or under RX_SRST) and across TX_SRST. Only ``rst_n``
clears it.

The first frames after ``rst_n`` and after TX_SRST follow the same rule. After
``rst_n`` the receiver is out of frame, so they carry BDI one and BEI zero.
FEC bypass on either path and client loopback move none of these cycles. The
rule gives the bits that the framer inserts. Error insertion can flip them on
the line. The far end's BEI_ACC adds the BEI of the frames whose row pair 0
it outputs (section Receive path), so it follows the local UNCORR only while
the far end outputs every frame sent. Counts carried by a frame whose row
pair 0 the far end does not output are lost there, and the frames of the line
PRBS generator and of line loopback carry no BEI of the local receiver.

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one register,
counter, buffer or path. Any other requests act on separate state, so their
order is free.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Counter read in the cycle of an increment
     - The read returns the old value, and the counter then holds that
       cycle's increment, so no event is lost
   * - Counter read in the cycle its increment would saturate it
     - The read returns the value before the increment, and the counter then
       holds the increment
   * - Increment of a saturated counter
     - The counter stays at 0xFFFF_FFFF until it is read
   * - PRE_FEC read in the cycle a run completes
     - The read returns the previous run, and the next read returns the new
       one
   * - Write of one to an IRQ_STATUS bit in the cycle of its event
     - The bit stays set, and ``irq`` follows it
   * - IRQ_STATUS write in the cycle of an event on another bit
     - Both act. From the next cycle the event bit is set, the bits written
       with one are clear, and ``irq`` follows
   * - IRQ_MASK write in the cycle of an event
     - From the next cycle IRQ_STATUS holds the event and IRQ_MASK the
       written value, and ``irq`` follows both
   * - Several writes to a shadowed register before one load
     - Only the value held at the load reaches the logic
   * - Write to a shadowed register in the cycle of its load
     - The load takes the old value, and the write reaches the logic at the
       following load
   * - Write to a shadowed register while its path is held in soft reset, or
       for the receive path while it is out of frame
     - The value is in use two cycles after the write completes
   * - RX_CFG.W write in the cycle of an epoch start
     - The epoch that starts in that cycle keeps the W in use. The new value
       reaches the receive shadow at the next receive boundary, and the
       decoder adopts it at the first epoch start after that boundary
   * - Receive boundary in the cycle of an epoch start
     - A W loaded there is too late for that epoch, and the epoch that
       follows adopts it
   * - TX_CFG.CHAN write in the cycle of a transmit boundary
     - The boundary compares the old value, so an announcement can start only
       at the next boundary
   * - TX_CFG.CHAN write while an announcement runs
     - The write waits for the switch. If the register then differs from the
       new channelization, the next announcement starts with frame F0 + 4
   * - TX_SRST set while an announcement runs
     - The announcement is dropped, and frame 0 after the release starts
       without one
   * - ``s_client`` word or ``s_gcc`` byte accepted in the cycle a CTRL write
       sets TX_SRST
     - A word for an active channel and a GCC byte are accepted and then
       discarded by the reset without a count. A word for an inactive channel
       is dropped and counted in TX_DROP, as section Resets gives for every
       event detected before the reset takes effect
   * - Fill word sent or FIFO flushed in the cycle a CTRL write sets TX_SRST
     - Counted in UNDERRUN or TX_DROP, because the slot leaves its FIFO
       before the reset takes effect
   * - ``s_client`` word for a full FIFO in the cycle a word leaves it
     - The word is not accepted in that cycle, because a word that leaves
       does not make room until the next cycle
   * - ``s_client`` word in the cycle slot 0 leaves its FIFO at a channel
       switch
     - The word is judged by the channel activity of the new frame (section
       Transmit path)
   * - ``s_gcc`` byte in a cycle that starts with 256 bytes not yet assigned
       to a frame
     - The byte is not accepted in that cycle, also when the snapshot of the
       next frame takes bytes in it
   * - Received GCC byte for a full FIFO while ``m_gcc`` takes a byte
     - The byte is dropped and counted in GCC_DROP, because a byte taken in
       the same cycle does not make room
   * - Byte on ``m_gcc`` in the cycle a CTRL write sets RX_SRST
     - A byte not taken in that cycle stays valid until it is taken (section
       Resets)
   * - RX_SRST set or loss of frame while a PRE_FEC run is in progress
     - The run is dropped, also when its completing boundary falls in the
       first cycle of the reset or after it. PRE_FEC keeps the last completed
       run
   * - RX_SRST set while the window grows, pauses or catches up after a
       change of W
     - The decoder is flushed. After the next lock the window grows from 1 to
       the W in use, as after any lock
   * - RX_SRST set while the receiver holds an armed channelization switch
     - The switch is dropped, and RX_CHAN is 1x400G until the first frame
       after the next lock adopts its CUR_CHAN
   * - Loss of frame declared at a marker judged in the cycle a CTRL write
       sets RX_SRST, L(m) + 4 = c
     - It is counted in LOF_EVENTS and sets IRQ_STATUS bit 5, because its
       increment cycle is c + 1 (section Resets)
   * - Frame that finishes output close to the cycle c in which a CTRL
       write sets RX_SRST
     - A frame with D(f, 319) <= c + 1 is counted, also when some of its
       words are due on ``m_client`` from c + 1 on and are therefore not
       delivered (section Receive path)
   * - TX_SRST and RX_SRST set or cleared by one CTRL write
     - Both act in the same cycle, each path as it does alone
   * - ``rst_n`` asserted while a soft reset bit is set
     - ``rst_n`` clears CTRL, so both paths run when the block leaves reset
   * - APB access waiting when ``rst_n`` is asserted
     - ``pready`` is low from the assertion, so the access completes in cycle
       R on the registers at their reset values (section Resets)
   * - ERR_RATIO_EN and ERR_BURST_EN on the same line bit
     - The bit is flipped once
   * - PRBS_GEN_EN and LINE_LOOPBACK in use for the same frame
     - Line loopback drives ``tx_line_data``. The PRBS generator and any error
       insertion advance underneath as if their words were sent (section
       Line stage)
   * - Receive frame finishes output in the cycle the framer takes BEI
     - Its count goes to the BEI of the next transmit frame sent (section
       Counter and interrupt timing)
   * - Uncorrectable count added to a BEI sum that reaches 65,535
     - The sum stays at 65,535 until the framer takes it, and the counts above
       it are not sent
   * - CTRL write that sets TX_SRST completing in t + 1 .. T(f) - 1, between
       the BEI take of frame f and its word 0
     - Frame f is not sent. Its taken sum returns, and its counts go to the
       first frame sent after the release
   * - Frame finishes output in the cycle a taken sum returns
     - Both add, saturating at 65,535, so the order is free

Resets
======

``rst_n`` clears every register, counter and state of the block. Its
assertion is asynchronous. Its release is synchronized to ``clk`` and then
passed to each unit through a register stage of its own, so every unit leaves
reset in the same cycle R. If ``rst_n`` is high in cycle x and low in x - 1,
as sampled at the rising edge that ends each cycle, the block leaves reset in
cycle R = x + 3. ``pready`` rises in cycle R, so an APB access that waits
through the reset completes in it.

CTRL.TX_SRST holds the transmit path in reset: the client FIFOs, the slot
position, the GCC buffer, the framer with its frame counter and mode
sequencer, the encoder remainders, and the line PRBS generator and error
insertion, but not the BEI sum. The words and GCC bytes it discards are not counted. The frame
after the release is frame 0, its B_(-1) is all zeros, and the generator and
the error groups restart with word 0 of it when they are enabled.

CTRL.RX_SRST holds the receive path in reset: the aligner returns to hunt, the
decoder window, the delay line and the output are flushed, the channelization
and multiframe state are cleared, and the receive GCC FIFO is emptied without
a count. The PRBS checker keeps running. After the release the aligner
searches again as section Receive path describes.

Neither soft reset clears registers or counters, and the APB port is served
during both. In this section c is the cycle in which the CTRL write that sets
a soft reset bit completes and c' the cycle in which the write that clears it
completes, so the path is in reset from c + 1 to c'. An event that a path
detected before the reset took effect is still counted: the counters and
IRQ_STATUS take every event of the path whose increment cycle (section
Counter and interrupt timing) is c + 1 or earlier, which includes every event
detected in cycle c, and none after it while the reset holds, except those of
the PRBS checker. The table gives what each reset alone does at the ports and
registers.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Port or register
     - ``rst_n``
     - TX_SRST
     - RX_SRST
   * - ``pready``, ``prdata``, ``pslverr``
     - Low and zero from the assertion, ``pready`` high from R
     - Served
     - Served
   * - ``irq``
     - Low from the assertion
     - Follows IRQ_STATUS and IRQ_MASK
     - Follows IRQ_STATUS and IRQ_MASK
   * - ``s_client_tready``, ``s_gcc_tready``
     - Low from the assertion to R, can be high from R + 1
     - Low from c + 1 to c' + 1, can be high from c' + 2
     - Not affected
   * - ``tx_line_data``
     - Zero from the assertion. Word 0 of frame 0 in R + 11
     - Zero from c + 1 to c' + 11, except that a cycle in which line
       loopback is in use carries the looped word. In c + 1 and c + 2 the
       LINE_LOOPBACK value of the frame whose word that cycle would carry
       decides, in c + 3 the value in the transmit shadow (the frame whose
       transmit boundary has passed), from c + 4 to c' + 2 the register as
       read three cycles earlier, and from c' + 3 to c' + 11 the register as
       read in c' - 1. Word 0 of frame 0 in c' + 12
     - Not affected, except that BDI is one in the frames that report the
       reset (section Counter and interrupt timing)
   * - ``rx_line_data``
     - Not searched. The first word searched is the one in R - 1
     - Not affected
     - Words up to c' - 1 never count toward a marker. The first word
       searched is the one in c'. The PRBS checker and line loopback still
       use every word
   * - ``m_client_tvalid``
     - Low from the assertion
     - In client loopback low from c + 2, because no slot leaves a FIFO,
       until the slots of frame 0 start
     - Low from c + 1 to c' + 1, also in client loopback
   * - ``m_gcc_tvalid``, ``m_gcc_tdata``
     - Low from the assertion
     - Not affected
     - A byte on the port in cycle c and not taken in c stays valid with its
       data until taken, during the reset and after it, because a byte once
       offered cannot be withdrawn. Until taken it counts toward the 512
       bytes of the FIFO. No other byte is offered from c + 1 until bytes of
       a frame output after the next lock arrive
   * - CTRL
     - 0
     - Not affected
     - Not affected
   * - Configuration registers and IRQ_MASK
     - Reset values
     - Kept. The transmit shadow loads every cycle
     - Kept. The receive shadow loads every cycle
   * - IRQ_STATUS
     - 0
     - Kept. No transmit event after increment cycle c + 1 while set
     - Kept. No receive event after increment cycle c + 1 while set, except
       bit 10 of the PRBS checker
   * - STATUS
     - 0
     - From c + 2, TX_CHAN is TX_CFG.CHAN (kept when it is 3) and
       TX_ANNOUNCING is 0
     - From c + 2, ALIGN_STATE is hunt and IN_FRAME, LOF, LOMF, RX_BDI,
       MODE_MISMATCH, W_IN_USE, RX_CHAN and OUT_ADJUSTING are 0
   * - Counters
     - 0
     - Kept. No fill word or drop after increment cycle c + 1 is counted
       while set
     - Kept. No receive event after increment cycle c + 1 is counted while
       set, but PRBS_ERR still counts
   * - PRE_FEC
     - 0
     - Kept
     - Kept. The run in progress is dropped
   * - BEI sum of the transmitted frames
     - 0
     - Kept. A count taken for a frame that the reset keeps from being sent
       returns to it
     - Kept. It goes on adding, but no frame finishes output after c + 1
       while set
