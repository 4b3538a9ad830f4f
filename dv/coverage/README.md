# RTL coverage

`make test` builds every testbench with Verilator line and branch coverage
(`--coverage-line`) and covergroup coverage (`--coverage-user`). Each test
writes its own data file, `coverage/<test>.dat`, into the test build folder.
Toggle coverage is not collected, since it adds a counter to every bit of the
wide datapaths.

`make coverage` then merges the data files of the last test run and checks
them. You must run `make test` first with the same `BUILD_DIR`. The target
does not run any test itself.

## Running

```
make test
make coverage
```

To collect coverage from a few tests only, run them with the test script and
point the coverage script at the same folder:

```
TESTS='ctl_.*|tx_400g' BUILD_DIR=build/mine dv/scripts/run_tests.sh
TEST_BUILD_DIR=build/mine BUILD_DIR=build/mine/coverage dv/scripts/run_coverage.sh
```

Set `COVERAGE=0` for `run_tests.sh` to build without coverage. The mutant
runs keep coverage on, so that their builds find the objects of the test
build in the compiler cache.

## What is counted

Only files under `rtl/` are counted. Testbenches, checkers and models are
left out. Points of every parameter set and instance of a module are merged
onto source positions, so a line counts as run when any instance ran it.

| Measure | Definition |
|---|---|
| Line | A source line spanned by a Verilator line or branch point. It is run when any point that spans it was hit, which is the definition of the lcov export of `verilator_coverage` |
| Branch | One arm of an `if`, `case` or conditional operator (`?:`). It is taken when its point was hit |
| Bin | One bin of a covergroup in a testbench scenario class. The scenario covergroups sample in `post_randomize`, so a bin counts the draws of a step, and a field that a test sets after the draw is not counted |
| Cover property | One `cover property` or immediate `cover` of a bound checker, summed over its instances |

The check fails when the line or branch total is below 90%, when a test that
passed left no data file, when no test result exists, when a line of a data
file cannot be parsed, when a cover property or a bin was never hit and has no
exclusion, or when an exclusion matches no coverage point, which includes an
excluded cover point that a test now hits. Cover properties
and bins are only complete over the whole test list, so a run of a few tests
fails on the points that other tests hit. A test that failed is reported and its data, if
any, is still merged.

## Outputs

| File in the coverage build folder | Contents |
|---|---|
| `summary.txt` | Lines and branches per RTL file and in total, marking files below the limit |
| `missed.txt` | Every line and branch arm that no test reached, per file |
| `bins.txt` | Every covergroup with its hit and empty bins |
| `covers.txt` | Every cover property with its hit count and the tests that hit it |
| `annotated/` | The RTL sources with the hit count of each point, a `%` or `~` marking points below one hit |
| `merged.dat`, `rtl.dat` | Merged data of all tests, and of the RTL alone |

## Cover points of the test plan

Each case of the decoding-core test plan in the architecture document and each
row of the design review has at least one cover point. The core's points are
in `acf_dec_core_cov`, bound to `acf_dec_core` in the decoding-core testbench
and in the top-level testbench. It watches the scheduler, the acceptance cycle
and the queues through the signals that the other core checkers already read.
The forwarding and tail-merge cases are immediate covers in the window memory
checker's queue model, so the window memory's own testbench hits them too. The points of the transmit path, the deframer and the shadow
registers are in their own checkers, and the burst lengths by W are bins of
the receive scenario covergroup.

| Case | Cover points |
|---|---|
| Row bursts, DR-1 | `c_syn_group_8_backward`, and the `window_burst` cross of `scenario_cg` |
| In-flight forward, DR-2 | `c_forward_inflight`, `c_written_just_before`, `c_forward_queued` |
| Retiring set, DR-3 | `c_uncorr_frame_out`, `c_uncorr_count` |
| Lock and re-lock, DR-4 | `c_primer_flip`, `c_relock_primer` |
| W sequences, DR-5 | `c_w_drop_6_2`, `c_w_drop_6_5`, `c_w_drop_4_2`, `c_w_grow`, `c_w_grow_in_catchup`, `c_catchup_pairs` |
| Shrink with failures, SR-3 | `c_close_five`, `c_uncorr_dropped_block` |
| Correction during catch-up, SR-4 | `c_slot0_backward_in_catchup` |
| Full queues and port limits, SR-5, AR-5, AR-6 | `c_syn_port_limit`, `c_syn_free_one`, `c_fm_pair_split`, `c_forward_fm_deferred`, `c_lanes_01_fm_full`, `c_primer_in_deferred_lane`, `c_deferred_four`, `c_slot0_deferred_backward` |
| Closing store, AR-6 | `c_closing_stored`, `c_closing_lost` |
| Column patterns, AR-1 | `c_syn_group_8_forward` |
| Tail merge, AR-2 | `c_merge_popping`, `c_tail_append_popping`, `c_merge_below_append`, `c_forward_two_entries` |
| Loss of frame and reset | `c_flush_srst_in_frame`, `c_flush_lof_in_frame`, and `flush_cg` of the decoding-core testbench |
| DR-6 | `c_chan_switch` in the deframer checker |
| DR-7 | `c_flush_held_words`, `c_inactive_drop` in the client adapter checker |
| DR-8 | `c_gcc_held_in_srst` in the deframer checker |
| SR-1 | `c_chan_adopt_first_frame` in the deframer checker |
| SR-2 | `c_limit_load_out_of_frame` in the control checker |
| AR-3 | `c_dropped_flip` |
| AR-4 | `c_accept_and_defer` |
| AR-7 | `c_deferred_one_cycle` |
| AR-8 | `c_commit_in_gap`, a commit after the last acceptance cycle of a slot, inside the slot gap that the budget covers |

