// Control reference model

package control_model_pkg;

  `include "rfl_defs.vh"
  `include "rfl_regs.vh"

  typedef bit [RFL_D_W-1:0] desc_t;

  // Register access types
  typedef enum int {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_W,
    ACC_WRO,
    ACC_W1C,
    ACC_RW1S,
    ACC_COEF
  } access_t;

  // Inputs of one cycle
  typedef struct {
    bit        rst_n;
    bit        psel;
    bit        penable;
    bit        pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [3:0]  pstrb;
    bit        coef_rvalid;
    bit [11:0] coef_rdata;
    bit [31:0] ing_time;
    bit        ing_overrun;
    bit [31:0] ing_drops;
    bit [31:0] ing_dc_est0;
    bit [31:0] ing_dc_est1;
    bit [31:0] ing_pwr0;
    bit [31:0] ing_pwr1;
    bit [15:0] ing_clip0;
    bit [15:0] ing_clip1;
    bit        ing_pwr_ready;
    bit        slot_start;
    bit [9:0]  frame;
    bit [4:0]  slot;
    bit [3:0]  sym;
    bit        sym_end;
    bit [3:0]  end_sym;
    bit [31:0] slot_time;
    bit        grid_run;
    bit        grid_armed;
    bit        grid_started;
    bit        commit_take;
    bit        carrier_take;
    bit [3:0]  slip_pending;
    bit        fft_drop;
    bit        fft_drop_ctx;
    bit        eq_done;
    bit        eq_ctx;
    bit        eq_aborted;
    bit [15:0] eq_beats;
    bit        eq_idle;
    bit [31:0] trk_freq;
    bit [31:0] trk_drift;
    bit [31:0] trk_time;
    bit [31:0] trk_tdrift;
    bit        trk_hold;
    bit        trk_lost;
    bit        trk_unlock;
    bit        trk_locked;
    bit [15:0] trk_slips;
    bit        trk_lost_ev;
    bit        trk_unlock_ev;
    bit [3:0]  peak_valid;
    bit [127:0] peak_time;
    bit [7:0]  peak_nid2;
    bit [127:0] peak_ffo;
    bit [127:0] res_ffo;
    bit [63:0] peak_metric;
    bit [3:0]  res_detected;
    bit [39:0] res_nid;
    bit [11:0] res_index;
    bit [3:0]  res_half;
    bit [127:0] res_hf_time;
    bit [127:0] res_rsrp;
    bit [63:0] res_sinr;
    bit        search_done;
    bit [4:0]  meas_valid;
    bit [159:0] meas_time;
    bit [159:0] meas_rsrp;
    bit [79:0] meas_sinr;
    bit [79:0] meas_count;
    bit [4:0]  meas_skipped;
    bit        meas_post;
    bit        ssb_skipped;
    bit        pbch_drop;
    bit        pbch_none;
    bit        pbch_none_ctx;
    bit        cs_final_done;
    bit        cs_final_ctx;
    bit [1:0]  cs_final_kind;
    bit        cs_idle;
    bit        pdc_none;
    bit        pdc_none_ctx;
    bit [31:0] pdc_beats;
  } ctl_in_t;

  // Expected outputs of one cycle
  typedef struct {
    bit        pready;
    bit        done;
    bit [31:0] prdata;
    bit        pslverr;
    bit        irq;
    bit        srst;
    bit [3:0]  dc_shift;
    bit        dc_freeze;
    bit [2:0]  gain;
    bit [4:0]  pwr_log2;
    bit [31:0] nco;
    bit        grid_start;
    bit [31:0] grid_time;
    bit [9:0]  grid_frame;
    bit [4:0]  grid_slot;
    bit        act_mu;
    bit [6:0]  act_win;
    bit [31:0] act_cphase;
    bit [127:0] nbias;
    bit        commit_req;
    bit [6:0]  prog_win;
    bit        carrier_req;
    bit        prog_mu;
    bit        slip_req;
    bit        slip_late;
    bit        slot_job;
    bit        slot_ctx;
    bit [13:0] slot_need;
    desc_t     ctx_desc[2];
    bit [1:0]  ctx_valid;
    bit [1:0]  ctx_abort;
    bit        job_start;
    bit        job_ctx;
    bit        attach;
    bit        attach_ctx;
    bit        expire;
    bit        expire_ctx;
    bit        wcoef_we;
    bit        wcoef_re;
    bit [9:0]  wcoef_addr;
    bit [11:0] wcoef_wdata;
    bit        trk_freq_en;
    bit        trk_time_en;
    bit        trk_phase_en;
    bit [3:0]  trk_kf_p;
    bit [3:0]  trk_kf_i;
    bit [3:0]  trk_kt_p;
    bit [3:0]  trk_kt_i;
    bit [3:0]  trk_kf_l;
    bit [3:0]  trk_lock_th;
    bit [15:0] trk_hold;
    bit [15:0] trk_tlimit;
    bit        ssb_mu;
    bit [1:0]  ssb_case;
    bit        ssb_l8;
    bit [15:0] ssb_shift;
    bit        search_start;
    bit [23:0] search_len;
    bit [15:0] search_thresh;
    bit [7:0]  search_spacing;
    bit [15:0] search_det;
    bit        serv_en;
    bit [9:0]  serv_nid;
    bit [2:0]  serv_index;
    bit        serv_hf;
    bit [2:0]  serv_period;
    bit [3:0]  ssb_share;
    bit [3:0]  nbr_en;
    bit [39:0] nbr_nid;
    bit [63:0] nbr_offset;
  } ctl_out_t;

  // Status entry
  typedef struct packed {
    bit [15:0] cs_beats;
    bit [15:0] beats;
    bit [3:0]  code;
    bit [7:0]  tag;
  } entry_t;

  localparam int SLOT_IDLE = 0;
  localparam int SLOT_EVAL = 1;
  localparam int SLOT_ACT = 2;
  localparam int COEF_IDLE = 0;
  localparam int COEF_WAIT = 1;
  localparam int COEF_DONE = 2;
  localparam int FIFO_DEPTH = 4;
  localparam int SRST_MIN = 8;

  class control_model;

    // Register table
    access_t   acc[bit [11:0]];
    bit [31:0] fmask[bit [11:0]];
    bit [31:0] rstval[bit [11:0]];

    // Registers
    bit [31:0] regs[bit [11:0]];
    bit [31:0] act_carrier;
    bit [31:0] act_window;
    bit [31:0] act_cphase;
    bit [17:0] events;
    bit        search_run;
    bit        search_start_p;
    bit        srst;
    int        srst_cycles;
    bit        commit_req;
    bit        carrier_req;
    bit        grid_start_p;
    bit        slip_req_p;
    bit        slip_late;
    bit        we_p;
    bit        re_p;
    bit [9:0]  wc_addr_out;
    bit [11:0] wc_wdata_out;
    bit [11:0] coef_mem[768];
    int        coef_state;
    bit [31:0] coef_expect;
    bit        apb_captured;
    bit        captured_coef_read;
    bit        pready_q;

    // Jobs
    desc_t     fifo[$];
    bit        ctx_valid[2];
    bit        ctx_abort[2];
    bit        ctx_abort_end[2];
    bit        data_fin[2];
    bit        pbch_fin[2];
    bit        pdcch_fin[2];
    entry_t    fin_entry[2];
    desc_t     ctx_desc[2];
    bit        slot_job;
    bit        slot_ctx;
    int        bnd_phase;
    bit [9:0]  bnd_frame;
    bit [4:0]  bnd_slot;
    int        bnd_avail;
    bit        job_start_p;
    bit        job_ctx_p;
    bit        attach_p;
    bit        attach_ctx_p;
    bit        expire_p;
    bit        expire_ctx_p;

    // Status
    bit        hold_valid[3];
    entry_t    hold_entry[3];
    entry_t    sfifo[$];

    // Statistics
    int        n_start;
    int        n_attach;
    int        n_expire;
    int        n_late;
    int        n_no_ctx;
    int        n_abort_post;
    int        n_done_post;
    int        n_lost;
    int        n_posted;
    int        n_push;
    int        n_push_err;
    int        n_attach_err;
    int        n_srst;
    int        n_commit_take;
    int        n_carrier_take;
    int        n_coef_read;
    int        n_pbch_wait;
    int        n_pbch_first;
    int        n_pdcch_wait;
    int        n_pdcch_late_abort;
    int        n_kept_slot;
    int        n_kept_deadline;
    int        n_searches;

    function new();
      define_table();
      reset();
    endfunction

    function void add(bit [11:0] a, access_t t, bit [31:0] m, bit [31:0] r);
      acc[a] = t;
      fmask[a] = m;
      rstval[a] = r;
    endfunction

    // Register map as the specification lists it
    function void define_table();
      bit [31:0] pd_masks[10] = '{
          32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_03FF, 32'h3FFF_3FFF,
          32'h1F31_3773, 32'h0000_FFFF, 32'h0000_0777, 32'h3FFF_7F7F, 32'h3FFF_7F7F};
      add(12'h000, ACC_RO, 0, 32'h52464C31);
      add(12'h004, ACC_RW1S, 32'h7, 0);
      add(12'h008, ACC_RO, 0, 0);
      add(12'h00C, ACC_W1C, 32'h3_FFFF, 0);
      add(12'h010, ACC_RW, 32'h3_FFFF, 0);
      add(12'h014, ACC_RO, 0, 0);
      add(12'h018, ACC_RO, 0, 0);
      add(12'h01C, ACC_RO, 0, 0);
      add(12'h020, ACC_RO, 0, 0);
      add(12'h040, ACC_RW, 32'h0FFF_7F01, 32'h0000_6A00);
      add(12'h044, ACC_RW, 32'h7F, 32'h10);
      add(12'h048, ACC_RW, 32'hFFFF_FFFF, 0);
      add(12'h050, ACC_RW, 32'hFFFF_FFFF, 0);
      add(12'h054, ACC_RW, 32'h03FF_001F, 0);
      add(12'h058, ACC_WRO, 32'h3, 0);
      add(12'h060, ACC_RO, 0, 32'h0000_6A00);
      add(12'h064, ACC_RO, 0, 32'h10);
      add(12'h068, ACC_RO, 0, 0);
      add(12'h080, ACC_RW, 32'h001F_071F, 32'h000C_040A);
      add(12'h084, ACC_RW, 32'hFFFF_FFFF, 0);
      add(12'h088, ACC_RO, 0, 0);
      add(12'h08C, ACC_RO, 0, 0);
      add(12'h090, ACC_RO, 0, 0);
      add(12'h094, ACC_RO, 0, 0);
      add(12'h098, ACC_RO, 0, 0);
      add(12'h0A0, ACC_RW, 32'h3FF, 0);
      add(12'h0A4, ACC_COEF, 32'hFFF, 0);
      add(12'h0C0, ACC_W, 0, 0);
      add(12'h0C4, ACC_W, 32'hFF, 0);
      add(12'h0C8, ACC_RO, 0, 0);
      add(12'h0CC, ACC_RO, 0, 0);
      add(12'h0D0, ACC_W, 0, 0);
      add(12'h100, ACC_RW, 32'h03FF_1FFF, 0);
      add(12'h104, ACC_RW, 32'h1F, 0);
      add(12'h108, ACC_RW, 32'h3FFF_7F7F, 0);
      add(12'h10C, ACC_RW, 32'h3FFF_7F7F, 0);
      add(12'h110, ACC_RW, 32'h3FFF_7F7F, 0);
      add(12'h114, ACC_RW, 32'h0013_FFFF, 0);
      add(12'h118, ACC_RW, 32'h0013_FFFF, 0);
      for (int i = 0; i < 10; i++) begin
        add(12'h120 + 12'(4 * i), ACC_RW, pd_masks[i], 0);
        add(12'h160 + 12'(4 * i), ACC_RW, pd_masks[i], 0);
      end
      for (int i = 0; i < 8; i++) add(12'h1C0 + 12'(4 * i), ACC_RW, 32'hFFFF, 32'h1000);
      add(12'h200, ACC_RW, 32'hFFFF_000F, 0);
      add(12'h204, ACC_RW1S, 32'h1, 0);
      add(12'h208, ACC_RW, 32'h00FF_FFFF, 61440);
      add(12'h20C, ACC_RW, 32'h00FF_FFFF, 32'h0010_1800);
      add(12'h210, ACC_RW, 32'h0000_FFFF, 32'h4000);
      add(12'h214, ACC_RW, 32'h807F_03FF, 0);
      add(12'h218, ACC_RW, 32'hF, 0);
      for (int j = 0; j < 4; j++) begin
        add(12'h220 + 12'(8 * j), ACC_RW, 32'h8000_03FF, 0);
        add(12'h224 + 12'(8 * j), ACC_RW, 32'h0000_FFFF, 0);
      end
      for (int n = 0; n < 4; n++) begin
        for (int f = 0; f < 7; f++) add(12'h240 + 12'(32 * n + 4 * f), ACC_RO, 0, 0);
      end
      add(12'h300, ACC_RW, 32'hFFFF_FF07, 32'h0084_8400);
      add(12'h304, ACC_RW, 32'hFFFF, 20);
      add(12'h308, ACC_RW, 32'hFFFF, 1024);
      for (int f = 0; f < 5; f++) add(12'h310 + 12'(4 * f), ACC_RO, 0, 0);
      for (int c = 0; c < 5; c++) begin
        for (int f = 0; f < 4; f++) add(12'h400 + 12'(16 * c + 4 * f), ACC_RO, 0, 0);
      end
    endfunction

    function void reset();
      regs.delete();
      foreach (acc[a]) if (acc[a] == ACC_RW) regs[a] = rstval[a];
      act_carrier = rstval[12'h060];
      act_window = rstval[12'h064];
      act_cphase = rstval[12'h068];
      events = 0;
      search_run = 0;
      search_start_p = 0;
      srst = 0;
      srst_cycles = 0;
      commit_req = 0;
      carrier_req = 0;
      grid_start_p = 0;
      slip_req_p = 0;
      slip_late = 0;
      we_p = 0;
      re_p = 0;
      wc_addr_out = 0;
      wc_wdata_out = 0;
      coef_state = COEF_IDLE;
      coef_expect = 0;
      apb_captured = 0;
      captured_coef_read = 0;
      pready_q = 0;
      foreach (coef_mem[i]) coef_mem[i] = 0;
      fifo.delete();
      for (int c = 0; c < 2; c++) begin
        ctx_valid[c] = 0;
        ctx_abort[c] = 0;
        ctx_abort_end[c] = 0;
        data_fin[c] = 0;
        pbch_fin[c] = 0;
        pdcch_fin[c] = 0;
        fin_entry[c] = '0;
        ctx_desc[c] = '0;
      end
      slot_job = 0;
      slot_ctx = 0;
      bnd_phase = SLOT_IDLE;
      bnd_avail = 0;
      job_start_p = 0;
      attach_p = 0;
      expire_p = 0;
      for (int i = 0; i < 3; i++) hold_valid[i] = 0;
      sfifo.delete();
    endfunction

    // Field helpers
    function int slots_per_frame(bit [31:0] carrier);
      return carrier[0] ? 20 : 10;
    endfunction

    function bit [31:0] strobe_mask(bit [3:0] s);
      for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{s[b]}};
    endfunction

    function bit [31:0] merged(bit [11:0] a, bit [31:0] d, bit [3:0] s);
      bit [31:0] m = strobe_mask(s);
      return ((regs[a] & ~m) | (d & m)) & fmask[a];
    endfunction

    function bit pd_invalid(bit [11:0] base, int nrb);
      bit [105:0] alloc;
      bit [13:0] pdsym, dmsym;
      bit [31:0] dm;
      int port, cdm, prg, rbg;
      bit typ;
      alloc = {regs[base+12][9:0], regs[base+8], regs[base+4], regs[base]};
      if (alloc == 0) return 1;
      for (int r = nrb; r < 106; r++) if (alloc[r]) return 1;
      pdsym = regs[base+16][13:0];
      dmsym = regs[base+16][29:16];
      if (pdsym == 0 || dmsym == 0) return 1;
      if ((dmsym & ~pdsym) != 0) return 1;
      dm = regs[base+20];
      typ = dm[0];
      cdm = dm[13:12];
      prg = dm[21:20];
      rbg = dm[28:24];
      for (int l = 0; l < (dm[1] ? 2 : 1); l++) begin
        port = (l == 0) ? dm[6:4] : dm[10:8];
        if (!typ && port > 3) return 1;
        if (typ && port > 5) return 1;
        if (port / 2 >= cdm) return 1;
      end
      if (dm[1] && dm[10:8] == dm[6:4]) return 1;
      if (cdm == 0) return 1;
      if (!typ && cdm == 3) return 1;
      if (prg == 3) return 1;
      if (rbg < 2 || rbg > 16) return 1;
      return 0;
    endfunction

    function bit job_invalid();
      bit [31:0] target = regs[12'h100];
      bit [31:0] flags = regs[12'h104];
      if (int'(target[12:8]) >= slots_per_frame(act_carrier)) return 1;
      if (flags[1] && !flags[0]) return 1;
      if (flags[0] && !flags[1] && pd_invalid(12'h120, act_carrier[14:8])) return 1;
      for (int c = 0; c < 2; c++) begin
        bit [31:0] rect = regs[12'h10C+12'(4*c)];
        if (flags[3+c]) begin
          if (rect[14:8] == 0 || rect[29:16] == 0) return 1;
          if (int'(rect[6:0]) + int'(rect[14:8]) > int'(act_carrier[14:8])) return 1;
        end
      end
      return 0;
    endfunction

    function void put_pd(ref desc_t d, input bit [11:0] base);
      bit [31:0] dm = regs[base+20];
      bit [31:0] w = regs[base+28];
      d[RFL_D_ALLOC_LSB+:106] = {regs[base+12][9:0], regs[base+8], regs[base+4], regs[base]};
      d[RFL_D_PDSYM_LSB+:14] = regs[base+16][13:0];
      d[RFL_D_DMSYM_LSB+:14] = regs[base+16][29:16];
      d[RFL_D_DMTYPE_BIT] = dm[0];
      d[RFL_D_LAYERS_BIT] = dm[1];
      d[RFL_D_PORT0_LSB+:3] = dm[6:4];
      d[RFL_D_PORT1_LSB+:3] = dm[10:8];
      d[RFL_D_CDM_LSB+:2] = dm[13:12];
      d[RFL_D_NSCID_BIT] = dm[16];
      d[RFL_D_NID_LSB+:16] = regs[base+24][15:0];
      d[RFL_D_PRG_LSB+:2] = dm[21:20];
      d[RFL_D_RBG_LSB+:5] = dm[28:24];
      d[RFL_D_WIN_LSB+:3] = w[2:0];
      d[RFL_D_WLEFT_LSB+:3] = w[6:4];
      d[RFL_D_WRIGHT_LSB+:3] = w[10:8];
      d[RFL_D_RM0_RB0_LSB+:7] = regs[base+32][6:0];
      d[RFL_D_RM0_NRB_LSB+:7] = regs[base+32][14:8];
      d[RFL_D_RM0_SYM_LSB+:14] = regs[base+32][29:16];
      d[RFL_D_RM1_RB0_LSB+:7] = regs[base+36][6:0];
      d[RFL_D_RM1_NRB_LSB+:7] = regs[base+36][14:8];
      d[RFL_D_RM1_SYM_LSB+:14] = regs[base+36][29:16];
    endfunction

    function desc_t staged_desc();
      desc_t d = '0;
      bit [31:0] t = regs[12'h100];
      bit [31:0] f = regs[12'h104];
      bit [31:0] s = regs[12'h108];
      bit [31:0] c0 = regs[12'h10C];
      bit [31:0] c1 = regs[12'h110];
      d[RFL_D_TAG_LSB+:8] = t[7:0];
      d[RFL_D_SLOT_LSB+:5] = t[12:8];
      d[RFL_D_FRAME_LSB+:10] = t[25:16];
      d[RFL_D_PDSCH_BIT] = f[0];
      d[RFL_D_PENDING_BIT] = f[1];
      d[RFL_D_PBCH_BIT] = f[2];
      d[RFL_D_SSB_RB0_LSB+:7] = s[6:0];
      d[RFL_D_SSB_NRB_LSB+:7] = s[14:8];
      d[RFL_D_SSB_SYM_LSB+:14] = s[29:16];
      d[RFL_D_CS0_RB0_LSB+:7] = c0[6:0];
      d[RFL_D_CS0_NRB_LSB+:7] = c0[14:8];
      d[RFL_D_CS0_SYM_LSB+:14] = c0[29:16];
      d[RFL_D_CS1_RB0_LSB+:7] = c1[6:0];
      d[RFL_D_CS1_NRB_LSB+:7] = c1[14:8];
      d[RFL_D_CS1_SYM_LSB+:14] = c1[29:16];
      d[RFL_D_PDCCH0_BIT] = f[3];
      d[RFL_D_PDCCH1_BIT] = f[4];
      d[RFL_D_CS0_NID_LSB+:16] = regs[12'h114][15:0];
      d[RFL_D_CS0_BUNDLE_LSB+:2] = regs[12'h114][17:16];
      d[RFL_D_CS0_GRAN_BIT] = regs[12'h114][20];
      d[RFL_D_CS1_NID_LSB+:16] = regs[12'h118][15:0];
      d[RFL_D_CS1_BUNDLE_LSB+:2] = regs[12'h118][17:16];
      d[RFL_D_CS1_GRAN_BIT] = regs[12'h118][20];
      put_pd(d, 12'h120);
      return d;
    endfunction

    function bit d_pdsch(desc_t d);
      return d[RFL_D_PDSCH_BIT];
    endfunction

    function bit d_pending(desc_t d);
      return d[RFL_D_PENDING_BIT];
    endfunction

    function bit d_pdcch(desc_t d);
      return d[RFL_D_PDCCH0_BIT] || d[RFL_D_PDCCH1_BIT];
    endfunction

    function bit [13:0] d_pdcch_sym(desc_t d);
      return (d[RFL_D_PDCCH0_BIT] ? d[RFL_D_CS0_SYM_LSB+:14] : 14'd0)
          | (d[RFL_D_PDCCH1_BIT] ? d[RFL_D_CS1_SYM_LSB+:14] : 14'd0);
    endfunction

    function bit [7:0] d_tag(desc_t d);
      return d[RFL_D_TAG_LSB+:8];
    endfunction

    // Slot distance of the specification: (current - target) mod 1024 S
    function int slot_distance(bit [9:0] cf, bit [4:0] cs, desc_t d);
      int s = slots_per_frame(act_carrier);
      int period = 1024 * s;
      int cur = int'(cf) * s + int'(cs);
      int tgt = int'(d[RFL_D_FRAME_LSB+:10]) * s + int'(d[RFL_D_SLOT_LSB+:5]);
      return ((cur - tgt) % period + 2 * period) % period;
    endfunction

    // PEAKn registers: detection fields read zero until DETECTED
    function bit [31:0] peak_value(bit [11:0] a, ctl_in_t in);
      int n = (int'(a) - 'h240) / 32;
      int f = ((int'(a) - 'h240) % 32) / 4;
      bit det = in.res_detected[n];
      case (f)
        0: return in.peak_valid[n] ? in.peak_time[32*n+:32] : 0;
        1: begin
          peak_value = 0;
          if (in.peak_valid[n]) peak_value[1:0] = in.peak_nid2[2*n+:2];
          peak_value[30] = in.peak_valid[n];
          peak_value[31] = det;
          if (det) begin
            peak_value[6:4] = in.res_index[3*n+:3];
            peak_value[7] = in.res_half[n];
            peak_value[25:16] = in.res_nid[10*n+:10];
          end
          return peak_value;
        end
        2: return det ? in.res_hf_time[32*n+:32] : 0;
        3: return det ? in.res_ffo[32*n+:32] : in.peak_valid[n] ? in.peak_ffo[32*n+:32] : 0;
        4: return det ? in.res_rsrp[32*n+:32] : 0;
        5: return det ? {16'd0, in.res_sinr[16*n+:16]} : 0;
        default: return in.peak_valid[n] ? {16'd0, in.peak_metric[16*n+:16]} : 0;
      endcase
    endfunction

    function bit [31:0] meas_value(bit [11:0] a, ctl_in_t in);
      int c = (int'(a) - 'h400) / 16;
      int f = ((int'(a) - 'h400) % 16) / 4;
      case (f)
        0: return in.meas_time[32*c+:32];
        1: return in.meas_rsrp[32*c+:32];
        2: return {16'd0, in.meas_sinr[16*c+:16]};
        default: return {in.meas_valid[c], 14'd0, in.meas_skipped[c], in.meas_count[16*c+:16]};
      endcase
    endfunction

    function bit [31:0] read_value(bit [11:0] a, ctl_in_t in);
      entry_t h;
      case (a)
        12'h004: return {29'd0, grid_start_p || in.grid_armed, commit_req || carrier_req, srst};
        12'h008:
        return {
          21'd0,
          carrier_req,
          ctx_valid[1],
          ctx_valid[0],
          3'(sfifo.size()),
          3'(fifo.size()),
          in.grid_armed,
          in.grid_run
        };
        12'h00C: return {14'd0, events};
        12'h014: return in.ing_time;
        12'h018: return in.slot_time;
        12'h01C: return {6'd0, in.frame, 4'd0, in.sym, 3'd0, in.slot};
        12'h020: return in.ing_drops;
        12'h058: return {28'd0, in.slip_pending};
        12'h060: return act_carrier;
        12'h064: return act_window;
        12'h068: return act_cphase;
        12'h088: return in.ing_dc_est0;
        12'h08C: return in.ing_dc_est1;
        12'h090: return in.ing_pwr0;
        12'h094: return in.ing_pwr1;
        12'h098: return {in.ing_clip1, in.ing_clip0};
        12'h0A4: return coef_expect;
        12'h204: return {31'd0, search_run};
        12'h310: return in.trk_freq;
        12'h314: return in.trk_drift;
        12'h318: return in.trk_time;
        12'h31C: return in.trk_tdrift;
        12'h320: return {in.trk_slips, 12'd0, in.trk_unlock, in.trk_lost, in.trk_hold, in.trk_locked};
        12'h0C8: begin
          if (sfifo.size() == 0) return 0;
          h = sfifo[0];
          return {1'b1, 19'd0, h.code, h.tag};
        end
        12'h0CC: begin
          if (sfifo.size() == 0) return 0;
          h = sfifo[0];
          return {h.cs_beats, h.beats};
        end
        default: begin
          if (a >= 12'h240 && a < 12'h2C0) return peak_value(a, in);
          if (a >= 12'h400 && a < 12'h450) return meas_value(a, in);
          if (acc.exists(a) && acc[a] == ACC_RO) return rstval[a];
          if (regs.exists(a)) return regs[a];
          return 0;
        end
      endcase
    endfunction

    // One clock cycle: expected outputs from the state and this cycle's
    // inputs, then the state of the next cycle.
    function void cycle(ctl_in_t in, output ctl_out_t o);
      bit access, coef_rd, stall, done, wr, rd, err;
      bit [11:0] a;
      bit [31:0] dm, bm;
      access_t t;
      bit e_eq[2], e_ab[2], e_ex[2], e_sl[2], e_any[2], drop[2];
      bit d_end[2], p_seen[2], p_ok[2], c_seen[2], c_ok[2], abort_now[2];
      entry_t e_entry[2];
      int att_ctx;
      bit att_accept, push_ok, pop, commit_now, srst_start;
      bit act, late, current, free_any, act_late, act_start, act_no_ctx;
      int free_pick, distance, pick;
      bit post_push, post_lost;
      bit [17:0] ev_set, ev_clr;
      bit [31:0] carrier_new, window_new;
      int nrb_max;
      desc_t head, d;
      bit srst_q;
      int level_q;

      if (!in.rst_n) reset();

      // Registered outputs
      o = '{default: 0};
      o.irq = |(events & regs[12'h010][17:0]);
      o.srst = srst;
      o.dc_shift = regs[12'h080][3:0];
      o.dc_freeze = regs[12'h080][4];
      o.gain = regs[12'h080][10:8];
      o.pwr_log2 = regs[12'h080][20:16];
      o.nco = regs[12'h084];
      o.grid_start = grid_start_p;
      o.grid_time = regs[12'h050];
      o.grid_frame = regs[12'h054][25:16];
      o.grid_slot = regs[12'h054][4:0];
      o.act_mu = act_carrier[0];
      o.act_win = act_window[6:0];
      o.act_cphase = act_cphase;
      for (int i = 0; i < 8; i++) o.nbias[16*i+:16] = regs[12'h1C0+12'(4*i)][15:0];
      o.trk_freq_en = regs[12'h300][0];
      o.trk_time_en = regs[12'h300][1];
      o.trk_phase_en = regs[12'h300][2];
      o.trk_kf_p = regs[12'h300][11:8];
      o.trk_kf_i = regs[12'h300][15:12];
      o.trk_kt_p = regs[12'h300][19:16];
      o.trk_kt_i = regs[12'h300][23:20];
      o.trk_kf_l = regs[12'h300][27:24];
      o.trk_lock_th = regs[12'h300][31:28];
      o.trk_hold = regs[12'h304][15:0];
      o.trk_tlimit = regs[12'h308][15:0];
      o.ssb_mu = regs[12'h200][0];
      o.ssb_case = regs[12'h200][2:1];
      o.ssb_l8 = regs[12'h200][3];
      o.ssb_shift = regs[12'h200][31:16];
      o.search_start = search_start_p;
      o.search_len = regs[12'h208][23:0];
      o.search_thresh = regs[12'h20C][15:0];
      o.search_spacing = regs[12'h20C][23:16];
      o.search_det = regs[12'h210][15:0];
      o.serv_en = regs[12'h214][31];
      o.serv_nid = regs[12'h214][9:0];
      o.serv_index = regs[12'h214][18:16];
      o.serv_hf = regs[12'h214][19];
      o.serv_period = regs[12'h214][22:20];
      o.ssb_share = regs[12'h218][3:0];
      for (int j = 0; j < 4; j++) begin
        o.nbr_en[j] = regs[12'h220+12'(8*j)][31];
        o.nbr_nid[10*j+:10] = regs[12'h220+12'(8*j)][9:0];
        o.nbr_offset[16*j+:16] = regs[12'h224+12'(8*j)][15:0];
      end
      o.commit_req = commit_req;
      o.prog_win = regs[12'h044][6:0];
      o.carrier_req = carrier_req;
      o.prog_mu = regs[12'h040][0];
      o.slip_req = slip_req_p;
      o.slip_late = slip_late;
      o.slot_job = slot_job;
      o.slot_ctx = slot_ctx;
      // Data symbols until the data output ends, CORESET symbols until the
      // PDCCH output ends
      if (slot_job && !ctx_abort[slot_ctx]) begin
        d = ctx_desc[slot_ctx];
        if (!data_fin[slot_ctx]) begin
          if (d_pending(d)) o.slot_need = 14'h3FFF;
          else if (d_pdsch(d)) o.slot_need = d[RFL_D_PDSYM_LSB+:14] | d[RFL_D_DMSYM_LSB+:14];
        end
        if (!pdcch_fin[slot_ctx]) o.slot_need |= d_pdcch_sym(d);
      end
      for (int c = 0; c < 2; c++) begin
        o.ctx_desc[c] = ctx_desc[c];
        o.ctx_valid[c] = ctx_valid[c];
        o.ctx_abort[c] = ctx_abort[c];
      end
      o.job_start = job_start_p;
      o.job_ctx = job_ctx_p;
      o.attach = attach_p;
      o.attach_ctx = attach_ctx_p;
      o.expire = expire_p;
      o.expire_ctx = expire_ctx_p;
      o.wcoef_we = we_p;
      o.wcoef_re = re_p;
      o.wcoef_addr = wc_addr_out;
      o.wcoef_wdata = wc_wdata_out;

      if (!in.rst_n) begin
        o.pready = 0;
        return;
      end

      srst_q = srst;
      level_q = fifo.size();

      // APB transfer of this cycle
      access = in.psel && in.penable;
      a = in.paddr;
      coef_rd = access && apb_captured && !in.pwrite && a == 12'h0A4;
      stall = access && (!apb_captured || (coef_rd && coef_state != COEF_DONE));
      o.pready = pready_q;
      done = access && !stall;
      o.done = done;
      wr = done && in.pwrite;
      rd = done && !in.pwrite;
      bm = strobe_mask(in.pstrb);
      dm = in.pwdata & bm;
      t = (a[1:0] == 0 && acc.exists(a)) ? acc[a] : ACC_NONE;

      // Job ends, drops and attach
      for (int c = 0; c < 2; c++) begin
        d = ctx_desc[c];
        e_eq[c] = in.eq_done && in.eq_ctx == c && ctx_valid[c];
        e_ab[c] = ctx_abort_end[c] && ctx_valid[c];
        e_ex[c] = in.sym_end && in.end_sym == 4 && slot_job && slot_ctx == c && ctx_valid[c]
            && d_pending(d);
        e_sl[c] = in.slot_start && slot_job && slot_ctx == c && ctx_valid[c] && !d_pdsch(d);
        // With the PBCH flag the job ends when both outputs have finished
        d_end[c] = !srst && !data_fin[c] && (e_eq[c] || e_ab[c] || e_ex[c] || e_sl[c]);
        p_seen[c] = ctx_valid[c] && ((in.cs_final_done && in.cs_final_ctx == c
            && in.cs_final_kind == 2) || (in.pbch_none && in.pbch_none_ctx == c));
        p_ok[c] = !d[RFL_D_PBCH_BIT] || pbch_fin[c] || p_seen[c];
        // With a PDCCH flag it also needs a PDCCH final or the abort's end
        c_seen[c] = ctx_valid[c] && ((in.cs_final_done && in.cs_final_ctx == c
            && in.cs_final_kind != 2) || (in.pdc_none && in.pdc_none_ctx == c));
        c_ok[c] = !d_pdcch(d) || pdcch_fin[c] || c_seen[c];
        e_any[c] = !srst && p_ok[c] && c_ok[c]
            && (d_end[c] || (data_fin[c] && (p_seen[c] || c_seen[c])));
        drop[c] = in.fft_drop && in.fft_drop_ctx == c && ctx_valid[c]
            && (!data_fin[c] || !c_ok[c]);
        abort_now[c] = drop[c] && (!d_end[c] || !c_ok[c]);
        e_entry[c].tag = d_tag(d);
        e_entry[c].beats = 0;
        if (e_eq[c]) begin
          e_entry[c].code = (in.eq_aborted || ctx_abort[c]) ? 3 : 0;
          e_entry[c].beats = in.eq_beats;
        end else if (e_ab[c]) e_entry[c].code = 3;
        else if (e_ex[c]) e_entry[c].code = 4;
        else e_entry[c].code = ctx_abort[c] ? 3 : 0;
        if (!d_end[c] && data_fin[c]) e_entry[c] = fin_entry[c];
        e_entry[c].cs_beats = d_pdcch(d) ? in.pdc_beats[16*c+:16] : 16'd0;
      end
      att_ctx = -1;
      for (int c = 1; c >= 0; c--) begin
        if (ctx_valid[c] && d_pending(ctx_desc[c]) && !ctx_abort[c]
            && d_tag(ctx_desc[c]) == dm[7:0] && !e_ex[c] && !drop[c])
          att_ctx = c;
      end
      att_accept = !srst && att_ctx >= 0 && !pd_invalid(12'h160, act_carrier[14:8]);
      push_ok = !srst && fifo.size() < FIFO_DEPTH && !job_invalid();

      // Slot boundary step
      act = bnd_phase == SLOT_ACT && !in.slot_start && !srst;
      late = 0;
      current = 0;
      if (fifo.size() > 0) begin
        head = fifo[0];
        distance = slot_distance(bnd_frame, bnd_slot, head);
        late = distance >= 1 && distance <= 512 * slots_per_frame(act_carrier) - 1;
        current = distance == 0;
      end
      free_any = !ctx_valid[0] || !ctx_valid[1];
      free_pick = !ctx_valid[0] ? 0 : 1;
      act_late = act && late && !hold_valid[2];
      act_start = act && !late && current && free_any;
      act_no_ctx = act && !late && current && !free_any && !hold_valid[2];

      // Status post
      pick = -1;
      for (int i = 2; i >= 0; i--) if (hold_valid[i]) pick = i;
      pop = wr && t == ACC_W && a == 12'h0D0;
      post_push = pick >= 0 && sfifo.size() < FIFO_DEPTH;
      post_lost = pick >= 0 && sfifo.size() == FIFO_DEPTH && !pop;

      // Write errors
      err = 0;
      srst_start = 0;
      commit_now = 0;
      if (wr) begin
        case (t)
          ACC_NONE, ACC_RO: err = 1;
          default: ;
        endcase
        if (a == 12'h040) begin
          carrier_new = merged(a, in.pwdata, in.pstrb);
          nrb_max = carrier_new[0] ? 51 : 106;
          if (carrier_new[14:8] == 0 || int'(carrier_new[14:8]) > nrb_max) err = 1;
        end
        if (a == 12'h044) begin
          window_new = merged(a, in.pwdata, in.pstrb);
          if (window_new > 64) err = 1;
        end
        if (a == 12'h0A0 && merged(a, in.pwdata, in.pstrb) > 767) err = 1;
        if (a == 12'h004 && !dm[0] && dm[2] && (srst || in.grid_run)) err = 1;
        if (a == 12'h0C0 && !push_ok) err = 1;
        if (a == 12'h0C4 && !att_accept) err = 1;
      end
      if (rd) begin
        err = (t == ACC_NONE);
        o.prdata = (t == ACC_NONE || t == ACC_W) ? 0 : read_value(a, in);
      end
      o.pslverr = done && err;

      // Events
      ev_set = 0;
      ev_set[0] = in.ing_overrun;
      ev_set[1] = !srst && (drop[0] || drop[1]);
      ev_set[2] = act_late;
      ev_set[3] = wr && a == 12'h0C0 && !srst && fifo.size() == FIFO_DEPTH;
      ev_set[4] = act_no_ctx;
      ev_set[5] = wr && a == 12'h0C0 && !srst && job_invalid();
      ev_set[6] = wr && a == 12'h0C4 && !att_accept;
      ev_set[7] = (d_end[0] && e_ex[0]) || (d_end[1] && e_ex[1]);
      ev_set[8] = post_push;
      ev_set[9] = post_lost;
      ev_set[10] = in.ing_pwr_ready;
      ev_set[11] = in.grid_started;
      ev_set[12] = in.search_done;
      ev_set[13] = in.meas_post;
      ev_set[14] = in.ssb_skipped;
      ev_set[15] = in.pbch_drop;
      ev_set[16] = in.trk_lost_ev;
      ev_set[17] = in.trk_unlock_ev;
      ev_clr = (wr && !err && a == 12'h00C) ? dm[17:0] : 0;

      // Statistics
      n_start += act_start;
      n_late += act_late;
      n_no_ctx += act_no_ctx;
      n_lost += post_lost;
      n_posted += post_push;
      if (wr && a == 12'h0C0) begin
        if (err) n_push_err++;
        else n_push++;
      end
      if (wr && a == 12'h0C4) begin
        if (err) n_attach_err++;
        else n_attach++;
      end
      for (int c = 0; c < 2; c++) begin
        if (d_end[c] && e_ex[c] && !e_eq[c] && !e_ab[c]) n_expire++;
        if (d_end[c] && !e_any[c]) n_pbch_wait++;
        if (d_end[c] && !c_ok[c]) n_pdcch_wait++;
        if (abort_now[c] && data_fin[c]) n_pdcch_late_abort++;
        if (e_any[c] && data_fin[c] && e_sl[c]) n_kept_slot++;
        if (e_any[c] && data_fin[c] && e_ex[c]) n_kept_deadline++;
        if (p_seen[c] && !data_fin[c] && !d_end[c] && ctx_desc[c][RFL_D_PBCH_BIT]) n_pbch_first++;
        if (e_any[c] && e_entry[c].code == 3) n_abort_post++;
        if (e_any[c] && e_entry[c].code == 0) n_done_post++;
      end
      n_commit_take += in.commit_take && commit_req;
      n_carrier_take += in.carrier_take && carrier_req;

      // Next state: status FIFO
      if (srst) begin
        sfifo.delete();
        for (int i = 0; i < 3; i++) hold_valid[i] = 0;
      end else begin
        if (pop && sfifo.size() > 0) void'(sfifo.pop_front());
        if (post_push) sfifo.push_back(hold_entry[pick]);
        if (post_push || post_lost) hold_valid[pick] = 0;
        for (int c = 0; c < 2; c++) begin
          if (e_any[c]) begin
            hold_valid[c] = 1;
            hold_entry[c] = e_entry[c];
          end
        end
        if (act_late || act_no_ctx) begin
          hold_valid[2] = 1;
          hold_entry[2].tag = d_tag(head);
          hold_entry[2].code = act_late ? 1 : 2;
          hold_entry[2].beats = 0;
          hold_entry[2].cs_beats = 0;
        end
      end

      // Next state: contexts
      job_start_p = 0;
      attach_p = 0;
      expire_p = 0;
      for (int c = 0; c < 2; c++) begin
        if (!srst && d_end[c] && e_ex[c]) begin
          ctx_desc[c][RFL_D_PDSCH_BIT] = 0;
          ctx_desc[c][RFL_D_PENDING_BIT] = 0;
          expire_p = 1;
          expire_ctx_p = c;
        end
        if (srst) begin
          ctx_valid[c] = 0;
          ctx_abort[c] = 0;
          ctx_abort_end[c] = 0;
          data_fin[c] = 0;
          pbch_fin[c] = 0;
          pdcch_fin[c] = 0;
        end else if (e_any[c]) begin
          ctx_valid[c] = 0;
          ctx_abort[c] = 0;
          ctx_abort_end[c] = 0;
          data_fin[c] = 0;
          pbch_fin[c] = 0;
          pdcch_fin[c] = 0;
        end else if (act_start && free_pick == c) begin
          d = head;
          d[RFL_D_MU_BIT] = act_carrier[0];
          d[RFL_D_NRB_LSB+:7] = act_carrier[14:8];
          d[RFL_D_CRB0_LSB+:12] = act_carrier[27:16];
          ctx_desc[c] = d;
          ctx_valid[c] = 1;
          ctx_abort[c] = 0;
          ctx_abort_end[c] = 0;
          data_fin[c] = 0;
          pbch_fin[c] = 0;
          pdcch_fin[c] = 0;
          job_start_p = 1;
          job_ctx_p = c;
        end else begin
          if (d_end[c]) begin
            data_fin[c] = 1;
            ctx_abort_end[c] = 0;
            fin_entry[c] = e_entry[c];
          end
          if (p_seen[c]) pbch_fin[c] = 1;
          if (c_seen[c]) pdcch_fin[c] = 1;
          if (abort_now[c]) begin
            ctx_abort[c] = 1;
            ctx_abort_end[c] = d_pending(ctx_desc[c]) && !d_end[c];
            if (data_fin[c] || d_end[c]) fin_entry[c].code = 3;
          end
          if (wr && a == 12'h0C4 && att_accept && att_ctx == c) begin
            put_pd(ctx_desc[c], 12'h160);
            ctx_desc[c][RFL_D_PENDING_BIT] = 0;
            attach_p = 1;
            attach_ctx_p = c;
          end
        end
      end

      // Next state: owner of the slot
      if (srst) begin
        slot_job = 0;
        slot_ctx = 0;
      end else if (in.slot_start || (slot_job && e_any[slot_ctx])) begin
        slot_job = 0;
      end else if (act_start) begin
        slot_job = 1;
        slot_ctx = free_pick;
      end

      // Next state: job FIFO and boundary sequence
      if (srst) begin
        fifo.delete();
        bnd_phase = SLOT_IDLE;
        bnd_avail = 0;
      end else begin
        if (act_late || act_start || act_no_ctx) void'(fifo.pop_front());
        if (wr && a == 12'h0C0 && push_ok) fifo.push_back(staged_desc());
        if (in.slot_start) begin
          bnd_phase = SLOT_EVAL;
          bnd_frame = in.frame;
          bnd_slot = in.slot;
          bnd_avail = level_q;
        end else if (bnd_phase == SLOT_EVAL) begin
          bnd_phase = (bnd_avail == 0) ? SLOT_IDLE : SLOT_ACT;
        end else if (bnd_phase == SLOT_ACT) begin
          if (act_late) begin
            bnd_avail--;
            bnd_phase = SLOT_EVAL;
          end else if (act_start || act_no_ctx || (!late && !current)) begin
            bnd_phase = SLOT_IDLE;
          end
        end
      end

      // Next state: events
      events = (events & ~ev_clr) | ev_set;

      // Next state: registers
      grid_start_p = 0;
      slip_req_p = 0;
      we_p = 0;
      re_p = 0;
      if (in.commit_take && commit_req) begin
        act_window = regs[12'h044];
        commit_req = 0;
      end
      if (in.carrier_take && carrier_req) begin
        act_carrier = regs[12'h040];
        act_cphase = regs[12'h048];
        carrier_req = 0;
      end
      if (wr && !err) begin
        if (t == ACC_RW) regs[a] = merged(a, in.pwdata, in.pstrb);
        if (a == 12'h004) begin
          if (dm[0]) begin
            if (!srst) begin
              srst_start = 1;
              n_srst++;
            end
          end else begin
            commit_now = dm[1];
            grid_start_p = dm[2];
          end
        end
        if (a == 12'h058) begin
          slip_req_p = (dm[0] != dm[1]) && !srst;
          slip_late = dm[0];
        end
        if (a == 12'h0A4) begin
          we_p = 1;
          wc_addr_out = regs[12'h0A0][9:0];
          wc_wdata_out = dm[11:0];
          coef_mem[regs[12'h0A0]] = dm[11:0];
          regs[12'h0A0] = (regs[12'h0A0] == 767) ? 0 : regs[12'h0A0] + 1;
        end
      end
      if (srst_start) begin
        if (commit_req) act_window = regs[12'h044];
        if (carrier_req) begin
          act_carrier = regs[12'h040];
          act_cphase = regs[12'h048];
        end
        commit_req = 0;
        carrier_req = 0;
      end
      if (commit_now) begin
        if (!in.grid_run || srst_q) begin
          act_carrier = regs[12'h040];
          act_window = regs[12'h044];
          act_cphase = regs[12'h048];
          commit_req = 0;
          carrier_req = 0;
        end else begin
          commit_req = 1;
          carrier_req = 1;
        end
      end

      // Next state: search. A start during a soft reset is dropped.
      search_start_p = 0;
      if (srst_q) begin
        search_run = 0;
      end else if (wr && a == 12'h204 && dm[0] && !search_run) begin
        search_run = 1;
        search_start_p = 1;
        n_searches++;
      end else if (in.search_done) begin
        search_run = 0;
      end

      // Next state: soft reset
      if (srst_start) begin
        srst = 1;
        srst_cycles = 0;
      end else if (srst) begin
        srst_cycles++;
        if (srst_cycles >= SRST_MIN && in.eq_idle && in.cs_idle) srst = 0;
      end

      // Next state: coefficient read
      case (coef_state)
        COEF_IDLE: begin
          if (coef_rd && !srst_q) begin
            re_p = 1;
            wc_addr_out = regs[12'h0A0][9:0];
            coef_expect = {{20{coef_mem[regs[12'h0A0]][11]}}, coef_mem[regs[12'h0A0]]};
            coef_state = COEF_WAIT;
            n_coef_read++;
          end
        end
        COEF_WAIT: if (in.coef_rvalid) coef_state = COEF_DONE;
        default: coef_state = COEF_IDLE;
      endcase

      // Next state: APB capture
      if ((in.psel && !in.penable) || (access && !apb_captured)) begin
        apb_captured = 1;
        captured_coef_read = !in.pwrite && in.paddr == 12'h0A4;
      end else if (done) begin
        apb_captured = 0;
      end

      // Next state: PREADY is a register, low while the captured transfer
      // is a coefficient read still waiting for its data
      pready_q = !(apb_captured && captured_coef_read && coef_state != COEF_DONE);
    endfunction

  endclass

endpackage
