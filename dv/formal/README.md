# Proofs

`make formal` runs every SymbiYosys job of this folder with `abc pdr`, so a
proof holds for every input sequence and every length. Each job instantiates
one unit at a small size in a harness whose inputs are free, together with
the unit's checker from `dv/checkers/`. The checker holds the properties
twice: as immediate assertions under `FORMAL` for the proof, and as
concurrent assertions for the simulation, where it is bound to the unit at
its full size.

| Job | Unit and size | Properties |
|---|---|---|
| `acf_syn_queue` | syndrome queue | entries leave in order, once each, within the queue depth in cycles |
| `acf_chan_fifo` | client channel FIFO, 8-bit words | words leave in order, once each, never beyond two |
| `acf_gcc_rx_fifo` | receive GCC FIFO, depth 4 | every byte written leaves once and in order, or is dropped because it found the FIFO full, and only then. The level counts the offered byte and never exceeds the depth. An offered byte stays valid with the same data until taken, also through RX_SRST, and no new byte is offered during RX_SRST. A held byte is offered in the next cycle |
| `acf_gcc_tx_buffer` | transmit GCC buffer, 4 bytes a frame | every byte accepted goes into the next frame once, at its place in order, and the frame's count is the number accepted. Bytes beyond the count are zero. `s_gcc_tready` is high exactly when the buffer has room, outside TX_SRST and from the cycle after it |

The GCC proofs follow one byte that the solver chooses freely (the
`track_pick` input): the checker records it when it is written, counts the
bytes ahead of it and checks it where it must come out. In simulation the
checkers follow a pseudo-random choice of bytes, one at a time.

## Planted faults

A planted fault is a deliberate test bug that shows a proof can fail.
`faults.tsv` lists each with its proof, its file, the line of the product
and the line that replaces it. After the proofs, `make formal` copies the
file to `build/formal/faults/`, replaces the line, points the proof at the
copy and counts the fault as caught only if the proof then fails on an
assertion. A line that is not found exactly once, or a proof that passes or
stops with an error, fails `make formal`. The product RTL never carries a
planted fault.

| Fault | Proof | Change | Failing assertion |
|---|---|---|---|
| F1 | `acf_gcc_rx_fifo` | full taken from the stored bytes without the offered one | drop |
| F2 | `acf_gcc_rx_fifo` | RX_SRST withdraws a byte already offered | hold |
| F3 | `acf_gcc_rx_fifo` | the byte offered is read at the write pointer | order |
| F4 | `acf_gcc_tx_buffer` | a byte accepted in the snapshot cycle is stored at the old fill position | order |
| F5 | `acf_gcc_tx_buffer` | full is registered from the count before the accept | ready |
| F6 | `acf_gcc_tx_buffer` | the first byte beyond the count is copied into the frame | zero |

F1 and F4 were also applied to scratch copies in a short Verilator run with
random traffic at the full sizes of 512 and 256 bytes, where the bound
checkers failed on `a_drop` and `a_order`. That run is not part of
`make formal`.

`make formal` took 106 s with the four proofs and the six planted faults on
the shared 8-core machine, each GCC proof about 10 s.
