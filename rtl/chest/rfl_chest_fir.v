// Pilot window, coefficient store and multiplier bank

module rfl_chest_fir (
    clk,
    rst_n,
    srst,
    che_sm_req_valid,
    che_fir_sm_ready,
    che_sm_req_set,
    che_sm_req_start,
    che_sm_req_taps,
    che_sm_req_coef,
    che_sm_req_self,
    che_sm_req_mask,
    che_sm_req_group,
    che_sm_req_rbend,
    che_sm_req_class,
    che_sm_layers,
    che_sm_shift0,
    che_sm_shift1,
    che_ip_req_valid,
    che_fir_ip_ready,
    che_ip_req_set,
    che_ip_req_layers,
    che_ip_req_start,
    che_ip_req_taps,
    che_ip_req_coef,
    che_ip_req_shift0,
    che_ip_req_shift1,
    che_fir_ip_busy,
    che_fir_ip_done,
    che_flush,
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
    che_fir_res_h,
    che_fir_cov_valid,
    che_fir_cov_r00,
    che_fir_cov_r11,
    che_fir_cov_re,
    che_fir_cov_im,
    che_fir_cov_group,
    che_fir_cov_rbend,
    che_fir_cov_class
);

  `include "rfl_defs.vh"

  localparam integer PIL_W = 9;
  localparam integer TAPS_W = 4;
  localparam integer TAP_W = 3;
  localparam integer SHIFT_W = 4;
  localparam integer GRP_W = 6;
  localparam integer CLASS_W = 2;
  localparam integer WIN_N = 8;
  localparam integer WORDS = 4;
  localparam integer LANES = 8;
  localparam integer A_W = 15;
  localparam integer B_W = RFL_IQ_W;
  localparam integer PROD_W = A_W + B_W;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer RND_W = ACC_W + 1;
  localparam integer SH_W = 5;
  localparam integer E_W = B_W + 4;
  localparam integer NORM_W = 3;
  localparam integer PAIR_W = 2 * B_W + 1;
  localparam integer DIAG_W = 2 * B_W + 8;
  localparam integer CROSS_W = DIAG_W + 1;
  localparam [4:0] NORM_TOP = 5'd10;
  localparam integer ENTRY_W = WORDS * RFL_CPLX_W;

  // Estimate set layout, (rx*2 + layer)*318 + pilot, in load order
  localparam [RFL_EST_AW-1:0] BASE_RX0_L0 = 11'd0;
  localparam [RFL_EST_AW-1:0] BASE_RX1_L0 = 11'd636;
  localparam [RFL_EST_AW-1:0] BASE_RX0_L1 = 11'd318;
  localparam [RFL_EST_AW-1:0] BASE_RX1_L1 = 11'd954;

  // Result shifts: estimates keep two fraction bits, residuals four
  localparam [SH_W-1:0] SH_INTERP = 5'd10;
  localparam [SH_W-1:0] SH_RESID = 5'd8;
  localparam signed [A_W-1:0] UNIT_TAP = 15'sd4096;

  localparam CL_SMOOTH = 1'b0;
  localparam CL_INTERP = 1'b1;

  input wire clk;
  input wire rst_n;
  input wire srst;
  input wire che_sm_req_valid;
  output wire che_fir_sm_ready;
  input wire che_sm_req_set;
  input wire [PIL_W-1:0] che_sm_req_start;
  input wire [TAPS_W-1:0] che_sm_req_taps;
  input wire [RFL_WCOEF_AW-1:0] che_sm_req_coef;
  input wire [TAP_W-1:0] che_sm_req_self;
  input wire [1:0] che_sm_req_mask;
  input wire [GRP_W-1:0] che_sm_req_group;
  input wire che_sm_req_rbend;
  input wire [CLASS_W-1:0] che_sm_req_class;
  input wire che_sm_layers;
  input wire [SHIFT_W-1:0] che_sm_shift0;
  input wire [SHIFT_W-1:0] che_sm_shift1;
  input wire che_ip_req_valid;
  output wire che_fir_ip_ready;
  input wire che_ip_req_set;
  input wire che_ip_req_layers;
  input wire [PIL_W-1:0] che_ip_req_start;
  input wire [TAPS_W-1:0] che_ip_req_taps;
  input wire [RFL_WCOEF_AW-1:0] che_ip_req_coef;
  input wire [SHIFT_W-1:0] che_ip_req_shift0;
  input wire [SHIFT_W-1:0] che_ip_req_shift1;
  output wire che_fir_ip_busy;
  output wire che_fir_ip_done;
  input wire [RFL_NESET-1:0] che_flush;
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
  output reg [4*2*RFL_HVAL_W-1:0] che_fir_res_h;
  output reg che_fir_cov_valid;
  output reg [DIAG_W-1:0] che_fir_cov_r00;
  output reg [DIAG_W-1:0] che_fir_cov_r11;
  output reg [CROSS_W-1:0] che_fir_cov_re;
  output reg [CROSS_W-1:0] che_fir_cov_im;
  output reg [GRP_W-1:0] che_fir_cov_group;
  output reg che_fir_cov_rbend;
  output reg [CLASS_W-1:0] che_fir_cov_class;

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

  function [E_W-1:0] sat_e;
    input signed [RND_W-1:0] value;
    begin
      if (value > $signed({{(RND_W - E_W + 1) {1'b0}}, {(E_W - 1) {1'b1}}})) begin
        sat_e = {1'b0, {(E_W - 1) {1'b1}}};
      end else if (value < $signed({{(RND_W - E_W + 1) {1'b1}}, {(E_W - 1) {1'b0}}})) begin
        sat_e = {1'b1, {(E_W - 1) {1'b0}}};
      end else begin
        sat_e = value[E_W-1:0];
      end
    end
  endfunction

  // Find the leading one of a 16-bit magnitude
  function [4:0] msb16;
    input [E_W-1:0] value;
    integer i;
    begin
      msb16 = 5'd0;
      for (i = 0; i < E_W; i = i + 1) begin
        if (value[i]) begin
          msb16 = i[4:0];
        end
      end
    end
  endfunction

  // Hold the request in progress
  reg req_active;
  reg req_client;
  reg req_set;
  reg req_four;
  reg [PIL_W-1:0] req_start;
  reg [PIL_W:0] req_stop;
  reg [TAPS_W-1:0] req_taps;
  reg [RFL_WCOEF_AW-1:0] req_coef;
  reg [TAP_W-1:0] req_self;
  reg [1:0] req_mask;
  reg [GRP_W-1:0] req_group;
  reg req_rbend;
  reg [CLASS_W-1:0] req_class;
  reg [SHIFT_W-1:0] req_shift0;
  reg [SHIFT_W-1:0] req_shift1;
  reg [TAP_W-1:0] req_tap;
  reg [PIL_W:0] req_pilot;

  // Pilot window, pilot j in entry j mod 8, four words per entry in the
  // order rx0 layer 0, rx1 layer 0, rx0 layer 1, rx1 layer 1
  reg win_valid;
  reg win_set;
  reg win_four;
  reg [PIL_W:0] win_next;
  reg [PIL_W:0] win_loaded;
  reg [1:0] win_word;
  reg [RFL_CPLX_W-1:0] win_w0[0:WIN_N-1];
  reg [RFL_CPLX_W-1:0] win_w1[0:WIN_N-1];
  reg [RFL_CPLX_W-1:0] win_w2[0:WIN_N-1];
  reg [RFL_CPLX_W-1:0] win_w3[0:WIN_N-1];
  reg load_valid_s1;
  reg load_set_s1;
  reg load_last_s1;
  reg [1:0] load_word_s1;
  reg [TAP_W-1:0] load_slot_s1;
  reg load_valid_s2;
  reg load_set_s2;
  reg load_last_s2;
  reg [1:0] load_word_s2;
  reg [TAP_W-1:0] load_slot_s2;

  // Register the coefficient port
  reg apb_we_r;
  reg apb_re_r;
  reg apb_rd_s1;
  reg [RFL_WCOEF_AW-1:0] apb_addr_r;
  reg [RFL_WCOEF_W-1:0] apb_wdata_r;

  // Hold the residuals of a smoothing request for its covariance
  reg [1:0] cov_left;
  reg [LANES*E_W-1:0] cov_err;
  reg [GRP_W-1:0] cov_group;
  reg cov_rbend;
  reg [CLASS_W-1:0] cov_class;

  // Decide the issue
  wire coef_busy = apb_we_r || apb_re_r;
  wire cov_fire = (cov_left != 2'b00);
  wire cov_layer = !cov_left[0];
  wire cov_final = (cov_left != 2'b11);
  wire tap_ready = req_active && (req_pilot < win_loaded);
  wire tap_fire = tap_ready && !cov_fire && !coef_busy;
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
  wire new_four = take_sm ? che_sm_layers : che_ip_req_layers;
  wire [PIL_W-1:0] new_start = take_sm ? che_sm_req_start : che_ip_req_start;
  wire [TAPS_W-1:0] new_taps = take_sm ? che_sm_req_taps : che_ip_req_taps;

  // Keep loaded pilots for a later window, unless the set was released or
  // given to a new DMRS job since they were read
  wire win_flush = che_flush[win_set];
  wire win_reuse = win_valid && !win_flush && (win_set == new_set) && (win_four == new_four) &&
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
      req_four <= new_four;
      req_start <= new_start;
      req_stop <= {1'b0, new_start} + {{(PIL_W - TAPS_W + 1) {1'b0}}, new_taps};
      req_taps <= new_taps;
      req_pilot <= {1'b0, new_start};
      req_coef <= take_sm ? che_sm_req_coef : che_ip_req_coef;
      req_self <= che_sm_req_self;
      req_mask <= che_sm_req_mask;
      req_group <= che_sm_req_group;
      req_rbend <= che_sm_req_rbend;
      req_class <= che_sm_req_class;
      req_shift0 <= take_sm ? che_sm_shift0 : che_ip_req_shift0;
      req_shift1 <= take_sm ? che_sm_shift1 : che_ip_req_shift1;
    end else if (tap_fire) begin
      req_pilot <= req_pilot + 1'b1;
    end
  end

  // Load the window, two or four reads per pilot
  wire load_go = req_active && (win_next < req_stop);
  wire load_last = (win_word == (req_four ? 2'd3 : 2'd1));
  reg [RFL_EST_AW-1:0] load_base;

  always @(*) begin
    case (win_word)
      2'd0:    load_base = BASE_RX0_L0;
      2'd1:    load_base = BASE_RX1_L0;
      2'd2:    load_base = BASE_RX0_L1;
      default: load_base = BASE_RX1_L1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_set <= 1'b0;
      win_four <= 1'b0;
      win_next <= {(PIL_W + 1) {1'b0}};
      win_loaded <= {(PIL_W + 1) {1'b0}};
      win_word <= 2'd0;
      load_valid_s1 <= 1'b0;
      load_valid_s2 <= 1'b0;
      che_fir_es_en <= 1'b0;
    end else if (srst) begin
      win_valid <= 1'b0;
      win_set <= 1'b0;
      win_four <= 1'b0;
      win_next <= {(PIL_W + 1) {1'b0}};
      win_loaded <= {(PIL_W + 1) {1'b0}};
      win_word <= 2'd0;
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
        win_four  <= new_four;
        win_word  <= 2'd0;
        if (!win_reuse) begin
          win_next   <= {1'b0, new_start};
          win_loaded <= {1'b0, new_start};
        end
      end else begin
        if (win_flush) begin
          win_valid <= 1'b0;
        end
        if (load_go) begin
          win_word <= load_last ? 2'd0 : win_word + 1'b1;
          if (load_last) begin
            win_next <= win_next + 1'b1;
          end
        end
        if (load_valid_s2 && load_last_s2) begin
          win_loaded <= win_loaded + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load_go) begin
      che_fir_es_set <= req_set;
      che_fir_es_addr <= load_base + {{(RFL_EST_AW - PIL_W - 1) {1'b0}}, win_next};
      load_set_s1 <= req_set;
      load_last_s1 <= load_last;
      load_word_s1 <= win_word;
      load_slot_s1 <= win_next[TAP_W-1:0];
    end
    load_set_s2  <= load_set_s1;
    load_last_s2 <= load_last_s1;
    load_word_s2 <= load_word_s1;
    load_slot_s2 <= load_slot_s1;
  end

  // Store returned pilots
  wire [RFL_CPLX_W-1:0] load_data = buf_es_rdata[load_set_s2*RFL_CPLX_W+:RFL_CPLX_W];

  always @(posedge clk) begin
    if (load_valid_s2) begin
      case (load_word_s2)
        2'd0:    win_w0[load_slot_s2] <= load_data;
        2'd1:    win_w1[load_slot_s2] <= load_data;
        2'd2:    win_w2[load_slot_s2] <= load_data;
        default: win_w3[load_slot_s2] <= load_data;
      endcase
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

  // Stage 1: issue one tap or one covariance product set. A covariance
  // operation carries the four residuals a, b, c, d of one layer (rx 0 I
  // and Q, rx 1 I and Q) in lanes 0 to 3.
  wire op_fire = tap_fire || cov_fire;
  wire [TAP_W-1:0] tap_slot = req_pilot[TAP_W-1:0];
  wire [ENTRY_W-1:0] tap_entry = {
    win_w3[tap_slot], win_w2[tap_slot], win_w1[tap_slot], win_w0[tap_slot]
  };
  wire [4*E_W-1:0] cov_abcd = cov_layer ? cov_err[4*E_W+:4*E_W] : cov_err[0+:4*E_W];

  // Cut a covariance operation's residuals to the 12-bit operands with one
  // shift, so that small residuals keep their fraction bits
  reg [E_W-1:0] cov_mag;
  integer mag_part;

  always @(*) begin
    cov_mag = {E_W{1'b0}};
    for (mag_part = 0; mag_part < 4; mag_part = mag_part + 1) begin
      cov_mag = cov_mag | (cov_abcd[mag_part*E_W+:E_W] ^ {E_W{cov_abcd[mag_part*E_W+E_W-1]}});
    end
  end

  wire [4:0] cov_msb = msb16(cov_mag);
  // A saturated residual has its leading one at bit 14, so the shift stays
  // below 5
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] cov_norm_wide = (cov_msb > NORM_TOP) ? cov_msb - NORM_TOP : 5'd0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NORM_W-1:0] cov_norm = cov_norm_wide[NORM_W-1:0];

  reg op_valid_s1;
  reg op_cov_s1;
  reg op_first_s1;
  reg op_last_s1;
  reg op_self_s1;
  reg op_client_s1;
  reg op_final_s1;
  reg [1:0] op_mask_s1;
  reg [SHIFT_W-1:0] op_shift0_s1;
  reg [SHIFT_W-1:0] op_shift1_s1;
  reg [GRP_W-1:0] op_group_s1;
  reg op_rbend_s1;
  reg [NORM_W-1:0] op_norm_s1;
  reg [CLASS_W-1:0] op_class_s1;
  reg [LANES*B_W-1:0] op_b_s1;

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
      op_cov_s1 <= cov_fire;
      op_first_s1 <= (req_tap == {TAP_W{1'b0}});
      op_last_s1 <= tap_last;
      op_self_s1 <= (req_client == CL_SMOOTH) && (req_tap == req_self);
      op_client_s1 <= cov_fire ? CL_SMOOTH : req_client;
      op_final_s1 <= !cov_fire || cov_final;
      op_mask_s1 <= req_mask;
      op_shift0_s1 <= req_shift0;
      op_shift1_s1 <= req_shift1;
      op_group_s1 <= cov_fire ? cov_group : req_group;
      op_rbend_s1 <= cov_fire ? cov_rbend : req_rbend;
      op_norm_s1 <= cov_norm;
      op_class_s1 <= cov_fire ? cov_class : req_class;
      op_b_s1 <= cov_fire ? {{(LANES * B_W - 4 * E_W) {1'b0}}, cov_abcd} : tap_entry;
    end
  end

  // Stage 2: register the operands
  reg op_valid_s2;
  reg op_cov_s2;
  reg op_first_s2;
  reg op_last_s2;
  reg op_client_s2;
  reg op_final_s2;
  reg [1:0] op_mask_s2;
  reg [SHIFT_W-1:0] op_shift0_s2;
  reg [SHIFT_W-1:0] op_shift1_s2;
  reg [GRP_W-1:0] op_group_s2;
  reg op_rbend_s2;
  reg [CLASS_W-1:0] op_class_s2;
  reg [NORM_W-1:0] op_norm_s2;

  wire signed [A_W-1:0] coef_tap = $signed(
      {{(A_W - RFL_WCOEF_W - 2) {coef_rdata[RFL_WCOEF_W-1]}}, coef_rdata, 2'b00}
  );
  wire signed [A_W-1:0] coef_eff = op_self_s1 ? coef_tap - UNIT_TAP : coef_tap;

  // Covariance products a*a, b*b, c*c, d*d, a*c, b*d, b*c, a*d
  // The shift leaves each residual within the operand's width
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [E_W-1:0] cut_a = $signed(op_b_s1[0*E_W+:E_W]) >>> op_norm_s1;
  wire signed [E_W-1:0] cut_b = $signed(op_b_s1[1*E_W+:E_W]) >>> op_norm_s1;
  wire signed [E_W-1:0] cut_c = $signed(op_b_s1[2*E_W+:E_W]) >>> op_norm_s1;
  wire signed [E_W-1:0] cut_d = $signed(op_b_s1[3*E_W+:E_W]) >>> op_norm_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [B_W-1:0] err_a = cut_a[B_W-1:0];
  wire [B_W-1:0] err_b = cut_b[B_W-1:0];
  wire [B_W-1:0] err_c = cut_c[B_W-1:0];
  wire [B_W-1:0] err_d = cut_d[B_W-1:0];
  wire [LANES*B_W-1:0] cov_a_s1 = {err_a, err_b, err_b, err_a, err_d, err_c, err_b, err_a};
  wire [LANES*B_W-1:0] cov_b_s1 = {err_d, err_c, err_d, err_c, err_d, err_c, err_b, err_a};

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
      op_cov_s2 <= op_cov_s1;
      op_first_s2 <= op_first_s1;
      op_last_s2 <= op_last_s1;
      op_client_s2 <= op_client_s1;
      op_final_s2 <= op_final_s1;
      op_mask_s2 <= op_mask_s1;
      op_shift0_s2 <= op_shift0_s1;
      op_shift1_s2 <= op_shift1_s1;
      op_group_s2 <= op_group_s1;
      op_rbend_s2 <= op_rbend_s1;
      op_class_s2 <= op_class_s1;
      op_norm_s2 <= op_norm_s1;
    end
  end

  // Stage 3: multiply
  reg op_valid_s3;
  reg op_cov_s3;
  reg op_first_s3;
  reg op_last_s3;
  reg op_client_s3;
  reg op_final_s3;
  reg [1:0] op_mask_s3;
  reg [SHIFT_W-1:0] op_shift0_s3;
  reg [SHIFT_W-1:0] op_shift1_s3;
  reg [GRP_W-1:0] op_group_s3;
  reg op_rbend_s3;
  reg [CLASS_W-1:0] op_class_s3;
  reg [NORM_W-1:0] op_norm_s3;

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
      op_cov_s3 <= op_cov_s2;
      op_first_s3 <= op_first_s2;
      op_last_s3 <= op_last_s2;
      op_client_s3 <= op_client_s2;
      op_final_s3 <= op_final_s2;
      op_mask_s3 <= op_mask_s2;
      op_shift0_s3 <= op_shift0_s2;
      op_shift1_s3 <= op_shift1_s2;
      op_group_s3 <= op_group_s2;
      op_rbend_s3 <= op_rbend_s2;
      op_class_s3 <= op_class_s2;
      op_norm_s3 <= op_norm_s2;
    end
  end

  // Stage 4: accumulate taps, or sum and align the covariance products
  reg done_s4;
  reg client_s4;
  reg [1:0] mask_s4;
  reg [SHIFT_W-1:0] shift0_s4;
  reg [SHIFT_W-1:0] shift1_s4;
  reg [GRP_W-1:0] group_s4;
  reg rbend_s4;
  reg [CLASS_W-1:0] class_s4;
  wire [LANES*PAIR_W-1:0] lane_pair_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s4 <= 1'b0;
    end else if (srst) begin
      done_s4 <= 1'b0;
    end else begin
      done_s4 <= op_valid_s3 && !op_cov_s3 && op_last_s3;
    end
  end

  wire signed [PAIR_W-1:0] pr0 = lane_pair_s3[0*PAIR_W+:PAIR_W];
  wire signed [PAIR_W-1:0] pr1 = lane_pair_s3[1*PAIR_W+:PAIR_W];
  wire signed [PAIR_W-1:0] pr2 = lane_pair_s3[2*PAIR_W+:PAIR_W];
  wire signed [PAIR_W-1:0] pr3 = lane_pair_s3[3*PAIR_W+:PAIR_W];
  wire signed [PAIR_W-1:0] pr4 = lane_pair_s3[4*PAIR_W+:PAIR_W];
  wire signed [PAIR_W-1:0] pr5 = lane_pair_s3[5*PAIR_W+:PAIR_W];
  wire signed [PAIR_W-1:0] pr6 = lane_pair_s3[6*PAIR_W+:PAIR_W];
  wire signed [PAIR_W-1:0] pr7 = lane_pair_s3[7*PAIR_W+:PAIR_W];
  // Squares are never negative and their sum fits the unsigned width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIR_W-1:0] sum00 = pr0 + pr1;
  wire [PAIR_W-1:0] sum11 = pr2 + pr3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PAIR_W-1:0] sum_re = pr4 + pr5;
  wire signed [PAIR_W-1:0] sum_im = pr6 - pr7;

  // Undo the operand cut and keep eight fraction bits of a pilot LSB
  // squared, then align to the larger exponent. Covariance terms take the
  // smoothing job's shifts, because an interpolation request may be in
  // progress when they issue.
  wire [DIAG_W-1:0] r00_up = {{(DIAG_W - PAIR_W + 1) {1'b0}}, sum00[PAIR_W-2:0]} << {op_norm_s3, 1'b0};
  wire [DIAG_W-1:0] r11_up = {{(DIAG_W - PAIR_W + 1) {1'b0}}, sum11[PAIR_W-2:0]} << {op_norm_s3, 1'b0};
  wire signed [CROSS_W-1:0] re_up = $signed(
      {{(CROSS_W - PAIR_W) {sum_re[PAIR_W-1]}}, sum_re}
  ) <<< {op_norm_s3, 1'b0};
  wire signed [CROSS_W-1:0] im_up = $signed(
      {{(CROSS_W - PAIR_W) {sum_im[PAIR_W-1]}}, sum_im}
  ) <<< {op_norm_s3, 1'b0};
  wire cov_done_s3 = op_valid_s3 && op_cov_s3;

  always @(posedge clk) begin
    if (op_valid_s3) begin
      client_s4 <= op_client_s3;
      mask_s4   <= op_mask_s3;
      group_s4  <= op_group_s3;
      rbend_s4  <= op_rbend_s3 && op_final_s3;
      class_s4  <= op_class_s3;
      shift0_s4 <= op_shift0_s3;
      shift1_s4 <= op_shift1_s3;
    end
  end

  // Stage 5: shift, saturate and send

  // Result shift of each antenna, for the rounding half at the first tap
  // and for the final shift
  wire [SH_W-1:0] sh_rx0_s3 = (op_client_s3 == CL_INTERP) ? SH_INTERP + {1'b0, op_shift0_s3} :
      SH_RESID;
  wire [SH_W-1:0] sh_rx1_s3 = (op_client_s3 == CL_INTERP) ? SH_INTERP + {1'b0, op_shift1_s3} :
      SH_RESID;
  wire [SH_W-1:0] sh_rx0 = (client_s4 == CL_INTERP) ? SH_INTERP + {1'b0, shift0_s4} : SH_RESID;
  wire [SH_W-1:0] sh_rx1 = (client_s4 == CL_INTERP) ? SH_INTERP + {1'b0, shift1_s4} : SH_RESID;
  wire [SH_W-1:0] sh_cross = {1'b0, che_sm_shift0} + {1'b0, che_sm_shift1};

  // Lanes: layer*4 + rx*2 + (0 for I, 1 for Q)
  wire [LANES*RFL_HVAL_W-1:0] lane_h_s4;
  wire [LANES*E_W-1:0] lane_e_s4;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      reg signed [A_W-1:0] op_a_s2;
      reg signed [B_W-1:0] op_b_s2;
      reg signed [PROD_W-1:0] prod_s3;
      reg signed [RND_W-1:0] acc_s4;

      wire [B_W-1:0] tap_b_s1 = op_b_s1[gl*B_W+:B_W];
      wire [B_W-1:0] cov_a_lane = cov_a_s1[gl*B_W+:B_W];
      wire [B_W-1:0] cov_b_lane = cov_b_s1[gl*B_W+:B_W];
      wire [SH_W-1:0] sh_first = ((gl / 2) % 2 == 0) ? sh_rx0_s3 : sh_rx1_s3;
      wire [SH_W-1:0] sh_lane = ((gl / 2) % 2 == 0) ? sh_rx0 : sh_rx1;
      wire [RND_W-1:0] half_lane = {{(RND_W - 1) {1'b0}}, 1'b1} << (sh_first - 1'b1);
      wire signed [RND_W-1:0] prod_wide = {{(RND_W - PROD_W) {prod_s3[PROD_W-1]}}, prod_s3};
      wire signed [RND_W-1:0] val_s4 = acc_s4 >>> sh_lane;

      always @(posedge clk) begin
        if (op_valid_s1) begin
          if (op_cov_s1) begin
            op_b_s2 <= cov_b_lane;
            op_a_s2 <= {{(A_W - B_W) {cov_a_lane[B_W-1]}}, cov_a_lane};
          end else begin
            op_b_s2 <= tap_b_s1;
            op_a_s2 <= coef_eff;
          end
        end
        if (op_valid_s2) begin
          prod_s3 <= op_a_s2 * op_b_s2;
        end
        // Start the sum at the rounding half of the result shift
        if (op_valid_s3 && !op_cov_s3) begin
          if (op_first_s3) begin
            acc_s4 <= prod_wide + $signed(half_lane);
          end else begin
            acc_s4 <= acc_s4 + prod_wide;
          end
        end
      end

      // Pass the product of two residuals, which fits below the lane width
      assign lane_pair_s3[gl*PAIR_W+:PAIR_W] = prod_s3[PAIR_W-1:0];
      assign lane_h_s4[gl*RFL_HVAL_W+:RFL_HVAL_W] = sat_h(val_s4);
      assign lane_e_s4[gl*E_W+:E_W] = sat_e(val_s4);
    end
  endgenerate

  // Send results, feed residuals back
  wire sm_done_s4 = done_s4 && (client_s4 == CL_SMOOTH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      che_fir_res_valid <= 1'b0;
      cov_left <= 2'b00;
      che_fir_cov_valid <= 1'b0;
    end else if (srst) begin
      che_fir_res_valid <= 1'b0;
      cov_left <= 2'b00;
      che_fir_cov_valid <= 1'b0;
    end else begin
      che_fir_res_valid <= done_s4 && (client_s4 == CL_INTERP);
      if (sm_done_s4) begin
        cov_left <= mask_s4;
      end else if (cov_fire) begin
        cov_left <= cov_left[0] ? {cov_left[1], 1'b0} : 2'b00;
      end
      che_fir_cov_valid <= cov_done_s3;
    end
  end

  always @(posedge clk) begin
    if (done_s4) begin
      che_fir_res_h <= lane_h_s4;
    end
    if (sm_done_s4) begin
      cov_err   <= lane_e_s4;
      cov_group <= group_s4;
      cov_rbend <= rbend_s4;
      cov_class <= class_s4;
    end
    if (cov_done_s3) begin
      che_fir_cov_r00 <= r00_up >> {che_sm_shift0, 1'b0};
      che_fir_cov_r11 <= r11_up >> {che_sm_shift1, 1'b0};
      che_fir_cov_re <= re_up >>> sh_cross;
      che_fir_cov_im <= im_up >>> sh_cross;
      che_fir_cov_group <= op_group_s3;
      che_fir_cov_rbend <= op_rbend_s3 && op_final_s3;
      che_fir_cov_class <= op_class_s3;
    end
  end

endmodule
