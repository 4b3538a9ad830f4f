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
| Bin | One bin of a covergroup in a testbench scenario class |

The check fails when the line or branch total is below 90%, when a test that
passed left no data file, when no test result exists, or when an exclusion
matches no coverage point. A test that failed is reported and its data, if
any, is still merged.

## Outputs

| File in the coverage build folder | Contents |
|---|---|
| `summary.txt` | Lines and branches per RTL file and in total, marking files below the limit |
| `missed.txt` | Every line and branch arm that no test reached, per file |
| `bins.txt` | Every covergroup with its hit and empty bins |
| `annotated/` | The RTL sources with the hit count of each point, a `%` or `~` marking points below one hit |
| `merged.dat`, `rtl.dat` | Merged data of all tests, and of the RTL alone |

## Exclusions

`dv/coverage/exclusions.txt` holds one exclusion per line: the file, a line
or a range of lines, the kind (`line`, `branch` or `all`) and the reason.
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

Because the mutants build without coverage, their build of `tb_top` cannot
reuse the objects of the test build from the compiler cache. It is a second
cold build.

## Known limits

Verilator places line points only in procedural code and in conditional
operators, so a continuous assignment without `?:` has no point and is not
counted. Thirteen design files hold no point at all (packages, the ROM
wrappers, the clock-gate wrapper and the wiring of `acf_dec_core`,
`acf_window_mem` and `acf_top`), and the report names them.

A test that stops on `$fatal` writes no data, so a failing test adds nothing
to the total.