A group of eight or more accepted flips into one syndrome word comes from a
row burst (backward) or from a column pattern (forward). A forward flip
deferred while its syndrome group has rank 0 was deferred by its flip-map
group, because a syndrome queue always has a free entry for rank 0. An output read of a word whose read-modify-write read it one cycle earlier
takes it from the write in flight (`c_forward_inflight`). One that read it two
cycles earlier finds the write done in the cycle before (`c_written_just_before`).
Catch-up is taken as a second row pair at the
window output within the last two frames. A GCC byte valid during RX_SRST
must have been offered before the reset, because the deframer checker asserts
that `m_gcc_tvalid` never rises in it.

The decoding-core testbench places every flush that the model sees in its
epoch. `flush_cg` counts the flushes of full-window epochs at W = 2 and 6 by
kind, by slot and by slot cycle range (the read of issue cycle 0, the other
issue cycles before the first acceptance, the first acceptance, issue with
acceptance, acceptance after the last issue, the last acceptance, its own
write-backs, the drain and the last cycle of the slot), with the cycles after
the last slot as a range of their own. The flush sweeps of `make regress`
also build `sweep_cg`, which counts every epoch phase and every slot cycle by
kind and W. The tests of `make test` never build it, so its bins are not in
their data. To see the phases that a sweep hit, point the coverage script at
the regress build and read `bins.txt`:

```
make regress
TEST_BUILD_DIR=build/regress BUILD_DIR=build/regress/coverage dv/scripts/run_coverage.sh
```

That check fails on the points that only the tests of `make test` hit, as for
any part of the list.

## Exclusions

`dv/coverage/exclusions.txt` holds one exclusion per line: the file, a line
or a range of lines, the kind (`line`, `branch` or `all`) and the reason. A
cover property is excluded by its file, its label and the kind `cover`, and a
bin by its file, its path below the class (`scenario_cg.window_burst.<bin>`)
and the kind `bin`.
Every exclusion must give a reason that holds for the design as it will be
taped out, for example a default arm that no legal state reaches. Code that
is reachable but not tested is never excluded, so a shortfall shows in the
total.

## Cost

Coverage makes the top-level testbench larger and slower. The figures below
were measured with `JOBS=2` and an empty compiler cache on a shared 8-core
machine, so the build times carry the noise of its load (a load average of 11
to 17 during the coverage build and 7 to 13 during the plain one).

| Measure | Without coverage | With coverage |
|---|---|---|
| Generated C++ of `tb_top` | 140 MB in 204 files | 162 MB in 270 files |
| Cold build of `tb_top` | 762 s (C++ compile 566 s) | 1,121 s (C++ compile 890 s) |
| Rebuild of `tb_top` from a warm cache | | 104 s |
| `tx_400g`, run alone | 4.7 s | 6.6 s |
| `rx_ratio_2e-3_w2`, run alone | 6.7 s | 7.7 s |
| `ln_err_1e-3`, run alone | 41.1 s | 45.2 s |

Merging and checking the data of 68 tests takes under 2 s.

## Known limits

Verilator places line points only in procedural code and in conditional
operators, so a continuous assignment without `?:` has no point and is not
counted. Thirteen design files hold no point at all (packages, the ROM
wrappers, the clock-gate wrapper and the wiring of `acf_dec_core`,
`acf_window_mem` and `acf_top`), and the report names them.

A test that stops on `$fatal` writes no data, so a failing test adds nothing
to the total.
