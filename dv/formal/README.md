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
| `acf_accept_stage_one` | first request stage, 2 lanes of 3 flips | the first stage holds the checker's placement of its group (`stage_one_ok`, see below) |
| `acf_accept_stage_two` | second request stage, 2 lanes of 3 flips, 4 syndrome queues and 10 flip-map banks with 2 ports each | the second stage holds the ranks and port groups that follow from the checker's placement (`stage_two_ok`, `stage_two_syn_ok`, `stage_two_fm_ok`) |
| `acf_accept` | acceptance cycle, 2 lanes of 3 flips, 4 syndrome queues of depth 4 and 10 flip-map banks of depth 2, with 2 ports each | a flip is accepted only if it is eligible. Every accepted flip has exactly one entry in its syndrome queue, with the word of its codeword and the sum of its group's crossing terms, and a deferred flip has none. Every entry offered belongs to an accepted group, no queue is offered more entries than it has room for once its head has left, and a lane is flagged deferred exactly when one of its flips is |
| `acf_accept_masks` | as `acf_accept` | every accepted flip sets exactly one mask bit, at its own position, in one port of its flip-map bank at the address of its block, and a deferred flip sets none. Every mask bit offered belongs to an accepted flip |
| `acf_ctl_srst` | monitor and control, whole | `ctl_rx_srst_next` equals the next value of CTRL.RX_SRST in every cycle, in reset too |

The GCC proofs follow one byte that the solver chooses freely (the
`track_pick` input): the checker records it when it is written, counts the
bytes ahead of it and checks it where it must come out. In simulation the
checkers follow a pseudo-random choice of bytes, one at a time.

The syndrome queue, the flip-map bank and both request stages register the
core flush themselves, and the bank also registers its block slot clear. Their
harnesses therefore drive the value of the next cycle freely
(`sched_core_flush_early`, `bank_flush_early`, `bank_clear_early`,
`bank_clear_slot_early`), and the checkers take the unit's registered copy.
The acceptance pipeline registers a copy of its own for the acceptance cycle.
A flush or a clear can fall in any cycle except the first after reset, in
which the unit is still empty.

## RX_SRST of the next cycle

The register file drives `rx_srst_next` from a flop that predicts the next
value of CTRL.RX_SRST from the APB setup phase, so the prediction holds only
for a master that keeps to APB4. The `acf_ctl_srst` harness holds the whole
`acf_ctl`, so the reset stage, the `apb_ready_q` flop that drives `pready`
and the reset of the prediction flop are those of the product. It connects
only the APB port and `ctl_rx_srst_next`, so every other input is free, and it
assumes the APB4 transfer rules:

- `penable` is high only with `psel`.
- A setup phase is followed by an access phase with the same `paddr`,
  `pwrite`, `pwdata` and `pstrb`, and an access phase with `pready` low
  continues with them.
- `penable` rises only after a setup phase, so it is low after a completing
  access phase.

The reset input is low in the first cycle and free after it, so it can fall
and release in any cycle. A transfer can then wait through the reset and
complete in the first cycle with `pready` high. The prediction flop must
capture that write in the cycle before, while the registers are still in
reset, which is why it is reset with `pready` (fault F13). The harness
compares the port with `u_regs.ctrl_next.rx_srst` in every cycle, reset
included (`srst_next_ok`). It holds this immediate assertion itself, because
the concurrent form is `a_rx_srst_next_predicted` of `acf_ctl_chk`, which runs
in simulation. The status and counter inputs do not reach the property and
fall out of the model. PDR closes the proof in under a second, and
k-induction also closes it at depth 2.

## Acceptance at a small size

The acceptance takes its sizes from the packages, so its jobs read small
copies of them in place of the product's. Before the proofs, `make formal`
runs `small_pkg.py`, which writes the copies into `build/formal/small/`, and
the jobs find them through the `ACF_SMALL_PKG` variable. The copies have 2
lanes, 2 set-memory banks, 2 flip-map rows and flip-map queues of depth 2,
with the index widths that follow from them, and every other line is copied
unchanged. Two lanes make the one lane pair that a forward word belongs to,
and a flip-map queue of depth 2 is still filled by the two ports of one
cycle, so groups still collide in their queues. The syndrome queues keep
their depth of 4. At depth 2 their 2-bit room count wraps in the planted
fault F8, which then only rejects groups and is no longer caught. Three lanes
are not possible, because the lanes of the design come in pairs. No copy is
committed, so a change of the three packages reaches the proofs at once. The
fault runs write the copies from their own copy of the tree.

The four acceptance jobs use one harness and one checker. The harness holds
`acf_accept_pipe`, the chain of `acf_accept_group`, `acf_accept_rank` and
`acf_accept` that the update path instantiates, and drives the lane
results, the slot, the crossing terms and the queue states freely.
`acf_accept_chk` places every flip again from its position, lane and issue
cycle, without the design's classification, one cycle ahead of its
acceptance, and carries the placement to the acceptance cycle in its own
register. It compares the ports with that placement. Its assumptions are
asserted in simulation: positions within a lane are distinct and below
1,280, the issue cycle and the block slots are in range, the backward block
differs from the decoded one where backward flips apply, and the queue
levels do not exceed the depth.

The proof is split at the two stage registers, because one solver run over
all three stages did not finish. The harness states two stage invariants
against the checker's placement of the group that a stage holds:

