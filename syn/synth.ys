# Coarse synthesis for the storage and multiplier counts
read_slang -Irtl/include -f rtl/rfl_top.f --top rfl_top
hierarchy -check -top rfl_top
proc
flatten
opt -full
wreduce
memory -nomap
opt_clean
stat
