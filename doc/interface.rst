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

All ports are synchronous to ``clk`` and sampled on its rising edge.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 333.33 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, release synchronized inside
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - Low while the block is in reset, high otherwise
   * - ``pslverr``
     - out
     - 1
     - High for an access to an unmapped address
   * - ``irq``
     - out
     - 1
     - OR of the enabled interrupt status bits, level
   * - ``s_client_tvalid``, ``s_client_tready``
     - in, out
     - 1 each
     - Transmit client handshake
   * - ``s_client_tdata``
     - in
     - 1,280
     - Transmit client word, bit 0 sent first
   * - ``s_client_tdest``
     - in
     - 2
     - Channel of the word
   * - ``m_client_tvalid``
     - out
     - 1
     - Receive client word valid, no ``tready``
   * - ``m_client_tdata``
     - out
     - 1,280
     - Receive client word
   * - ``m_client_tdest``
     - out
     - 2
     - Channel of the word
   * - ``m_client_tuser``
     - out
     - 1
     - The word belongs to a frame that kept an uncorrectable codeword
   * - ``s_gcc_tvalid``, ``s_gcc_tready``, ``s_gcc_tdata``
     - in, out, in
     - 1, 1, 8
     - Transmit communication channel bytes
   * - ``m_gcc_tvalid``, ``m_gcc_tready``, ``m_gcc_tdata``
     - out, in, out
     - 1, 1, 8
     - Receive communication channel bytes
   * - ``tx_line_data``
     - out
     - 1,280
     - Transmit line word, one every cycle, bit 0 first
   * - ``rx_line_data``
     - in
     - 1,280
     - Receive line word, one every cycle, bit 0 first, any bit offset

The receive client port has no ``tready`` because the client mapper must take
the stream at line rate.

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
     - Uncorrectable codewords in the last frame output by the local receiver, saturating at 65,535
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
the count are zero before scrambling. BDI and BEI are the values held when
the framer builds the frame's overhead.

BDI is set while the local receiver is out of frame (aligner in hunt or
presync) or in loss of multiframe, or while the receive path is in reset.
BEI is zero while the local receiver delivers no frames.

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
bypass the parity columns are sent as zeros.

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
announcement waits for the switch. At the switch the FIFOs of channels that
lose their slots are flushed and their words counted as drops. The first frame
after a transmit reset uses the register value at once.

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
does not make room for an accept in that cycle. When the write that clears
TX_SRST completes in cycle c, ``s_client_tready`` and ``s_gcc_tready`` can be
high from cycle c + 2, and frame 0 starts then. If ``rst_n`` is first
sampled high in cycle r, the block leaves reset in cycle r + 3, and
``s_client_tready`` and ``s_gcc_tready`` can be high from cycle r + 4. A word whose channel is not active is
accepted, dropped and counted in TX_DROP of that channel. Words cleared by a
transmit reset are not counted. At each slot the
transmitter takes the oldest word of the slot's channel, or sends a fill word
of zeros and counts an underrun of that channel when its FIFO is empty.

Transmit latency L_TX runs from the cycle in which a client word leaves its
channel FIFO to the cycle in which ``tx_line_data`` carries the first bit of
that word. It is the same for every slot of every frame and at most 32
cycles. Slot j of a frame starts in line word k(j) = floor((3,840 + 1,280 j)
/ 1,212), so if T(f) is the cycle in which ``tx_line_data`` carries word 0 of
frame f, slot j leaves its FIFO in cycle T(f) + k(j) - L_TX. It takes the
oldest word of its channel that was accepted before that cycle. A word
accepted in cycle c can leave its FIFO in cycle c + 1 at the earliest.

Channel activity, the flush at a switch and the drop of inactive words all
change in the cycle in which slot 0 of the frame leaves its FIFO, before
that slot is taken. A word accepted in that cycle is judged by the new
activity.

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
     - The GCC bytes of frame f are those accepted before cycle T(f) - L_GCC

GCC bytes on ``s_gcc`` go into a transmit buffer. Frame f carries the bytes
accepted before cycle T(f) - L_GCC and not yet sent, up to 256, in order, and
sets the GCC count. ``s_gcc_tready`` is low in a cycle that starts with 256 bytes
not yet assigned to a frame, and while the transmit path is in reset or has
not yet started after it. No byte
is lost or repeated.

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
the checker has seen 31 bits.

