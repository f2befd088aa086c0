// PSS search assertions

module rfl_pss_search_checker (
    input logic clk,
    input logic rst_n,
    input logic srst
);

endmodule
