// SSB detection working store

module rfl_ssb_store (
    clk,
    job_conn,
    search_wide,
    pb_store_busy,
    pb_a_wen,
    pb_a_waddr,
    pb_wdata_a,
    pb_b_wen,
    pb_b_waddr,
    pb_wdata_b,
    pb_ab_ren,
    pb_ab_raddr,
    pb_c_wen,
    pb_c_waddr,
    pb_c_wdata,
    pb_c_ren,
    pb_c_raddr,
    w_valid,
    w_band,
    w_sym,
    w_dm,
    w_ant,
    w_n,
    w_m,
    w_y,
    w_h0,
    smooth_b,
    sm_wen,
    sm_waddr,
    sm_wdata,
    sm_ren,
    sm_raddr,
    sss_ren,
    sss_raddr,
    pass_active,
    pass_ram_b,
    pass_ant,
    pass_n,
    dm_ren,
    dm_raddr_a,
    dm_raddr_b,
    dm_raddr_c,
    ram_a_rdata,
    ram_b_rdata,
    ram_c_rdata
);

  `include "rfl_defs.vh"

  localparam integer RAM_DEPTH = 256;
  localparam integer RAM_AW = 8;

  input wire clk;
  input wire job_conn;
  input wire search_wide;
  input wire pb_store_busy;
  input wire pb_a_wen;
  input wire [RAM_AW-1:0] pb_a_waddr;
  input wire [RFL_SSB_CPLX_W-1:0] pb_wdata_a;
  input wire pb_b_wen;
  input wire [RAM_AW-1:0] pb_b_waddr;
  input wire [RFL_SSB_CPLX_W-1:0] pb_wdata_b;
  input wire pb_ab_ren;
  input wire [RAM_AW-1:0] pb_ab_raddr;
  input wire pb_c_wen;
  input wire [RAM_AW-1:0] pb_c_waddr;
  input wire [RFL_SSB_CPLX_W-1:0] pb_c_wdata;
  input wire pb_c_ren;
  input wire [RAM_AW-1:0] pb_c_raddr;
  input wire w_valid;
  input wire w_band;
  input wire [1:0] w_sym;
  input wire w_dm;
  input wire w_ant;
  input wire [6:0] w_n;
  input wire [5:0] w_m;
  input wire [RFL_SSB_CPLX_W-1:0] w_y;
  input wire [RFL_SSB_CPLX_W-1:0] w_h0;
  input wire smooth_b;
  input wire sm_wen;
  input wire [RAM_AW-1:0] sm_waddr;
  input wire [RFL_SSB_CPLX_W-1:0] sm_wdata;
  input wire sm_ren;
  input wire [RAM_AW-1:0] sm_raddr;
  input wire sss_ren;
  input wire [RAM_AW-1:0] sss_raddr;
  input wire pass_active;
  input wire pass_ram_b;
  input wire pass_ant;
  input wire [6:0] pass_n;
  input wire dm_ren;
  input wire [RAM_AW-1:0] dm_raddr_a;
  input wire [RAM_AW-1:0] dm_raddr_b;
  input wire [RAM_AW-1:0] dm_raddr_c;
  output wire [RFL_SSB_CPLX_W-1:0] ram_a_rdata;
  output wire [RFL_SSB_CPLX_W-1:0] ram_b_rdata;
  output wire [RFL_SSB_CPLX_W-1:0] ram_c_rdata;

  reg ram_a_wen;
  reg [RAM_AW-1:0] ram_a_waddr;
  reg [RFL_SSB_CPLX_W-1:0] ram_a_wdata;
  reg ram_a_ren;
  reg [RAM_AW-1:0] ram_a_raddr;
  reg ram_b_wen;
  reg [RAM_AW-1:0] ram_b_waddr;
  reg [RFL_SSB_CPLX_W-1:0] ram_b_wdata;
  reg ram_b_ren;
  reg [RAM_AW-1:0] ram_b_raddr;
  reg ram_c_wen;
  reg [RAM_AW-1:0] ram_c_waddr;
  reg [RFL_SSB_CPLX_W-1:0] ram_c_wdata;
  reg ram_c_ren;
  reg [RAM_AW-1:0] ram_c_raddr;

  rfl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RFL_SSB_CPLX_W),
      .AW   (RAM_AW)
  ) u_ram_a (
      .clk      (clk),
      .ram_wen  (ram_a_wen),
      .ram_waddr(ram_a_waddr),
      .ram_wdata(ram_a_wdata),
      .ram_ren  (ram_a_ren),
      .ram_raddr(ram_a_raddr),
      .ram_rdata(ram_a_rdata)
  );

  rfl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RFL_SSB_CPLX_W),
      .AW   (RAM_AW)
  ) u_ram_b (
      .clk      (clk),
      .ram_wen  (ram_b_wen),
      .ram_waddr(ram_b_waddr),
      .ram_wdata(ram_b_wdata),
      .ram_ren  (ram_b_ren),
      .ram_raddr(ram_b_raddr),
      .ram_rdata(ram_b_rdata)
  );

  rfl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RFL_SSB_CPLX_W),
      .AW   (RAM_AW)
  ) u_ram_c (
      .clk      (clk),
      .ram_wen  (ram_c_wen),
      .ram_waddr(ram_c_waddr),
      .ram_wdata(ram_c_wdata),
      .ram_ren  (ram_c_ren),
      .ram_raddr(ram_c_raddr),
      .ram_rdata(ram_c_rdata)
  );

  // Search writes: H0 and later symbol 3's DMRS REs in A, Y2 in B, and in C
  // the centre band of Y1 or, with a 15 kHz SSB, whose symbol 1 comes after
  // the SSS, its DMRS REs. Connected mode keeps PBCH y and h of antenna 0 in
  // A and of antenna 1 in B, and symbol 1's DMRS estimates in C.
  wire stream_a_wen = !job_conn && w_valid &&
      ((w_band && (w_sym == 2'd0)) || ((w_sym == 2'd3) && w_dm));
  wire stream_b_wen = !job_conn && w_valid && w_band && (w_sym == 2'd2);
  wire stream_c_wen = !job_conn && w_valid && (w_sym == 2'd1) && (search_wide ? w_dm : w_band);

  always @(*) begin
    ram_a_wen   = 1'b0;
    ram_a_waddr = {RAM_AW{1'b0}};
    ram_a_wdata = w_y;
    ram_b_wen   = 1'b0;
    ram_b_waddr = {w_ant, w_n};
    ram_b_wdata = w_y;
    ram_c_wen   = 1'b0;
    ram_c_waddr = search_wide ? {w_ant, 1'b0, w_m} : {w_ant, w_n};
    ram_c_wdata = w_y;
    ram_a_ren   = 1'b0;
    ram_a_raddr = {RAM_AW{1'b0}};
    ram_b_ren   = 1'b0;
    ram_b_raddr = {RAM_AW{1'b0}};
    ram_c_ren   = 1'b0;
    ram_c_raddr = {RAM_AW{1'b0}};

    if (job_conn || pb_store_busy) begin
      ram_a_wen   = pb_a_wen;
      ram_a_waddr = pb_a_waddr;
      ram_a_wdata = pb_wdata_a;
      ram_b_wen   = pb_b_wen;
      ram_b_waddr = pb_b_waddr;
      ram_b_wdata = pb_wdata_b;
      ram_c_wen   = pb_c_wen;
      ram_c_waddr = pb_c_waddr;
      ram_c_wdata = pb_c_wdata;
      ram_a_ren   = pb_ab_ren;
      ram_a_raddr = pb_ab_raddr;
      ram_b_ren   = pb_ab_ren;
      ram_b_raddr = pb_ab_raddr;
      ram_c_ren   = pb_c_ren;
      ram_c_raddr = pb_c_raddr;
    end else begin
      if (stream_a_wen) begin
        ram_a_wen   = 1'b1;
        ram_a_waddr = (w_sym == 2'd0) ? {w_ant, w_n} : {w_ant, 1'b0, w_m};
        ram_a_wdata = (w_sym == 2'd0) ? w_h0 : w_y;
      end
      ram_b_wen = stream_b_wen;
      ram_c_wen = stream_c_wen;
      if (sm_wen) begin
        if (smooth_b) begin
          ram_b_wen   = 1'b1;
          ram_b_waddr = sm_waddr;
          ram_b_wdata = sm_wdata;
        end else begin
          ram_a_wen   = 1'b1;
          ram_a_waddr = sm_waddr;
          ram_a_wdata = sm_wdata;
        end
      end
      if (sm_ren) begin
        ram_a_ren   = !smooth_b;
        ram_a_raddr = sm_raddr;
        ram_b_ren   = smooth_b;
        ram_b_raddr = sm_raddr;
      end else if (sss_ren) begin
        ram_a_ren   = 1'b1;
        ram_a_raddr = sss_raddr;
        ram_b_ren   = 1'b1;
        ram_b_raddr = sss_raddr;
      end else if (pass_active) begin
        ram_a_ren   = !pass_ram_b;
        ram_a_raddr = {pass_ant, pass_n};
        ram_b_ren   = pass_ram_b;
        ram_b_raddr = {pass_ant, pass_n};
      end else if (dm_ren) begin
        ram_a_ren   = 1'b1;
        ram_a_raddr = dm_raddr_a;
        ram_b_ren   = 1'b1;
        ram_b_raddr = dm_raddr_b;
        ram_c_ren   = 1'b1;
        ram_c_raddr = dm_raddr_c;
      end
    end
  end

endmodule
