rtl/seqgen/rfl_seqgen.v
