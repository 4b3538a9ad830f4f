# Mutants

These are deliberate test bugs: one-line faults in the RTL, each applied to a
copy of the repository and run against the test named in its row. The product
RTL never carries them.

`table.tsv` lists every mutant with the unit, the file and line, whether the
line is control logic or datapath, the old and new text, and the test that
must catch it. `dv/scripts/mutants.sh draw` drew the lines once with `shuf`
from the units' file lists and picked each fault from a fixed operator list,
with 15 control and 15 datapath lines. Later draws only add rows. A row leaves
the table only when its line no longer builds or no longer exists.

`dv/scripts/mutants.sh run` (`make mutants`) applies the rows of the units
named in `active_units.txt`. A unit joins that list once its own tests pass.
A mutant counts as caught when its test fails, including by the testbench's
cycle watchdog. A build error is not a catch. `waived.tsv` lists the at most
two mutants that are waived, each with the reason it cannot change the
behaviour at the ports; neither has been proved equivalent by a tool.
