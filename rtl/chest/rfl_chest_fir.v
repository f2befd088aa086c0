// Pilot window, coefficient store and multiplier bank

module rfl_chest_fir (
    clk,
    rst_n,
    srst,
    che_sm_req_valid,
    che_fir_sm_ready,
    che_sm_req_set,
    che_sm_req_port,
    che_sm_req_start,
    che_sm_req_taps,
    che_sm_req_coef,
    che_sm_req_self,
    che_sm_req_group,
    che_sm_req_rbfirst,
    che_sm_shift0,
    che_sm_shift1,
    che_ip_req_valid,
    che_fir_ip_ready,
    che_ip_req_set,
    che_ip_req_port,
    che_ip_req_start,
    che_ip_req_taps,
    che_ip_req_coef,
    che_ip_req_shift0,
    che_ip_req_shift1,
    che_fir_ip_busy,
    che_fir_ip_done,
    che_flush,
    che_flush_set,
    che_fir_es_en,
    che_fir_es_set,
    che_fir_es_addr,
    buf_es_rdata,
    ctl_wcoef_we,
    ctl_wcoef_re,
    ctl_wcoef_addr,
    ctl_wcoef_wdata,
    che_wcoef_rvalid,
    che_wcoef_rdata,
    che_fir_res_valid,
    che_fir_res_h0,
    che_fir_res_h1,
    che_fir_sq_valid,
    che_fir_sq_sum,
    che_fir_sq_group,
    che_fir_sq_rbfirst
);

  `include "rfl_defs.vh"

  localparam integer PIL_W = 9;
  localparam integer TAPS_W = 4;
  localparam integer TAP_W = 3;
  localparam integer SHIFT_W = 4;
  localparam integer GRP_W = 6;
  localparam integer WIN_N = 8;
  localparam integer A_W = 15;
  localparam integer B_W = RFL_IQ_W;
  localparam integer PROD_W = A_W + B_W;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer RND_W = ACC_W + 1;
  localparam integer SH_W = 5;
  localparam integer SQ_W = 2 * B_W;
  localparam integer SQSUM_W = SQ_W + 1;
  localparam integer LANES = 4;

  // Estimate set layout, (rx*2 + port)*318 + pilot
  localparam [RFL_EST_AW-1:0] BASE_RX0_P0 = 11'd0;
  localparam [RFL_EST_AW-1:0] BASE_RX0_P1 = 11'd318;
  localparam [RFL_EST_AW-1:0] BASE_RX1_P0 = 11'd636;
  localparam [RFL_EST_AW-1:0] BASE_RX1_P1 = 11'd954;

  // Result shifts: estimates keep two fraction bits, residuals none
  localparam [SH_W-1:0] SH_INTERP = 5'd10;
  localparam [SH_W-1:0] SH_RESID = 5'd12;
  localparam signed [A_W-1:0] UNIT_TAP = 15'sd4096;

  localparam CL_SMOOTH = 1'b0;
  localparam CL_INTERP = 1'b1;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire che_sm_req_valid;
  output wire che_fir_sm_ready;
  input wire che_sm_req_set;
  input wire che_sm_req_port;
  input wire [PIL_W-1:0] che_sm_req_start;
  input wire [TAPS_W-1:0] che_sm_req_taps;
  input wire [RFL_WCOEF_AW-1:0] che_sm_req_coef;
  input wire [TAP_W-1:0] che_sm_req_self;
  input wire [GRP_W-1:0] che_sm_req_group;
  input wire che_sm_req_rbfirst;
  input wire [SHIFT_W-1:0] che_sm_shift0;
  input wire [SHIFT_W-1:0] che_sm_shift1;
  input wire che_ip_req_valid;
  output wire che_fir_ip_ready;
  input wire che_ip_req_set;
  input wire che_ip_req_port;
  input wire [PIL_W-1:0] che_ip_req_start;
  input wire [TAPS_W-1:0] che_ip_req_taps;
  input wire [RFL_WCOEF_AW-1:0] che_ip_req_coef;
  input wire [SHIFT_W-1:0] che_ip_req_shift0;
  input wire [SHIFT_W-1:0] che_ip_req_shift1;
  output wire che_fir_ip_busy;
  output wire che_fir_ip_done;
  input wire che_flush;
  input wire che_flush_set;
  output reg che_fir_es_en;
  output reg che_fir_es_set;
  output reg [RFL_EST_AW-1:0] che_fir_es_addr;
  input wire [RFL_NESET*RFL_CPLX_W-1:0] buf_es_rdata;
  input wire ctl_wcoef_we;
  input wire ctl_wcoef_re;
  input wire [RFL_WCOEF_AW-1:0] ctl_wcoef_addr;
  input wire [RFL_WCOEF_W-1:0] ctl_wcoef_wdata;
  output reg che_wcoef_rvalid;
  output reg [RFL_WCOEF_W-1:0] che_wcoef_rdata;
  output reg che_fir_res_valid;
  output reg [2*RFL_HVAL_W-1:0] che_fir_res_h0;
  output reg [2*RFL_HVAL_W-1:0] che_fir_res_h1;
  output reg che_fir_sq_valid;
  output reg [SQSUM_W-1:0] che_fir_sq_sum;
  output reg [GRP_W-1:0] che_fir_sq_group;
  output reg che_fir_sq_rbfirst;

  // Saturate to 16 and 12 bits
  function [RFL_HVAL_W-1:0] sat_h;
    input signed [RND_W-1:0] value;
    begin
      if (value > $signed({{(RND_W - RFL_HVAL_W + 1) {1'b0}}, {(RFL_HVAL_W - 1) {1'b1}}})) begin
        sat_h = {1'b0, {(RFL_HVAL_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(RND_W - RFL_HVAL_W + 1) {1'b1}}, {(RFL_HVAL_W - 1) {1'b0}}}
          )) begin
        sat_h = {1'b1, {(RFL_HVAL_W - 1) {1'b0}}};
      end else begin
        sat_h = value[RFL_HVAL_W-1:0];
      end
    end
  endfunction

  function [B_W-1:0] sat_e;
    input signed [RND_W-1:0] value;
    begin
      if (value > $signed({{(RND_W - B_W + 1) {1'b0}}, {(B_W - 1) {1'b1}}})) begin
        sat_e = {1'b0, {(B_W - 1) {1'b1}}};
      end else if (value < $signed({{(RND_W - B_W + 1) {1'b1}}, {(B_W - 1) {1'b0}}})) begin
        sat_e = {1'b1, {(B_W - 1) {1'b0}}};
      end else begin
        sat_e = value[B_W-1:0];
      end
    end
  endfunction

  // Hold the request in progress
  reg req_active;
  reg req_client;
  reg req_set;
  reg req_port;
  reg [PIL_W-1:0] req_start;
  reg [PIL_W:0] req_stop;
  reg [TAPS_W-1:0] req_taps;
  reg [RFL_WCOEF_AW-1:0] req_coef;
  reg [TAP_W-1:0] req_self;
  reg [GRP_W-1:0] req_group;
  reg req_rbfirst;
  reg [SHIFT_W-1:0] req_shift0;
  reg [SHIFT_W-1:0] req_shift1;
  reg [TAP_W-1:0] req_tap;
  reg [PIL_W:0] req_pilot;

  // Pilot window, pilot j in entry j mod 8
  reg win_valid;
  reg win_set;
  reg win_port;
  reg [PIL_W:0] win_next;
  reg [PIL_W:0] win_loaded;
  reg win_phase;
  reg [RFL_CPLX_W-1:0] win_rx0[0:WIN_N-1];
  reg [RFL_CPLX_W-1:0] win_rx1[0:WIN_N-1];
  reg load_valid_s1;
  reg load_rx_s1;
  reg load_set_s1;
  reg [TAP_W-1:0] load_slot_s1;
  reg load_valid_s2;
  reg load_rx_s2;
  reg load_set_s2;
  reg [TAP_W-1:0] load_slot_s2;

  // Register the coefficient port
  reg apb_we_r;
  reg apb_re_r;
  reg apb_rd_s1;
  reg [RFL_WCOEF_AW-1:0] apb_addr_r;
  reg [RFL_WCOEF_W-1:0] apb_wdata_r;

  // Hold a residual for its square
  reg sq_pend;
  reg [4*B_W-1:0] sq_err;
  reg [GRP_W-1:0] sq_group;
  reg sq_rbfirst;

  // Decide the issue
  wire coef_busy = apb_we_r || apb_re_r;
  wire tap_ready = req_active && (req_pilot < win_loaded);
  wire tap_fire = tap_ready && !sq_pend && !coef_busy;
  wire tap_last = ({1'b0, req_tap} == req_taps - 4'd1);
  wire last_issue = tap_fire && tap_last;
  wire can_accept = !req_active || last_issue;
  wire take_sm = can_accept && che_sm_req_valid;
  wire take_any = can_accept && (che_sm_req_valid || che_ip_req_valid);

  assign che_fir_sm_ready = can_accept;
  assign che_fir_ip_ready = can_accept && !che_sm_req_valid;
  assign che_fir_ip_busy  = req_active && (req_client == CL_INTERP);
  assign che_fir_ip_done  = last_issue && (req_client == CL_INTERP);

  wire new_set = take_sm ? che_sm_req_set : che_ip_req_set;
  wire new_port = take_sm ? che_sm_req_port : che_ip_req_port;
  wire [PIL_W-1:0] new_start = take_sm ? che_sm_req_start : che_ip_req_start;
  wire [TAPS_W-1:0] new_taps = take_sm ? che_sm_req_taps : che_ip_req_taps;

  // Keep loaded pilots for a later window
  wire win_flush = che_flush && (che_flush_set == win_set);
  wire win_reuse = win_valid && (win_set == new_set) && (win_port == new_port) &&
      (new_start >= req_start) && ({1'b0, new_start} <= win_loaded);

  // Take requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_active <= 1'b0;
      req_client <= CL_SMOOTH;
      req_tap <= {TAP_W{1'b0}};
    end else if (srst) begin
      req_active <= 1'b0;
      req_client <= CL_SMOOTH;
      req_tap <= {TAP_W{1'b0}};
    end else begin
      if (take_any) begin
        req_active <= 1'b1;
        req_client <= take_sm ? CL_SMOOTH : CL_INTERP;
        req_tap <= {TAP_W{1'b0}};
      end else if (last_issue) begin
        req_active <= 1'b0;
      end else if (tap_fire) begin
        req_tap <= req_tap + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_any) begin
      req_set <= new_set;
      req_port <= new_port;
      req_start <= new_start;
      req_stop <= {1'b0, new_start} + {{(PIL_W - TAPS_W + 1) {1'b0}}, new_taps};
      req_taps <= new_taps;
      req_pilot <= {1'b0, new_start};
      req_coef <= take_sm ? che_sm_req_coef : che_ip_req_coef;
      req_self <= che_sm_req_self;
      req_group <= che_sm_req_group;
      req_rbfirst <= che_sm_req_rbfirst;
      req_shift0 <= take_sm ? che_sm_shift0 : che_ip_req_shift0;
      req_shift1 <= take_sm ? che_sm_shift1 : che_ip_req_shift1;
    end else if (tap_fire) begin
      req_pilot <= req_pilot + 1'b1;
    end
  end

  // Load the window, two reads per pilot
  wire load_go = req_active && (win_next < req_stop);
  reg [RFL_EST_AW-1:0] load_base;

  always @(*) begin
    case ({
      win_phase, req_port
    })
      2'b00:   load_base = BASE_RX0_P0;
      2'b01:   load_base = BASE_RX0_P1;
      2'b10:   load_base = BASE_RX1_P0;
      default: load_base = BASE_RX1_P1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_set <= 1'b0;
      win_port <= 1'b0;
      win_next <= {(PIL_W + 1) {1'b0}};
      win_loaded <= {(PIL_W + 1) {1'b0}};
      win_phase <= 1'b0;
      load_valid_s1 <= 1'b0;
      load_valid_s2 <= 1'b0;
      che_fir_es_en <= 1'b0;
    end else if (srst) begin
      win_valid <= 1'b0;
      win_set <= 1'b0;
      win_port <= 1'b0;
      win_next <= {(PIL_W + 1) {1'b0}};
      win_loaded <= {(PIL_W + 1) {1'b0}};
      win_phase <= 1'b0;
      load_valid_s1 <= 1'b0;
      load_valid_s2 <= 1'b0;
      che_fir_es_en <= 1'b0;
    end else begin
      che_fir_es_en <= load_go;
      load_valid_s1 <= load_go;
      load_valid_s2 <= load_valid_s1;
      if (take_any) begin
        win_valid <= 1'b1;
        win_set   <= new_set;
        win_port  <= new_port;
        win_phase <= 1'b0;
        if (!win_reuse) begin
          win_next   <= {1'b0, new_start};
          win_loaded <= {1'b0, new_start};
        end
      end else begin
        if (win_flush) begin
          win_valid <= 1'b0;
        end
        if (load_go) begin
          win_phase <= !win_phase;
          if (win_phase) begin
            win_next <= win_next + 1'b1;
          end
        end
        if (load_valid_s2 && load_rx_s2) begin
          win_loaded <= win_loaded + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load_go) begin
      che_fir_es_set <= req_set;
      che_fir_es_addr <= load_base + {{(RFL_EST_AW - PIL_W - 1) {1'b0}}, win_next};
      load_rx_s1 <= win_phase;
      load_set_s1 <= req_set;
      load_slot_s1 <= win_next[TAP_W-1:0];
    end
    load_rx_s2   <= load_rx_s1;
    load_set_s2  <= load_set_s1;
    load_slot_s2 <= load_slot_s1;
  end

  // Store returned pilots
  wire [RFL_CPLX_W-1:0] load_data = buf_es_rdata[load_set_s2*RFL_CPLX_W+:RFL_CPLX_W];

  always @(posedge clk) begin
    if (load_valid_s2) begin
      if (load_rx_s2) begin
        win_rx1[load_slot_s2] <= load_data;
      end else begin
        win_rx0[load_slot_s2] <= load_data;
      end
    end
  end

  // Share the coefficient store
  wire [RFL_WCOEF_W-1:0] coef_rdata;
  wire coef_en = tap_fire || apb_we_r || apb_re_r;
  wire [RFL_WCOEF_AW-1:0] coef_addr = coef_busy ? apb_addr_r :
      req_coef + {{(RFL_WCOEF_AW - TAP_W) {1'b0}}, req_tap};

  rfl_ram_sp #(
      .DEPTH(RFL_WCOEF_DEPTH),
      .WIDTH(RFL_WCOEF_W),
      .AW   (RFL_WCOEF_AW)
  ) u_coef_ram (
      .clk      (clk),
      .ram_en   (coef_en),
      .ram_we   (apb_we_r),
      .ram_addr (coef_addr),
      .ram_wdata(apb_wdata_r),
      .ram_rdata(coef_rdata)
  );

  // Register port: one access per request, answered three cycles later.
  // Only the hardware reset clears it, because the register file stays
  // usable through a soft reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_we_r <= 1'b0;
      apb_re_r <= 1'b0;
      apb_rd_s1 <= 1'b0;
      che_wcoef_rvalid <= 1'b0;
    end else begin
      apb_we_r <= ctl_wcoef_we;
      apb_re_r <= ctl_wcoef_re && !ctl_wcoef_we;
      apb_rd_s1 <= apb_re_r;
      che_wcoef_rvalid <= apb_rd_s1;
    end
  end

  always @(posedge clk) begin
    if (ctl_wcoef_we || ctl_wcoef_re) begin
      apb_addr_r  <= ctl_wcoef_addr;
      apb_wdata_r <= ctl_wcoef_wdata;
    end
    if (apb_rd_s1) begin
      che_wcoef_rdata <= coef_rdata;
    end
  end

  // Stage 1: issue one tap or one square
  wire sq_fire = sq_pend;
  wire op_fire = tap_fire || sq_fire;
  wire [TAP_W-1:0] tap_slot = req_pilot[TAP_W-1:0];

  reg op_valid_s1;
  reg op_sq_s1;
  reg op_first_s1;
  reg op_last_s1;
  reg op_self_s1;
  reg op_client_s1;
  reg [SHIFT_W-1:0] op_shift0_s1;
  reg [SHIFT_W-1:0] op_shift1_s1;
  reg [GRP_W-1:0] op_group_s1;
  reg op_rbfirst_s1;
  reg [4*B_W-1:0] op_b_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
    end else if (srst) begin
      op_valid_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= op_fire;
    end
  end

  always @(posedge clk) begin
    if (op_fire) begin
      op_sq_s1 <= sq_fire;
      op_first_s1 <= (req_tap == {TAP_W{1'b0}});
      op_last_s1 <= tap_last;
      op_self_s1 <= (req_client == CL_SMOOTH) && (req_tap == req_self);
      op_client_s1 <= sq_fire ? CL_SMOOTH : req_client;
      op_shift0_s1 <= req_shift0;
      op_shift1_s1 <= req_shift1;
      op_group_s1 <= sq_fire ? sq_group : req_group;
      op_rbfirst_s1 <= sq_fire ? sq_rbfirst : req_rbfirst;
      op_b_s1 <= sq_fire ? sq_err : {win_rx1[tap_slot], win_rx0[tap_slot]};
    end
  end

  // Stage 2: register the operands
  reg op_valid_s2;
  reg op_sq_s2;
  reg op_first_s2;
  reg op_last_s2;
  reg op_client_s2;
  reg [SHIFT_W-1:0] op_shift0_s2;
  reg [SHIFT_W-1:0] op_shift1_s2;
  reg [GRP_W-1:0] op_group_s2;
  reg op_rbfirst_s2;

  wire signed [A_W-1:0] coef_tap = $signed(
      {{(A_W - RFL_WCOEF_W - 2) {coef_rdata[RFL_WCOEF_W-1]}}, coef_rdata, 2'b00}
  );
  wire signed [A_W-1:0] coef_eff = op_self_s1 ? coef_tap - UNIT_TAP : coef_tap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
    end else if (srst) begin
      op_valid_s2 <= 1'b0;
    end else begin
      op_valid_s2 <= op_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (op_valid_s1) begin
      op_sq_s2 <= op_sq_s1;
      op_first_s2 <= op_first_s1;
      op_last_s2 <= op_last_s1;
      op_client_s2 <= op_client_s1;
      op_shift0_s2 <= op_shift0_s1;
      op_shift1_s2 <= op_shift1_s1;
      op_group_s2 <= op_group_s1;
      op_rbfirst_s2 <= op_rbfirst_s1;
    end
  end

  // Stage 3: multiply
  reg op_valid_s3;
  reg op_sq_s3;
  reg op_first_s3;
  reg op_last_s3;
  reg op_client_s3;
  reg [SHIFT_W-1:0] op_shift0_s3;
  reg [SHIFT_W-1:0] op_shift1_s3;
  reg [GRP_W-1:0] op_group_s3;
  reg op_rbfirst_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s3 <= 1'b0;
    end else if (srst) begin
      op_valid_s3 <= 1'b0;
    end else begin
      op_valid_s3 <= op_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (op_valid_s2) begin
      op_sq_s3 <= op_sq_s2;
      op_first_s3 <= op_first_s2;
      op_last_s3 <= op_last_s2;
      op_client_s3 <= op_client_s2;
      op_shift0_s3 <= op_shift0_s2;
      op_shift1_s3 <= op_shift1_s2;
      op_group_s3 <= op_group_s2;
      op_rbfirst_s3 <= op_rbfirst_s2;
    end
  end

  // Stage 4: accumulate taps or add squares
  reg done_s4;
  reg sq_done_s4;
  reg client_s4;
  reg [SHIFT_W-1:0] shift0_s4;
  reg [SHIFT_W-1:0] shift1_s4;
  reg [GRP_W-1:0] group_s4;
  reg rbfirst_s4;
  reg [SQ_W-1:0] sq_rx0_s4;
  reg [SQ_W-1:0] sq_rx1_s4;
  wire [LANES*SQ_W-1:0] lane_sq_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s4 <= 1'b0;
      sq_done_s4 <= 1'b0;
    end else if (srst) begin
      done_s4 <= 1'b0;
      sq_done_s4 <= 1'b0;
    end else begin
      done_s4 <= op_valid_s3 && !op_sq_s3 && op_last_s3;
      sq_done_s4 <= op_valid_s3 && op_sq_s3;
    end
  end

  always @(posedge clk) begin
    if (op_valid_s3) begin
      client_s4  <= op_client_s3;
      group_s4   <= op_group_s3;
      rbfirst_s4 <= op_rbfirst_s3;
      shift0_s4  <= op_shift0_s3;
      shift1_s4  <= op_shift1_s3;
    end
    if (op_valid_s3 && op_sq_s3) begin
      sq_rx0_s4 <= lane_sq_s3[0*SQ_W+:SQ_W] + lane_sq_s3[1*SQ_W+:SQ_W];
      sq_rx1_s4 <= lane_sq_s3[2*SQ_W+:SQ_W] + lane_sq_s3[3*SQ_W+:SQ_W];
    end
  end

  // Stage 5: round and align. Squares take the smoothing job's shifts,
  // because an interpolation request may be in progress when they issue.
  reg done_s5;
  reg sq_done_s5;
  reg client_s5;
  reg [GRP_W-1:0] group_s5;
  reg rbfirst_s5;
  reg [SQ_W-1:0] sq_rx0_s5;
  reg [SQ_W-1:0] sq_rx1_s5;
  reg [GRP_W-1:0] sq_group_s5;
  reg sq_rbfirst_s5;

  wire [SH_W-1:0] sh_rx0 = (client_s4 == CL_INTERP) ? SH_INTERP + {1'b0, shift0_s4} : SH_RESID;
  wire [SH_W-1:0] sh_rx1 = (client_s4 == CL_INTERP) ? SH_INTERP + {1'b0, shift1_s4} : SH_RESID;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s5 <= 1'b0;
      sq_done_s5 <= 1'b0;
    end else if (srst) begin
      done_s5 <= 1'b0;
      sq_done_s5 <= 1'b0;
    end else begin
      done_s5 <= done_s4;
      sq_done_s5 <= sq_done_s4;
    end
  end

  always @(posedge clk) begin
    if (done_s4) begin
      client_s5  <= client_s4;
      group_s5   <= group_s4;
      rbfirst_s5 <= rbfirst_s4;
    end
    if (sq_done_s4) begin
      sq_rx0_s5 <= sq_rx0_s4 >> {che_sm_shift0, 1'b0};
      sq_rx1_s5 <= sq_rx1_s4 >> {che_sm_shift1, 1'b0};
      sq_group_s5 <= group_s4;
      sq_rbfirst_s5 <= rbfirst_s4;
    end
  end

  // Build four lanes: antenna 0 I and Q, antenna 1 I and Q
  wire [LANES*RFL_HVAL_W-1:0] lane_h_s6;
  wire [LANES*B_W-1:0] lane_e_s6;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      reg signed [A_W-1:0] op_a_s2;
      reg signed [B_W-1:0] op_b_s2;
      reg signed [PROD_W-1:0] prod_s3;
      reg signed [ACC_W-1:0] acc_s4;
      reg signed [RND_W-1:0] rnd_s5;
      reg [SH_W-1:0] sh_s5;

      wire [B_W-1:0] b_s1 = op_b_s1[gl*B_W+:B_W];
      wire [SH_W-1:0] sh_lane = (gl < 2) ? sh_rx0 : sh_rx1;
      wire [RND_W-1:0] half_lane = {{(RND_W - 1) {1'b0}}, 1'b1} << (sh_lane - 1'b1);
      wire signed [RND_W-1:0] val_s6 = rnd_s5 >>> sh_s5;

      always @(posedge clk) begin
        if (op_valid_s1) begin
          op_b_s2 <= b_s1;
          op_a_s2 <= op_sq_s1 ? {{(A_W - B_W) {b_s1[B_W-1]}}, b_s1} : coef_eff;
        end
        if (op_valid_s2) begin
          prod_s3 <= op_a_s2 * op_b_s2;
        end
        if (op_valid_s3 && !op_sq_s3) begin
          if (op_first_s3) begin
            acc_s4 <= {{(ACC_W - PROD_W) {prod_s3[PROD_W-1]}}, prod_s3};
          end else begin
            acc_s4 <= acc_s4 + {{(ACC_W - PROD_W) {prod_s3[PROD_W-1]}}, prod_s3};
          end
        end
        if (done_s4) begin
          rnd_s5 <= {acc_s4[ACC_W-1], acc_s4} + $signed(half_lane);
          sh_s5  <= sh_lane;
        end
      end

      // Pass the square's low bits
      assign lane_sq_s3[gl*SQ_W+:SQ_W] = prod_s3[SQ_W-1:0];
      assign lane_h_s6[gl*RFL_HVAL_W+:RFL_HVAL_W] = sat_h(val_s6);
      assign lane_e_s6[gl*B_W+:B_W] = sat_e(val_s6);
    end
  endgenerate

  // Stage 6: send results, feed residuals back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      che_fir_res_valid <= 1'b0;
      sq_pend <= 1'b0;
      che_fir_sq_valid <= 1'b0;
    end else if (srst) begin
      che_fir_res_valid <= 1'b0;
      sq_pend <= 1'b0;
      che_fir_sq_valid <= 1'b0;
    end else begin
      che_fir_res_valid <= done_s5 && (client_s5 == CL_INTERP);
      sq_pend <= done_s5 && (client_s5 == CL_SMOOTH);
      che_fir_sq_valid <= sq_done_s5;
    end
  end

  always @(posedge clk) begin
    if (done_s5) begin
      che_fir_res_h0 <= lane_h_s6[0+:2*RFL_HVAL_W];
      che_fir_res_h1 <= lane_h_s6[2*RFL_HVAL_W+:2*RFL_HVAL_W];
      sq_err <= lane_e_s6;
      sq_group <= group_s5;
      sq_rbfirst <= rbfirst_s5;
    end
    if (sq_done_s5) begin
      che_fir_sq_sum <= {1'b0, sq_rx0_s5} + {1'b0, sq_rx1_s5};
      che_fir_sq_group <= sq_group_s5;
      che_fir_sq_rbfirst <= sq_rbfirst_s5;
    end
  end

endmodule
