# Mutants

A mutant is a deliberate test bug: a one-line fault in the RTL that is
applied to a copy of the sources and run against the test named in its row.
The product RTL never carries a mutant.

## Table

`table.tsv` holds every mutant with the unit, the file and line, whether the
line is control logic or datapath, the old and new text, and the test that
must catch it. A test column with several names separated by `|` means that
any of them can catch the mutant.

`dv/scripts/mutants.sh draw` lists every line of the units' sources that
contains one of the fixed operators, draws from that list with `shuf` and a
fixed random source, and takes the first operator found on the drawn line.
It only adds rows, and it stops when the table holds 30 rows, at most 15 of
them control and 15 datapath. A line counts as control when it names a
valid, ready, state, count, pointer, enable or similar signal. The table is
committed before any new row is run.

`make format` moves the line number of a row, and its old and new text where
only the white space of the line changes, together with the RTL. It refuses to
format when the formatter splits or joins a mutated line, so a row never
leaves the table because of the layout alone.

| Old operator | New operator |
|---|---|
| `==` | `!=` |
| `!=` | `==` |
| `&&` | `\|\|` |
| `\|\|` | `&&` |
| `>=` | `>` |
| `+` | `-` |
| `-` | `+` |
| `^` | `\|` |
| `&` | `\|` |
| `1'b1` | `1'b0` |
| `1'b0` | `1'b1` |

## Units and tests

| Unit | Sources | Catching test |
|---|---|---|
| client_tx | `rtl/tx/acf_client_tx.f` | `tx_100g`, `tx_chan_change`, `tx_inactive` |
| tx_framer | `rtl/tx/acf_tx_framer.f` | `tx_gcc`, `tx_400g` |
| stc_encoder | `rtl/tx/acf_stc_encoder.f` | `stc_encoder_model`, `stc_encoder_galois` |
| line_stage | `rtl/line/acf_line_stage.f` | `tx_err_ratio`, `tx_err_burst`, `tx_prbs` |
| ctl | `rtl/ctl/acf_ctl.f` | `ctl_regs`, `ctl_counters`, `ctl_irq`, `apb_regs`, `tx_chan_change` |
| frame_aligner | `rtl/rx/acf_frame_aligner.f` | `frame_aligner_threshold`, `frame_aligner_loss` |
| syn_gen | `rtl/rx/acf_syn_gen.f` | `syn_gen_random`, `syn_gen_encoded` |
| dec_lane | `rtl/core/acf_dec_lane.f` | `dec_lane_vectors`, `dec_lane_random` |
| rx_deframer | `rtl/rx/acf_rx_deframer.f` | the `deframer_*` tests (`deframer_reset_in_frame` only where the row names it) |
| client_rx | `rtl/rx/acf_client_rx.f` | `rx_clean_w2`, `rx_ratio_2e-3_w2` |
| dec_core | scheduler and core top | `dec_core_ratio_1e-3_w2`, `dec_core_ratio_2e-3_w4`, `dec_core_burst_640_w6`, `dec_core_relock`, `dec_core_wseq_6-2` |
| upd_path | update path, acceptance and syndrome queues | as dec_core |
| window_mem | window memory, flip-map banks and output | `window_mem_queues`, `window_mem_dense`, `window_mem_flush`, `window_mem_bypass` |

Packages are never drawn. The decoding-core units list their files in
`dv/scripts/mutants.sh`, because the core file lists overlap.

## Running

`make mutants` runs `dv/scripts/mutants.sh run` on the rows of the units in
`active_units.txt`, except the waived rows. A unit joins that list once its
own tests pass and every one of its rows is caught. To run named rows, set
`MUTANTS` to a regular expression of row names:

```
MUTANTS='M27|M31' BUILD_DIR=build JOBS=2 dv/scripts/mutants.sh run
```

The script first runs every catching test on an unmutated copy and stops if
one fails, because a failing test would count every mutant as caught. When
`BASE_RESULTS` names the `results.txt` of a test run of the same sources, as in
CI, it skips that copy, starts the mutants at once and judges the unmutated
sources by that run's verdicts once the mutants are done. It waits up to
`BASE_WAIT` seconds (3,600) for them, and a missing or failed verdict fails
every row.

