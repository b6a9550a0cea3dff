// Sequencer: H fetches for the weight path, and the array shared between builds and the filter
//
// The fetch walk runs ahead of the stream as far as the H slots allow. The filter side decides
// every array beat from a queue of the tags that ingress sends ahead of its data, and ingress
// follows each issue with the beat. It keeps the active and shadow weight sets loaded from the
// reading bank, opens and closes banks, and grants build pass pairs between REs. A job whose
// stream ended short is reported when its end marker issues, after all of its REs.
module lm_seq
  import lm_pkg::*;
#(
    parameter int BUILD_LEVEL = 32,
    localparam int BANK_W = $clog2(BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    output logic       [JOB_W-1:0] o_fetch_job,
    input  job_entry_t             i_fetch,
    output logic       [JOB_W-1:0] o_head_view_job,
    input  job_view_t              i_head_view,
    output logic       [JOB_W-1:0] o_next_view_job,
    input  job_view_t              i_next_view,
    input  logic                   i_retire_valid,
    input  logic       [JOB_W-1:0] i_retire_job,
    input  logic       [ JOBS-1:0] i_job_cancel,

    // H fetch
    output logic                  o_hreq_valid,
    input  logic                  i_hreq_ready,
    output logic [AXI_ADDR_W-1:0] o_hreq_addr,
    output logic [           7:0] o_hreq_beats,
    output logic [   HSLOT_W-1:0] o_hreq_slot,
    output logic [     JOB_W-1:0] o_hreq_job,

    // Block tokens and returns
    output logic                    o_blk_valid,
    input  logic                    i_blk_ready,
    output blk_info_t               o_blk_info,
    input  logic                    i_slot_free_valid,
    input  logic      [HSLOT_W-1:0] i_slot_free,
    input  logic                    i_blk_done_valid,
    input  blk_info_t               i_blk_done_info,

    // Build passes
    input  logic                 i_bld_req,
    input  logic [BLD_LEN_W-1:0] i_bld_len,
    output logic                 o_bld_grant,

    // Ingress tags and issues
    input  logic                           i_tag_valid,
    input  beat_tag_t                      i_tag,
    input  logic        [FIFO_LEVEL_W-1:0] i_fifo_level,
    output logic                           o_issue_valid,
    output filt_issue_t                    o_issue,

    // Egress credits
    input logic i_egress_credit,

    // Weight store
    input  bank_state_e                  i_bank_state     [BANKS],
    input  logic        [     JOB_W-1:0] i_bank_job       [BANKS],
    input  logic        [      TB_W-1:0] i_bank_t         [BANKS],
    output logic                         o_rd_open_valid,
    output logic        [    BANK_W-1:0] o_rd_open_bank,
    output logic                         o_load_valid,
    input  logic                         i_load_ready,
    output logic        [    BANK_W-1:0] o_load_bank,
    output logic        [      FB_W-1:0] o_load_f,
    output dir_e                         o_load_dir,
    output logic        [SWAP_SEQ_W-1:0] o_load_swaps,
    input  logic                         i_load_zero_valid,
    input  logic                         i_load_zero,
    input  logic                         i_load_done,
    output logic                         o_rd_close_valid,
    output logic        [    BANK_W-1:0] o_rd_close_bank,
    output logic                         o_free_job_valid,
    output logic        [     JOB_W-1:0] o_free_job,

    // Short streams
    output logic             o_stream_short_valid,
    output logic [JOB_W-1:0] o_stream_short_job
);

  // Fetch walk
  lm_seq_fetch u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_fetch_job      (o_fetch_job),
      .i_fetch          (i_fetch),
      .i_retire_valid   (i_retire_valid),
      .i_retire_job     (i_retire_job),
      .i_job_cancel     (i_job_cancel),
      .o_hreq_valid     (o_hreq_valid),
      .i_hreq_ready     (i_hreq_ready),
      .o_hreq_addr      (o_hreq_addr),
      .o_hreq_beats     (o_hreq_beats),
      .o_hreq_slot      (o_hreq_slot),
      .o_hreq_job       (o_hreq_job),
      .o_blk_valid      (o_blk_valid),
      .i_blk_ready      (i_blk_ready),
      .o_blk_info       (o_blk_info),
      .i_slot_free_valid(i_slot_free_valid),
      .i_slot_free      (i_slot_free),
      .i_blk_done_valid (i_blk_done_valid),
      .i_blk_done_info  (i_blk_done_info),
      .o_free_job_valid (o_free_job_valid),
      .o_free_job       (o_free_job)
  );

  // Filter, loads, banks and builds
  lm_seq_filt #(
      .BUILD_LEVEL(BUILD_LEVEL)
  ) u_filt (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_cancel        (i_job_cancel),
      .o_head_view_job     (o_head_view_job),
      .i_head_view         (i_head_view),
      .o_next_view_job     (o_next_view_job),
      .i_next_view         (i_next_view),
      .i_bld_req           (i_bld_req),
      .i_bld_len           (i_bld_len),
      .o_bld_grant         (o_bld_grant),
      .i_tag_valid         (i_tag_valid),
      .i_tag               (i_tag),
      .i_fifo_level        (i_fifo_level),
      .o_issue_valid       (o_issue_valid),
      .o_issue             (o_issue),
      .i_egress_credit     (i_egress_credit),
      .i_bank_state        (i_bank_state),
      .i_bank_job          (i_bank_job),
      .i_bank_t            (i_bank_t),
      .o_rd_open_valid     (o_rd_open_valid),
      .o_rd_open_bank      (o_rd_open_bank),
      .o_load_valid        (o_load_valid),
      .i_load_ready        (i_load_ready),
      .o_load_bank         (o_load_bank),
      .o_load_f            (o_load_f),
      .o_load_dir          (o_load_dir),
      .o_load_swaps        (o_load_swaps),
      .i_load_zero_valid   (i_load_zero_valid),
      .i_load_zero         (i_load_zero),
      .i_load_done         (i_load_done),
      .o_rd_close_valid    (o_rd_close_valid),
      .o_rd_close_bank     (o_rd_close_bank),
      .o_stream_short_valid(o_stream_short_valid),
      .o_stream_short_job  (o_stream_short_job)
  );

  // Assertions
`ifndef SYNTHESIS
  logic re_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      re_open_r <= 1'b0;
    end else if (o_issue_valid) begin
      re_open_r <= !o_issue.last;
    end
  end

  a_grant_between_res :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bld_grant |-> !re_open_r)
  else $error("lm_seq: build granted inside an RE");

  a_load_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid |-> i_bank_state[o_load_bank] == BANK_READING)
  else $error("lm_seq: load from bank %0d, which is not reading", o_load_bank);

  a_open_free_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_open_valid && o_free_job_valid |-> i_bank_job[o_rd_open_bank] != o_free_job)
  else $error("lm_seq: bank %0d opened for job %0d as the job is freed", $sampled(o_rd_open_bank),
      $sampled(o_free_job));

  a_short_from_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stream_short_valid |-> o_issue_valid && o_issue.first && o_issue.last && o_issue.pop)
  else $error("lm_seq: short stream reported without its end marker");
`endif

endmodule