The line stage takes its transmit settings (PRBS_GEN_EN, LINE_LOOPBACK,
ERR_RATIO_EN, ERR_GAP, ERR_BURST_EN and ERR_BURST) when it sends word 0 of a
frame, so a setting applies to whole frames on the line.

Error insertion flips transmitted bits after the PRBS generator and the
encoder. With ERR_RATIO_EN set, the last bit of every group of G consecutive
line bits is flipped, where G is ERR_GAP (a value below 100 is taken as 100).
Groups are counted from bit 0 of word 0 of the frame in which ERR_RATIO_EN
was switched on or G changed, and run on across frames. With ERR_BURST_EN set, bits POS .. min(POS + LEN, 1280) - 1 of line
word WORD of every transmitted frame are flipped. Both can run at once, in
which case a bit in both is flipped once.

Line loopback drives ``tx_line_data`` from ``rx_line_data``, unchanged, two
cycles later. Client loopback drives ``m_client`` from the transmit slot
stream, each slot's word with its channel as ``tdest`` and ``tuser`` low, and
the decoded receive output is then not sent.

Receive path
============

The aligner searches ``rx_line_data`` for the marker at every bit offset. A
candidate is accepted when its Hamming distance to the marker is at most T.

.. list-table:: Aligner states
   :header-rows: 1

   * - State
     - Event
     - Next state
   * - Hunt
     - Marker found at offset o
     - Presync, expecting the marker 320 words later at o
   * - Presync
     - Good marker, N_LOCK good markers in a row counting the first
     - Sync
   * - Presync
     - Bad marker
     - Hunt
   * - Sync
     - Bad marker
     - Loss
   * - Loss
     - Good marker
     - Sync
   * - Loss
     - N_LOSS bad markers in a row
     - Hunt, loss of frame

No port accepts a transfer while the logic behind it is in reset, so line bits
that reach the aligner while the receive path is held in reset by ``rst_n`` or
RX_SRST never count toward a marker. The search starts with the first word
after the release. Because ``rx_line_data`` is registered once on its way to
the aligner, by a data register that has no reset and loads in every cycle,
that word is the one on ``rx_line_data`` in the last cycle of the reset, which is the cycle in which the CTRL write that clears RX_SRST
completes, or the cycle before the block leaves reset after ``rst_n``. A
marker in earlier words is ignored even if its last bits arrive after the
release.

With N_LOSS of one, a bad marker in sync returns to hunt at once and declares
loss of frame. Only the lowest candidate offset of a window is checked, so a
window whose lowest candidate fails gives no hit. The aligner latency, from
the cycle in which ``rx_line_data`` carries the first bit of a row pair to the
cycle in which the aligned row pair leaves the aligner, is 5 cycles.

The receiver is in frame in sync and loss. Loss of frame is the state hunt or
presync after the receiver was in frame. The first block after the aligner
enters sync only primes the decoder and is never output. Output starts with
the next block and stops when the aligner leaves sync and loss. With the
default thresholds the aligner is in sync at the second marker it sees.

Receive latency runs from the cycle in which ``rx_line_data`` carries the
first bit of a client word to the cycle in which ``m_client`` carries that
word. It is at most W x 320 + 64 cycles, does not depend on data or errors,
and is the same for every word at the same frame position once any pause or
catch-up has finished.

A new W reaches the decoder at the first epoch start after its receive
shadow loads. On an increase the window grows by one block per frame and the
output pauses between frames until the latency reaches the new target. On a
decrease the output catches up: it sends frames back to back with two row
pairs in 18 of their cycles, so the latency falls by 18 cycles per frame and
``m_client_tvalid`` is high in 300 of every 302 cycles. A change from 6 to 2
takes 72 frames. No word is lost or repeated, and the latency never exceeds the
W = 6 figure. STATUS.W_IN_USE gives the window in use, which is below W while
the window grows, and STATUS.OUT_ADJUSTING is set during pauses and catch-up
frames. The architecture document, section Output timing, gives the exact
recurrence.

``m_client_tuser`` is high on every word of a frame whose codeword set still
held a nonzero syndrome after its last decode. The uncorrectable count of the
frame is the number of such codewords. A row of the frame that took a flip
from the closing store (architecture document, section Closing flips) is
always counted, even when the flip corrected its last error, because the
store does not update the row's syndrome. A corrected frame can therefore be
marked and counted, but a store flip that was a miscorrection is never left
unmarked. It goes to the counter and to BEI when
the frame finishes output, and RX_FRAMES counts the frame at the same time. A
frame cut short by loss of frame or RX_SRST is not counted.
The BEI field of a received frame is taken when its row pair 0 is output. BEI_ACC adds
it and IRQ_STATUS bit 8 is set for a nonzero value in that cycle, also for a
frame that is cut short later.
With receive FEC bypass the receiver still decodes and counts, and it outputs
the received data uncorrected.

