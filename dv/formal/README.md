# Proofs

`make formal` runs every SymbiYosys job of this folder except those of
`open_jobs.txt`, whose proofs have not closed yet and which `make formal-open`
runs on their own, outside CI. A job with `abc pdr`
or with a k-induction that closes proves its properties for every input
sequence and every length. Each job instantiates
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
| `acf_accept` | both request stages and the acceptance cycle, 4 lanes of 3 flips, 4 syndrome queues and 20 flip-map banks of depth 4 with 2 ports each | a flip is accepted only if it is eligible. Every accepted flip has exactly one entry in its syndrome queue, with the word of its codeword and the sum of its group's crossing terms, and a deferred flip has none. Every entry offered belongs to an accepted group, no queue is offered more entries than it has room for once its head has left, and a lane is flagged deferred exactly when one of its flips is |
| `acf_accept_masks` | as `acf_accept` | every accepted flip sets exactly one mask bit, at its own position, in one port of its flip-map bank at the address of its block, and a deferred flip sets none. Every mask bit offered belongs to an accepted flip |

The GCC proofs follow one byte that the solver chooses freely (the
`track_pick` input): the checker records it when it is written, counts the
bytes ahead of it and checks it where it must come out. In simulation the
checkers follow a pseudo-random choice of bytes, one at a time.

## Acceptance at a small size

The acceptance takes its sizes from the packages, so its jobs read copies of
them from `small/` in place of the product's. `small_pkg.py` writes the copies
with 4 lanes, 2 set-memory banks and 4 flip-map rows, and with the index
widths that follow from them, and copies every other line unchanged. Four
lanes is the least count that keeps a lane-pair index, because a forward word
belongs to a lane pair. `make formal` fails when a copy differs from what the
script writes, so run the script after every change of the three packages.

Both acceptance jobs use one harness and one checker. `acf_accept_masks`
defines `ACCEPT_MASKS` to take the mask properties, which keeps each solver
run smaller. The harness chains `acf_accept_group`, `acf_accept_rank` and
`acf_accept` and drives the lane results, the slot, the crossing terms and
the queue states freely. `acf_accept_chk` places every flip again from its
position, lane and issue cycle, without the design's classification, and
compares the ports with that. Its assumptions are asserted in simulation:
positions within a lane are distinct and below 1,280, the issue cycle and
the block slots are in range, the backward block differs from the decoded
one where backward flips apply, and the queue levels do not exceed the depth.

Both jobs run `abc pdr`, so a proof that finishes is unbounded. Every
register of the three stages is loaded from the inputs of the cycle before,
so the state two cycles after any state depends on those two cycles' inputs
alone, and the properties need no invariant of the design's state. The own
write-backs are not compared, because their syndrome terms come from the
same tables as the design's.

Neither job has finished yet. With Yices, k-induction of depth 2 passed its
base case but had not closed its step after 30 minutes for either job on the
shared machine, where each solver got about a tenth of a core. PDR proved two
of the five properties of `acf_accept` (`eligible_ok` and `deferred_ok`) in
about 5 minutes of its own time and was still working on the other three
when this was written, and `acf_accept_masks` had not left its model
preparation. Both jobs are therefore listed in `open_jobs.txt`, and
`make formal-open` fails on them until they finish within its limit of 900 s. Both planted faults were caught by bounded runs of depth 4
with Yices, in the first acceptance cycle after reset: F7 on `fm_once_ok`
and `fm_only_ok`, F8 on `room_ok`. `make formal-faults` itself has not been
run with them.

The checker can be bound to `acf_upd_path` at its full size of 16 lanes
with `dv/tb/dec_core/acf_accept_bind.sv`. Bound in the decoding-core
testbench before the closing store was added, its assertions held in
`dec_core_ratio_2e-3_w4`, `dec_core_accept_w2` and
`dec_core_burst_16_adjacent_w2`, and `dec_core_wseq_6-2` ran into the 900 s
wall-clock limit of that run on a loaded machine, with no assertion reported.
The checker now counts a stored closing flip as not deferred, but it has not
run since and its cost in simulation is not measured, so no testbench of
`make test` binds it yet.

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
| F7 | `acf_accept_masks` | a deferred backward group still reaches its flip-map queue | fm_once_ok, fm_only_ok |
| F8 | `acf_accept` | the syndrome room is counted one entry too large | room_ok |

F1 and F4 were also applied to scratch copies in a short Verilator run with
random traffic at the full sizes of 512 and 256 bytes, where the bound
checkers failed on `a_drop` and `a_order`. That run is not part of
`make formal`.

`make formal` took 106 s with the four proofs and the six planted faults on
the shared 8-core machine, each GCC proof about 10 s.
