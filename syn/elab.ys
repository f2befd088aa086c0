# Elaboration checks of the whole design
read_slang -Irtl/include -f rtl/rfl_top.f --top rfl_top
hierarchy -check -top rfl_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