Received GCC bytes are written into a 512-byte FIFO on ``m_gcc`` in order as
each frame is output, also for a frame with uncorrectable codewords. The 512
bytes include the byte offered on ``m_gcc``, and a byte taken in the same
cycle does not make room for a write. A byte that finds the FIFO full is
dropped and counted. A GCC count above 256 is taken as 256. The bytes of a
frame are written one a cycle from the cycle after its row pair 1 is output,
and all of them are written even when loss of frame cuts the frame short
later. RX_SRST stops the writes.

The frame counter of every output frame is compared with the counter of the
previous output frame plus one. Three mismatches in a row declare loss of
multiframe, and one match clears it. The first frame after lock only sets the
reference.

``m_client_tdest`` of a slot follows the channelization decided for its frame
at word 3, and ``m_client_tuser`` is the flag of the frame that holds the
slot's last bit. A frame cut short by loss of frame or a reset never delivers
its incomplete slot.

A received FEC_BYPASS flag different from RX_CFG.FEC_BYPASS sets
STATUS.MODE_MISMATCH for that frame and raises its interrupt.

Registers
=========

Registers are 32 bits at word-aligned byte addresses. Reads of reserved bits
return zero. An access to an address that is not in the table completes with
``pslverr`` high, and a write there changes nothing. Writes honour ``pstrb``
byte by byte.

Configuration registers have a shadow copy. A write goes to the register at
once and is read back at once. It reaches the logic at the next frame
boundary of its own path: transmit fields when the transmitter starts a
frame, receive fields when the receive path outputs the first word of a
frame. A transmit write that completes before cycle T(f) - 12 applies from
frame f on, and one that completes later applies from frame f + 1. While the receive path is not in frame, or a path is in reset, its
shadow copies load every cycle. A write that completes in the cycle of a
boundary takes effect at the following boundary. CTRL has no shadow and takes
effect in the next cycle.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Path
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 
     - 0x4143_4631
     - Block identifier
   * - 0x004
     - CTRL
     - RW
     - none
     - 0
     - 0 TX_SRST, 1 RX_SRST, a path stays in reset while its bit is one
   * - 0x008
     - TX_CFG
     - RW
     - TX
     - 0
     - 1:0 CHAN, 2 FEC_BYPASS
   * - 0x00C
     - RX_CFG
     - RW
     - RX
     - 6
     - 2:0 W (a value outside 2..6 is taken as the nearest limit), 3 FEC_BYPASS
   * - 0x010
     - ALIGN_CFG
     - RW
     - RX
     - 0x0004_0208
     - 3:0 T (above 8 taken as 8), 11:8 N_LOCK (below 2 taken as 2), 19:16 N_LOSS (zero taken as one)
   * - 0x014
     - LINE_CFG
     - RW
     - TX and RX
     - 0
     - 0 PRBS_GEN_EN (TX), 1 PRBS_CHK_EN (RX), 2 LINE_LOOPBACK (TX), 3 CLIENT_LOOPBACK (RX), 4 ERR_RATIO_EN (TX), 5 ERR_BURST_EN (TX)
   * - 0x018
     - ERR_GAP
     - RW
     - TX
     - 100
     - 15:0 G
   * - 0x01C
     - ERR_BURST
     - RW
     - TX
     - 0
     - 10:0 POS, 22:12 LEN, 31:23 WORD
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 
     - 0
     - One bit per event, see below
   * - 0x024
     - IRQ_MASK
     - RW
     - none
     - 0
     - A one enables the event onto ``irq``
   * - 0x028
     - STATUS
     - RO
     - 
     - 
     - 1:0 ALIGN_STATE, 2 IN_FRAME, 3 LOF, 4 LOMF, 5 RX_BDI, 6 MODE_MISMATCH, 9:7 W_IN_USE, 11:10 RX_CHAN, 13:12 TX_CHAN, 14 TX_ANNOUNCING, 15 OUT_ADJUSTING
   * - 0x030
     - CORR_ONES
     - RC
     - 
     - 0
     - Corrected ones (received one, output zero)
   * - 0x034
     - CORR_ZEROS
     - RC
     - 
     - 0
     - Corrected zeros
   * - 0x038
     - UNCORR
     - RC
     - 
     - 0
     - Uncorrectable codewords
   * - 0x03C
     - DEFERRED
     - RC
     - 
     - 0
     - Decoder lanes with a deferred flip, one per lane and acceptance cycle
   * - 0x040
     - PRE_FEC
     - RO
     - 
     - 0
     - Corrected bits in the last completed run of 64 output frames
   * - 0x044
     - LOF_EVENTS
     - RC
     - 
     - 0
     - Entries into loss of frame
   * - 0x048
     - GCC_DROP
     - RC
     - 
     - 0
     - Received GCC bytes dropped
   * - 0x04C
     - BEI_ACC
     - RC
     - 
     - 0
     - Sum of received BEI
   * - 0x050
     - PRBS_ERR
     - RC
     - 
     - 0
     - PRBS checker errors
   * - 0x054
     - RX_FRAMES
     - RC
     - 
     - 0
     - Frames output, counted when the frame finishes output
   * - 0x060..0x06C
     - UNDERRUN0..3
     - RC
     - 
     - 0
     - Fill words sent for channel 0..3
   * - 0x070..0x07C
     - TX_DROP0..3
     - RC
     - 
     - 0
     - Words dropped for channel 0..3 (inactive channel or flush)

