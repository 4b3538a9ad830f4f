# Deliberate test bug: invert the D input of the first window-close flop of
# the iteration scheduler, on a scratch copy of its netlist
/\\sched_window_close\[0\]_reg /,/);/s/\.D(\([^)]*\))/.D(~\1)/
