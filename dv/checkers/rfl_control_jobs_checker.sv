// Job FIFO and context checker

module rfl_control_jobs_checker #(
    parameter int TAG_W = 8,
    parameter int D_W = 64,
    parameter int TAG_LSB = 0,
    parameter int PDSCH_BIT = 1,
    parameter int PENDING_BIT = 2,
    parameter int BOUNDARY_CYCLES = 17
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic jb_push,
    input logic jb_full,
    input logic [TAG_W-1:0] push_tag,
    input logic [2:0] jb_level,
    input logic fifo_pop,
    input logic [TAG_W-1:0] head_tag,
    input logic act_late,
    input logic act_start,
    input logic act_no_ctx,
    input logic ctx_free_pick,
    input logic [1:0] bnd_state,
    input logic [2:0] bnd_avail,
    input logic sym_slot_start,
    input logic sym_sym_end,
    input logic [3:0] sym_end_sym,
    input logic st_bnd_req,
    input logic st_bnd_ready,
    input logic [1:0] st_end_req,
    input logic [1:0] ctl_ctx_valid,
    input logic [1:0] ctl_ctx_abort,
    input logic [2*D_W-1:0] ctl_ctx_desc,
    input logic ctl_job_start,
    input logic ctl_job_ctx,
    input logic ctl_slot_job,
    input logic ctl_slot_ctx,
    input logic [1:0] data_fin
);

  localparam logic [1:0] BND_IDLE = 2'd0;

  logic [TAG_W-1:0] chk_tags[$];
  logic [TAG_W-1:0] chk_oldest;
  logic [TAG_W-1:0] chk_start_tag;
  logic [7:0] chk_started;
  logic [7:0] chk_ended;
  logic [7:0] chk_bnd_age;
  logic chk_sym4_seen;

  // Follow the queued tags, the starts and ends, and the boundary sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || srst) begin
      chk_tags.delete();
      chk_started   <= '0;
      chk_ended     <= '0;
      chk_bnd_age   <= '0;
      chk_sym4_seen <= 1'b0;
    end else begin
      if (fifo_pop && chk_tags.size() != 0) void'(chk_tags.pop_front());
      if (jb_push && !jb_full) chk_tags.push_back(push_tag);
      chk_started <= chk_started + 8'(act_start);
      chk_ended   <= chk_ended + 8'(st_end_req[0]) + 8'(st_end_req[1]);
      if (sym_slot_start) begin
        chk_bnd_age   <= '0;
        chk_sym4_seen <= 1'b0;
      end else begin
        if (bnd_state != BND_IDLE && chk_bnd_age != 8'hff) chk_bnd_age <= chk_bnd_age + 8'd1;
        if (sym_sym_end && sym_end_sym == 4'd4) chk_sym4_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) chk_start_tag <= head_tag;

  always_comb chk_oldest = (chk_tags.size() != 0) ? chk_tags[0] : '0;

  function automatic logic [TAG_W-1:0] tag_of(input logic ctx);
    tag_of = ctl_ctx_desc[ctx*D_W+TAG_LSB+:TAG_W];
  endfunction

  // Job FIFO: order, loss and duplication, full and empty
  a_pop_order : assert property (@(posedge clk) disable iff (!rst_n || srst)
      fifo_pop |-> head_tag == chk_oldest)
  else $error("job %0d left the FIFO ahead of job %0d", head_tag, chk_oldest);

  a_pop_held : assert property (@(posedge clk) disable iff (!rst_n || srst)
      fifo_pop |-> jb_level != 3'd0 && jb_level == chk_tags.size())
  else $error("boundary took a job from an empty FIFO");

  a_full_exact : assert property (@(posedge clk) disable iff (!rst_n || srst)
      jb_full == (jb_level == 3'd4))
  else $error("job FIFO full flag does not follow its level");

  a_one_outcome : assert property (@(posedge clk) disable iff (!rst_n || srst)
      fifo_pop |-> $onehot({act_late, act_start, act_no_ctx}))
  else $error("job left the FIFO with no outcome or with two");

  a_bnd_avail : assert property (@(posedge clk) disable iff (!rst_n || srst)
      bnd_state != BND_IDLE |-> bnd_avail <= jb_level)
  else $error("boundary counts more jobs than the FIFO holds");

  // Contexts: each start takes a free context, each job ends once
  a_start_free : assert property (@(posedge clk) disable iff (!rst_n || srst)
      act_start |-> !ctl_ctx_valid[ctx_free_pick])
  else $error("job started into busy context %0d", ctx_free_pick);

  a_start_tag : assert property (@(posedge clk) disable iff (!rst_n || srst)
      ctl_job_start |-> ctl_ctx_valid[ctl_job_ctx] && tag_of(ctl_job_ctx) == chk_start_tag)
  else $error("context %0d holds another job than the one started", ctl_job_ctx);

  for (genvar c = 0; c < 2; c++) begin : g_ctx
    a_end_valid : assert property (@(posedge clk) disable iff (!rst_n || srst)
        st_end_req[c] |-> ctl_ctx_valid[c])
    else $error("context %0d ended without a job", c);

    a_end_once : assert property (@(posedge clk) disable iff (!rst_n)
        st_end_req[c] && !srst |=> !ctl_ctx_valid[c])
    else $error("context %0d kept its job after the end", c);

    // A job without PDSCH is the slot's own job until its data output ends
    a_no_pdsch_slot : assert property (@(posedge clk) disable iff (!rst_n || srst)
        ctl_ctx_valid[c] && !data_fin[c] && !ctl_ctx_desc[c*D_W+PDSCH_BIT]
        |-> ctl_slot_job && ctl_slot_ctx == c)
    else $error("job without PDSCH in context %0d outlived its slot", c);

    // A pending job is attached or ends by the end of symbol 4 of its slot
    a_pending_deadline : assert property (@(posedge clk) disable iff (!rst_n || srst)
        ctl_ctx_valid[c] && !data_fin[c] && ctl_ctx_desc[c*D_W+PENDING_BIT] && !ctl_ctx_abort[c]
        |-> ctl_slot_job && ctl_slot_ctx == c && !chk_sym4_seen)
    else $error("pending job in context %0d outlived its attach deadline", c);
  end

  a_in_flight : assert property (@(posedge clk) disable iff (!rst_n || srst)
      8'(chk_started - chk_ended) == 8'(ctl_ctx_valid[0]) + 8'(ctl_ctx_valid[1]))
  else $error("jobs started and ended do not match the contexts in use");

  // Boundary sequence: its status entries are taken and it ends in time
  a_bnd_post : assert property (@(posedge clk) disable iff (!rst_n || srst)
      st_bnd_req |-> st_bnd_ready)
  else $error("boundary status posted while the previous one waits");

  a_bnd_bound : assert property (@(posedge clk) disable iff (!rst_n || srst)
      chk_bnd_age <= BOUNDARY_CYCLES)
  else $error("slot boundary sequence ran %0d cycles", chk_bnd_age);

endmodule
