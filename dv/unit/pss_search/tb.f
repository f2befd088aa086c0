dv/checkers/rfl_pss_search_checker.sv
dv/checkers/rfl_pss_search_bind.sv
dv/unit/pss_search/tb_pss_ref_pkg.sv
dv/unit/pss_search/tb_pss_search.sv