Each row is applied to its own copy under the build folder, and the row's
tests run there one after another, shortest first by `dv/tests/durations.txt`,
`(JOBS + 1) / 2` copies at a time. The rows whose tests need the top-level
testbench start first, because each of them rebuilds it. A copy stops at its
first failing test and ends the builds that are still running, because one
catch decides the row.

| Result | Meaning |
|---|---|
| `KILLED` | A test failed, by a check, an assertion or the testbench's cycle watchdog |
| `SURVIVED` | Every test passed |
| `NOBUILD` | The copy does not build, which is no catch |
| `TIMEOUT` | A test ran into the 900 s wall-clock limit of `run_tests.sh` and none failed otherwise, which is no catch |
| `GONE` | The row's line no longer holds its old text |

Every copy compiles its C++ through ccache with one cache in the build
folder (`CCACHE_DIR`), and `run_tests.sh` has Verilator keep one object per generated file
instead of grouping them per compile job. The
copies share the relative paths of the repository, so a mutant recompiles
only the few generated files that its change touches. Verilation itself is
not cached. Without ccache on the path, every mutant compiles its testbench
in full.

| Run of M44 (client_tx) with `tx_100g`, `tx_chan_change`, `tx_inactive`, JOBS=2 | Wall time (s) | C++ build (s) |
|---|---|---|
| No cache | 291 | 158 |
| Cache, files grouped per compile job | 238 | 114 |
| Cache, one object per file | 137 | 8 |

The unmutated top-level testbench takes about 56 s longer to compile
without grouping (214 s against 158 s), once per run.

## Status

| Row | Unit | Class | Result | Caught by |
|---|---|---|---|---|
| M25 | rx_deframer | control | killed | `deframer_chan_relock`, `deframer_mode_errors` |
| M26 | line_stage | data | waived | |
| M27 | frame_aligner | control | killed | `frame_aligner_loss`, `frame_aligner_threshold` |
| M28 | client_tx | control | not run since `a_sof_idle` was added | |
| M29 | rx_deframer | control | killed | `deframer_gcc_drop` |
| M30 | rx_deframer | data | killed | `deframer_lomf_directed`, `deframer_lomf_random` |
| M31 | rx_deframer | data | killed | `deframer_reset_in_frame` |
| M32 | line_stage | control | killed in CI | one of its row's tests |
| M34 | client_tx | control | killed in CI | one of its row's tests |
| M35 | frame_aligner | control | killed | `frame_aligner_loss`, `frame_aligner_threshold` |
| M36 | rx_deframer | control | killed | `deframer_lomf_directed`, `deframer_lomf_random` |
| M37 | tx_framer | data | killed in CI | one of its row's tests |
| M39 | ctl | control | killed | `ctl_regs` |
| M40 | stc_encoder | data | killed in CI | one of its row's tests |
| M41 | frame_aligner | control | killed | `frame_aligner_loss`, `frame_aligner_threshold` |
| M42 | rx_deframer | data | killed | `deframer_lomf_directed`, `deframer_lomf_random` |
| M43 | tx_framer | control | killed in CI | one of its row's tests |
| M44 | client_tx | control | killed in CI | one of its row's tests |
| M48 | dec_lane | data | killed | `dec_lane_vectors`, `dec_lane_random` |
| M49 | frame_aligner | data | killed | `frame_aligner_loss`, `frame_aligner_threshold` |
| M51 | client_tx | control | killed in CI | one of its row's tests |
| M52 | client_rx | data | killed | `rx_clean_w2` |
| M53 | rx_deframer | data | killed | `deframer_gcc_srst`, `deframer_gcc_drop` |
| M54 | client_rx | data | killed | `rx_ratio_2e-3_w2` |
| M55 | rx_deframer | data | killed | `deframer_chan_relock`, `deframer_lomf_directed`, `deframer_mode_errors`, `deframer_lomf_random` |
| M56 | window_mem | control | killed | `window_mem_bypass` |
| M57 | window_mem | control | killed | `window_mem_dense`, `window_mem_queues`, `window_mem_flush` |
| M58 | client_tx | data | killed | `tx_inactive`, `tx_100g`, `tx_chan_change` |
| M60 | window_mem | data | killed | `window_mem_flush` |
| M61 | frame_aligner | data | killed | `frame_aligner_threshold` |
| M62 | tx_framer | data | not run, its test is not yet in the list | |

