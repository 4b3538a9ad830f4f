# Structural checks of the whole design

# Lower the processes once, without the constant folding that the checks do not need
read_slang -f rtl/acf.f --top acf_top --unroll-limit=2000000 --no-proc
hierarchy -check -top acf_top
proc -noopt

# Convert the constant lookup tables to ROMs first, since the loop check is very slow on wide $bmux cells
memory_bmux2rom

# Check for latches, loops, undriven and multiply driven nets
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat -top acf_top
