rtl/seqgen/rfl_seqgen_jump_table.v
rtl/seqgen/rfl_seqgen.v