| Invariant | Holds when | Relation |
|---|---|---|
| `stage_one_ok` | the first stage is valid | every flip's eligibility and leadership, and for an eligible flip its direction, lead, syndrome queue, word and group sum, flip-map row, column, address and bit, are those of the placement. The position order of every lane and the slot's parity and closing kind match too, and the placement keeps the input facts (positions below 1,280 and distinct within a lane, no forward address equal to a backward one) |
| `stage_two_ok`, `stage_two_syn_ok`, `stage_two_fm_ok` | the second stage is valid | every eligible flip carries the lead, queues and ranks that follow from counting the groups ahead of its lead in the placement. Every port of a syndrome or flip-map queue holds exactly the group or forward word of that rank, with its lead, word, sum, address, row and lanes, and only a forward word of a closing slot keeps room |

`acf_accept_stage_one` proves `stage_one_ok` and `acf_accept_stage_two`
proves the second-stage invariants, assuming `stage_one_ok` with the first
stage's registers cut free (the yosys `cutpoint` command). `acf_accept` and
`acf_accept_masks` assume the second-stage invariants, cut both request
stages free in the same way and prove the acceptance properties.
`acf_accept_masks` defines `ACCEPT_MASKS` to take the mask properties, which
keeps each solver run smaller. A cut stage can take any value that its
invariant allows, so a property proved with the cut also holds for the
design, once the invariant itself is proved. All four jobs run k-induction of
depth 1 with Bitwuzla, which is unbounded. The own write-backs are not compared,
because their syndrome terms come from the same tables as the design's.

The four jobs were run side by side with `sby` on the shared 8-core machine,
at a load average of 20 to 35, and each job's own process time is given
beside its clock time. `acf_accept_masks` has not closed. It was stopped
after the time below, so it is listed in `open_jobs.txt` and runs in
`make formal-open`, which fails on it until it closes within its limit of
900 s. The two mask properties were also tried in a job each, and neither
had closed after 13 minutes of clock time and 9 minutes of solver time.

| Job | Result | Clock time | Process time |
|---|---|---|---|
| `acf_accept_stage_one` | proved | 60 s | 17 s |
| `acf_accept_stage_two` | proved | 121 s | 53 s |
| `acf_accept` | proved | 73 s | 24 s |
| `acf_accept_masks` | not closed, stopped | 1350 s | 955 s |

In `make formal`, which runs one job at a time, `acf_accept_stage_one`,
`acf_accept_stage_two` and `acf_accept` took 30 s, 88 s and 39 s of clock
time. With Yices the second stage, `acf_accept` and `acf_accept_masks` had not
closed after 20 minutes each, and only `acf_accept_stage_one` closed (183 s,
38 s of process time), so the jobs run Bitwuzla. Without the split, one job
over all three stages at 2 lanes did not close either. Its k-induction of
depth 3 with Yices ran for 15 minutes, and PDR proved three of the five
properties of `acf_accept` before it was stopped after 30 minutes. The
planted faults F7 to F10 were each caught by a bounded run of depth 5 of
their job, in the fault runs of `make formal-faults` on a copy of the tree
whose `faults.tsv` held only these four rows.

The checker is bound to `acf_upd_path` at its full size of 16 lanes with
`dv/tb/dec_core/acf_accept_bind.sv`, in every `dec_core_*` test of
`make test`, and all 21 of them passed with it. Its cost was measured on three
tests, with the testbench built once without the bind and once with it. The table gives the CPU time that Verilator reports at the end of each
test, because the shared machine ran at a load average of 30 to 70 and the
wall time of one test changed by half between runs. Each test ran in
`make test` with both builds. Each ran once more from the binary without the
checker while `make test` ran it with the checker, and `dec_core_accept_w2`
also ran from both binaries side by side.

| Test | CPU time without the checker | CPU time with the checker |
|---|---|---|
| `dec_core_ratio_2e-3_w4` | 12.9 s, 11.3 s | 12.6 s |
| `dec_core_wseq_6-2` | 22.0 s, 20.5 s | 22.2 s |
| `dec_core_accept_w2` | 23.7 s, 24.1 s | 24.7 s, 25.2 s |

The checker adds about 5% (at most 11% against the faster run without it).
Run at the same time from their binaries, `dec_core_accept_w2` took 300 s of
wall time without the checker and 314 s with it.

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
| F9 | `acf_accept_stage_one` | a flip that is not eligible joins the group at its position | stage_one_ok |
| F10 | `acf_accept_stage_two` | the syndrome rank counts the groups behind as well | stage_two_ok |
| F11 | `acf_ctl_srst` | a CTRL write that waits in its access phase through the reset is not predicted | srst_next_ok |
| F12 | `acf_ctl_srst` | the prediction takes the write data without the byte strobes | srst_next_ok |
| F13 | `acf_ctl_srst` | the prediction flop is reset with the registers instead of with `pready` | srst_next_ok |

F1 and F4 were also applied to scratch copies in a short Verilator run with
random traffic at the full sizes of 512 and 256 bytes, where the bound
checkers failed on `a_drop` and `a_order`. That run is not part of
`make formal`.

`make formal` took 120 s with its ten proofs on the shared 8-core machine at
a load average of about 10, and `make formal-faults` took 149 s for its 20
faults.
