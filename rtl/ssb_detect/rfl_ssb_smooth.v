// In-place smoothing of a stored channel reference

module rfl_ssb_smooth (
    clk,
    rst_n,
    srst,
    sm_start,
    sm_sign,
    sm_x0_bit,
    sm_x1_bit,
    sm_busy,
    sm_ren,
    sm_raddr,
    sm_rdata,
    sm_wen,
    sm_waddr,
    sm_wdata
);

  `include "rfl_defs.vh"

  localparam integer IQ_W = RFL_SSB_IQ_W;
  localparam integer HALF = 7;
  localparam integer TAPS = 2 * HALF + 1;
  localparam integer PARTS = HALF + 1;
  localparam integer SCALE = 4;
  localparam integer SUM_W = IQ_W + SCALE;
  localparam [7:0] STEP_LAST = 8'd126 + HALF[7:0];
  localparam [6:0] CENTER_LAST = 7'd126 - HALF[6:0];
  localparam [6:0] N_LAST = 7'd126;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire sm_start;
  input wire sm_sign;
  input wire sm_x0_bit;
  input wire sm_x1_bit;
  output wire sm_busy;
  output wire sm_ren;
  output wire [7:0] sm_raddr;
  input wire [RFL_SSB_CPLX_W-1:0] sm_rdata;
  output wire sm_wen;
  output wire [7:0] sm_waddr;
  output wire [RFL_SSB_CPLX_W-1:0] sm_wdata;

  // Steps per antenna: 127 reads, then HALF more to write the last centres
  reg sm_run;
  reg sm_ant;
  reg [7:0] sm_step;
  wire [6:0] sm_n = sm_step[6:0];
  wire sm_read = sm_run && (sm_step <= {1'b0, N_LAST});
  assign sm_ren   = sm_read;
  assign sm_raddr = {sm_ant, sm_n};

  // x0 and x1 at sm_n come from the shared lookup
  wire x0_bit = sm_x0_bit;
  wire x1_bit = sm_x1_bit;

  // Stage 1: word read, sign of d pending
  reg s1_valid;
  reg s1_neg;
  reg s1_ant;
  reg [6:0] s1_center;
  reg s1_write;

  // Window of the antenna's last references, newest first
  reg [RFL_SSB_CPLX_W-1:0] win[0:TAPS-2];

  function [RFL_SSB_CPLX_W-1:0] neg_iq;
    input [RFL_SSB_CPLX_W-1:0] value;
    reg [IQ_W-1:0] re;
    reg [IQ_W-1:0] im;
    begin
      re = (value[IQ_W-1:0] == 10'h200) ? 10'h1FF : -value[IQ_W-1:0];
      im = (value[RFL_SSB_CPLX_W-1:IQ_W] == 10'h200) ? 10'h1FF : -value[RFL_SSB_CPLX_W-1:IQ_W];
      neg_iq = {im, re};
    end
  endfunction

  wire [RFL_SSB_CPLX_W-1:0] s1_word = s1_neg ? neg_iq(sm_rdata) : sm_rdata;

  // Stage 2: sum of the 2 HALF + 1 references, rounded and scaled by
  // 2^-SCALE, and the write. The window's sum follows every shift, so it adds
  // the entering word and drops the leaving one.
  reg s2_write;
  reg s2_full;
  reg [7:0] s2_addr;
  reg signed [SUM_W-1:0] win_re;
  reg signed [SUM_W-1:0] win_im;
  reg [IQ_W-1:0] s2_re;
  reg [IQ_W-1:0] s2_im;

  function signed [SUM_W-1:0] ext_re;
    input [RFL_SSB_CPLX_W-1:0] value;
    begin
      ext_re = {{(SUM_W - IQ_W) {value[IQ_W-1]}}, value[IQ_W-1:0]};
    end
  endfunction

  function signed [SUM_W-1:0] ext_im;
    input [RFL_SSB_CPLX_W-1:0] value;
    begin
      ext_im = {{(SUM_W - IQ_W) {value[RFL_SSB_CPLX_W-1]}}, value[RFL_SSB_CPLX_W-1:IQ_W]};
    end
  endfunction

  integer t;
  wire [RFL_SSB_CPLX_W-1:0] s1_enter = s1_valid ? s1_word : {RFL_SSB_CPLX_W{1'b0}};
  wire signed [SUM_W-1:0] round_half = $signed({{(SUM_W - SCALE) {1'b0}}, 1'b1, {(SCALE - 1) {1'b0}}});
  // The low bits of the rounded sums are the dropped fraction. A sum with
  // none left was a tie and is rounded to even.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] tot_re = win_re + ext_re(s1_enter) + round_half;
  wire signed [SUM_W-1:0] tot_im = win_im + ext_im(s1_enter) + round_half;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_run   <= 1'b0;
      sm_ant   <= 1'b0;
      sm_step  <= 8'd0;
      s1_valid <= 1'b0;
      s1_write <= 1'b0;
      s2_write <= 1'b0;
    end else if (srst) begin
      sm_run   <= 1'b0;
      sm_ant   <= 1'b0;
      sm_step  <= 8'd0;
      s1_valid <= 1'b0;
      s1_write <= 1'b0;
      s2_write <= 1'b0;
    end else begin
      if (sm_start && !sm_run) begin
        sm_run  <= 1'b1;
        sm_ant  <= 1'b0;
        sm_step <= 8'd0;
      end else if (sm_run) begin
        if (sm_step == STEP_LAST) begin
          sm_step <= 8'd0;
          sm_ant  <= 1'b1;
          sm_run  <= !sm_ant;
        end else begin
          sm_step <= sm_step + 1'b1;
        end
      end
      s1_valid <= sm_read;
      s1_write <= sm_run && (sm_step >= HALF[7:0]);
      s2_write <= s1_write;
    end
  end

  always @(posedge clk) begin
    s1_neg <= sm_sign && (x0_bit ^ x1_bit);
    s1_ant <= sm_ant;
    s1_center <= sm_step[6:0] - HALF[6:0];

    // Shift the window on every step; flush steps shift in zero. A run
    // starts from an empty window, so the window's sum stays exact.
    if (sm_start && !sm_run) begin
      for (t = 0; t < TAPS - 1; t = t + 1) begin
        win[t] <= {RFL_SSB_CPLX_W{1'b0}};
      end
      win_re <= {SUM_W{1'b0}};
      win_im <= {SUM_W{1'b0}};
    end else if (s1_valid || s1_write) begin
      win[0] <= s1_enter;
      for (t = 1; t < TAPS - 1; t = t + 1) begin
        win[t] <= win[t-1];
      end
      win_re <= win_re + ext_re(s1_enter) - ext_re(win[TAPS-2]);
      win_im <= win_im + ext_im(s1_enter) - ext_im(win[TAPS-2]);
    end

    // The window is full away from the band edges, which keep their value
    s2_full <= (s1_center >= HALF[6:0]) && (s1_center <= CENTER_LAST);
    s2_addr <= {s1_ant, s1_center};
    s2_re   <= {tot_re[SUM_W-1:SCALE+1], tot_re[SCALE] & (tot_re[SCALE-1:0] != {SCALE{1'b0}})};
    s2_im   <= {tot_im[SUM_W-1:SCALE+1], tot_im[SCALE] & (tot_im[SCALE-1:0] != {SCALE{1'b0}})};
  end

  // The centre has moved one place down the window by the write
  assign sm_wen   = s2_write;
  assign sm_waddr = s2_addr;
  assign sm_wdata = s2_full ? {s2_im, s2_re} : win[HALF];

  assign sm_busy  = sm_run || s1_valid || s1_write || s2_write;

endmodule