A read or write acts in the cycle that completes it (``psel``, ``penable`` and
``pready`` high). The address is decoded in that cycle, and ``paddr`` and
``pwrite`` must be held from setup to completion as APB4 requires. ``prdata`` is zero outside the access
cycle of a read of a mapped address. An address with ``paddr[1:0]`` not zero
is unmapped. A write to ID, STATUS, PRE_FEC or a counter is ignored without
an error. A field with a limit (W, T, N_LOCK, N_LOSS, G) reads back as written,
and the limit applies to the value the logic uses. A CHAN value of 3 is
ignored, so the channelization in use stays as it is.

STATUS.LOF is set on entry into loss of frame and cleared when the aligner
reaches sync or by RX_SRST. STATUS.MODE_MISMATCH is set by a mismatching frame
and cleared at the start of the next output frame, when the receiver is out of
frame, or by RX_SRST. PRE_FEC sums the corrected ones and zeros from the first
output frame after lock over runs of 64 frames, and each completed run replaces
the value. A run cut short by loss of frame or a receive reset is dropped.

Counters are 32 bits and saturate. RC means that a read returns the value and
clears the counter. A read that meets an increment in the same cycle returns
the old value, and the counter then holds that cycle's increment, so no event
is lost.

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
     - Loss of multiframe was entered
   * - 7
     - Received BDI went high
   * - 8
     - A frame was received with nonzero BEI
   * - 9
     - A mode mismatch was seen
   * - 10
     - The PRBS checker counted an error

A status bit is set by its event and cleared by writing one to it. An event
in the same cycle as the clearing write leaves the bit set.

Resets
======

``rst_n`` clears every register, counter and state of the block. Its
assertion is asynchronous. Its release is synchronized to ``clk`` and then
passed to each unit through a register stage of its own, so every unit leaves
reset in the same cycle, three cycles after ``rst_n`` rises. ``pready`` rises
in that cycle, so an APB access that waits through the reset completes in it.

CTRL.TX_SRST holds the transmit path in reset: the client FIFOs, the slot
position, the GCC buffer, the framer with its frame counter, the encoder
remainders and the line PRBS generator and error insertion. While it is set
``s_client_tready`` and ``s_gcc_tready`` are low and ``tx_line_data`` is all
zeros, unless line loopback is on, which keeps running. The frame after the
release is frame 0 and its B_(-1) is all zeros.

CTRL.RX_SRST holds the receive path in reset: the aligner returns to hunt, the
decoder window, the delay line and the output are flushed, and the receive GCC
FIFO is emptied except for a byte already offered on ``m_gcc``, which stays
valid until it is taken. While it is set, and in the cycle after, ``m_client_tvalid`` is low, and no new
GCC byte is offered. The PRBS checker keeps running. Line words received while it is set
never count toward a marker, and the aligner searches again from the first
word after the release, as the receive path section describes.

Neither soft reset clears registers or counters. The APB port is served during
both.
