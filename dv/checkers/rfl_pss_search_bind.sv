// PSS search checker binding

bind rfl_pss_search rfl_pss_search_checker u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .srst (srst)
);
