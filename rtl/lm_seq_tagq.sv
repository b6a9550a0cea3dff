// Sequencer tag queue: the beat tags that ingress sends ahead of its FIFO data
//
// Every tag is written into a free entry and its job is looked up on the head view port of the job
// table as it arrives, so the shape of the job is in the entry two cycles later, normally long
// before the tag reaches the head. A head that has no shape yet, because its lookup came back for
// another job, is looked up again.
module lm_seq_tagq
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tags from ingress
    input logic      i_tag_valid,
    input beat_tag_t i_tag,

    // Head view port
    output logic      [JOB_W-1:0] o_view_job,
    input  job_view_t             i_view,

    // Head entry
    output logic                   o_head_valid,
    output beat_tag_t              o_head,
    output dir_e                   o_head_dir,
    output logic                   o_head_wide,
    output logic      [  FB_W-1:0] o_head_last_f,
    output logic      [  NT_W-1:0] o_head_nt,
    output logic      [NSYM_W-1:0] o_head_nsym,
    output logic      [  TB_W-1:0] o_head_ntb,
    input  logic                   i_pop
);

  localparam int PTR_W = $clog2(TAGQ_DEPTH);

  logic [TAGQ_DEPTH-1:0] used_r;
  logic [TAGQ_DEPTH-1:0] known_r;
  beat_tag_t tag_r[TAGQ_DEPTH];
  dir_e dir_r[TAGQ_DEPTH];
  logic wide_r[TAGQ_DEPTH];
  logic [FB_W-1:0] last_f_r[TAGQ_DEPTH];
  logic [NT_W-1:0] nt_r[TAGQ_DEPTH];
  logic [NSYM_W-1:0] nsym_r[TAGQ_DEPTH];
  logic [TB_W-1:0] ntb_r[TAGQ_DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;

  logic look_valid_r;
  logic [PTR_W-1:0] look_index_r;
  logic answer_valid_r;
  logic [PTR_W-1:0] answer_index_r;
  logic retry;
  logic answer_hit;
  logic head_used;

  assign head_used = used_r[rd_ptr_r];

  // Lookups
  // A new tag takes the port; otherwise a head without a shape and no lookup in flight asks again.
  assign retry = head_used && !known_r[rd_ptr_r] && !i_tag_valid
      && !(look_valid_r && look_index_r == rd_ptr_r)
      && !(answer_valid_r && answer_index_r == rd_ptr_r);
  assign answer_hit = answer_valid_r && used_r[answer_index_r]
      && i_view.job == tag_r[answer_index_r].tag.job && i_view.state == JOB_READY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r   <= 1'b0;
      answer_valid_r <= 1'b0;
      o_view_job     <= '0;
    end else begin
      look_valid_r   <= i_tag_valid || retry;
      answer_valid_r <= look_valid_r;
      if (i_tag_valid) begin
        o_view_job <= i_tag.tag.job;
      end else if (retry) begin
        o_view_job <= tag_r[rd_ptr_r].tag.job;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    look_index_r   <= i_tag_valid ? wr_ptr_r : rd_ptr_r;
    answer_index_r <= look_index_r;
  end

  // Entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r   <= '0;
      known_r  <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
    end else begin
      if (answer_hit) begin
        known_r[answer_index_r] <= 1'b1;
      end
      if (i_pop) begin
        used_r[rd_ptr_r] <= 1'b0;
        known_r[rd_ptr_r] <= 1'b0;
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (i_tag_valid) begin
        used_r[wr_ptr_r] <= 1'b1;
        known_r[wr_ptr_r] <= 1'b0;
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
    end
  end

  // The tags are reset because the head job feeds the cancel register in every cycle, and an X
  // there would reach the issue condition in a four-state netlist run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < TAGQ_DEPTH; e++) begin
        tag_r[e] <= '0;
      end
    end else if (i_tag_valid) begin
      tag_r[wr_ptr_r] <= i_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (answer_hit) begin
      dir_r[answer_index_r] <= i_view.cfg.dir;
      wide_r[answer_index_r] <= i_view.cfg.m > M_W'(LANES);
      last_f_r[answer_index_r] <= i_view.cfg.nfb - 1'b1;
      nt_r[answer_index_r] <= i_view.cfg.nt;
      nsym_r[answer_index_r] <= i_view.cfg.nsym;
      ntb_r[answer_index_r] <= i_view.cfg.ntb;
    end
  end

  // Head
  assign o_head_valid = head_used && known_r[rd_ptr_r];
  assign o_head = tag_r[rd_ptr_r];
  assign o_head_dir = dir_r[rd_ptr_r];
  assign o_head_wide = wide_r[rd_ptr_r];
  assign o_head_last_f = last_f_r[rd_ptr_r];
  assign o_head_nt = nt_r[rd_ptr_r];
  assign o_head_nsym = nsym_r[rd_ptr_r];
  assign o_head_ntb = ntb_r[rd_ptr_r];

  // Unused
  logic unused_view;
  assign unused_view = ^{i_view.cfg.alg, i_view.cfg.k, i_view.cfg.nb, i_view.cfg.nsc,
      i_view.cfg.out_shift, i_view.cfg.jobnum};

  // Assertions
`ifndef SYNTHESIS
  a_tagq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_valid |-> !used_r[wr_ptr_r])
  else
    $error("lm_seq_tagq: tag %0d arrived with all %0d entries in use", i_tag.tag.job, TAGQ_DEPTH);

  a_pop_known_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_queue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_used |-> used_r == '0);
`endif

endmodule
