# Structural checks of the whole design
read_slang -f rtl/acf.f --top acf_top --unroll-limit=2000000
hierarchy -check -top acf_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat -top acf_top