M31 sets the reset value of the deframer's reference-lost flag to 0. It is
only visible when `align_deframer_in_frame` is already high in the first
cycle after reset, which the frame aligner never does. The unit contract
still requires that the first frame after a reset is taken as the reference,
so `deframer_reset_in_frame` holds the lock through a reset and checks that
the first frame's channelization is adopted at once. M56 loads the frame's
bypass flag on every row pair except 0, which is only visible when FEC
bypass changes inside a frame. `window_mem_bypass` drops bypass in the middle
of every output frame and checks every row pair against the line data sent.
M28 resets the transmit gearbox's sof flag to 1. Its valid flag resets to 0,
so the framer ignores the sof, but the client adapter's port shows sof without
valid until the first edge out of reset. The client adapter checker asserts
that sof is low whenever valid is low (`a_sof_idle`), from the first edge out
of reset, which every test of the row meets, so the row is no longer waived.
M39 was caught at the top level by `apb_regs` and `tx_chan_change`. Its row
now names the control unit's own tests, and `ctl_regs` kills it (355 s in a
run on the loaded shared machine), so it no longer rebuilds `tb_top`.
M54 changes which word's uncorrectable flag labels a slot that ends exactly at
the end of the first word of a cycle. That happens only for the last slot of a
frame, so `rx_ratio_2e-3_w2`, which has frames flagged uncorrectable, catches
it and `rx_clean_w2` cannot.
M62 is a deliberate test bug. It fills the BEI field from the sum one cycle
after the take, in T(f) - 6, while the control unit still keeps the count
added in T(f) - 7 for the next frame, so that count is sent twice. Only a
receive frame that finishes output in the take cycle shows it.
`gl_bei_sum_take_cycle` starts the far end at a word that puts the frame ends
in the take cycles, and fails unless the model shows uncorrectable frames
ending there.

## Waivers

`waived.tsv` lists at most two waived mutants, each with the reason it cannot
change the behaviour at the ports. `make mutant-equiv` runs
`dv/scripts/mutants.sh equiv`, which builds a copy of each waived row's file
with the mutant under its own module name and proves the row's SymbiYosys
miter `dv/mutants/equiv/<row>.sby`. A waived row without a miter, or whose
proof fails or times out, fails the target. A new survivor needs a new test or
a miter of its own.

M26 is still waived by reasoning. It changes the default of the next error
offset, which the loop overwrites in every cycle in which one of the 14
multiples lies past the word. Its miter assumes that both copies start with
the same register values, as in a run with one seed, and pairs every register
of the two copies. The earlier miter related the error offsets only while
ratio insertion was on, and its induction failed there, because words move
the offset also while insertion is off, and a TX_SRST can switch insertion on
without restarting the count. The miter now asserts in every cycle that the
two copies hold the same offset and the same error positions, that the offset
is at most 65,535, and that the gap multiples step by a gap of 100 to 65,535,
from the first settings load after reset for the frame's multiples. Before
that load the frame's multiples hold no value, so the miter assumes that a
transmit stream starts at word 0 or in TX_SRST after a reset, as the transmit
gearbox sends it. By hand, these make the step inductive at depth 1. The base case
passes, but the induction step had not finished after 30 minutes of Yices
on the shared machine, where the solver got about a tenth of a core. Until it
finishes, `make mutant-equiv` fails.

## Rows that left the table

| Row | Reason |
|---|---|
| M33 | The generate condition it changes does not build |
| M45 | Its line in `acf_shadow.sv` was rewritten when an N_LOCK below two was taken as two |
| M38 | The five-stage lane computes the parity mismatch from `bch_count_q4` and `syn_q[4]`, so the statement with `bch_count_q6` is gone |
| M46 | The five-stage lane computes `linear_numerator` from `s1_fifth`, so the statement with `gf_mul(s1_square, denominator)` is gone |
| M47 | The five-stage lane computes the locators from `root_scale_q2` and `syn_q[2]`, so the statement with stage 4 names is gone |
| M50 | The five-stage lane selects on `kind_q2`, so the statement with `kind_q4` is gone |
| M59 | The flip-map bank was rebuilt with its newest entry apart from a ring of three, so the ring tail statement it changed is gone |

M48 keeps its statement, which the five-stage lane moved from line 218 to
line 179 of `acf_dec_lane.sv`. Its row follows the statement, also through the
rename of `norm_roots` to `normalized_roots`.
