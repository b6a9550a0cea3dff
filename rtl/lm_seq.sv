// Sequencer: H fetches for the weight path, and the array shared between builds and the filter
//
// The fetch walk runs ahead of the stream as far as the H slots allow. The filter side issues REs
// from the ingress head into the array, keeps the active and shadow weight sets loaded from the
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
    input job_state_e            i_job_state [JOBS],
    input job_cfg_t              i_job_cfg   [JOBS],
    input job_addr_t             i_job_addr  [JOBS],
    input logic       [JOBS-1:0] i_job_cancel,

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
    input  logic       i_bld_req,
    input  logic [5:0] i_bld_len,
    output logic       o_bld_grant,

    // Ingress head
    input  logic          i_beat_valid,
    output logic          o_beat_ready,
    input  logic          i_beat_half,
    input  logic          i_beat_first,
    input  logic          i_beat_last,
    input  re_tag_t       i_beat_tag,
    input  logic    [7:0] i_fifo_level,

    // Array filter controls
    output logic    o_filt_valid,
    output dir_e    o_filt_dir,
    output logic    o_filt_half,
    output logic    o_filt_first,
    output logic    o_filt_last,
    output logic    o_filt_swap,
    output re_tag_t o_filt_tag,
    input  logic    i_egress_room,

    // Weight store
    input  bank_state_e              i_bank_state     [BANKS],
    input  logic        [ JOB_W-1:0] i_bank_job       [BANKS],
    input  logic        [  TB_W-1:0] i_bank_t         [BANKS],
    output logic                     o_rd_open_valid,
    output logic        [BANK_W-1:0] o_rd_open_bank,
    output logic                     o_load_valid,
    input  logic                     i_load_ready,
    output logic        [BANK_W-1:0] o_load_bank,
    output logic        [  FB_W-1:0] o_load_f,
    output dir_e                     o_load_dir,
    input  logic                     i_load_zero_valid,
    input  logic                     i_load_zero,
    input  logic                     i_load_done,
    output logic                     o_rd_close_valid,
    output logic        [BANK_W-1:0] o_rd_close_bank,
    output logic                     o_free_job_valid,
    output logic        [ JOB_W-1:0] o_free_job,

    // Short streams
    output logic             o_stream_short_valid,
    output logic [JOB_W-1:0] o_stream_short_job
);

  // Fetch walk
  lm_seq_fetch u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_state      (i_job_state),
      .i_job_cfg        (i_job_cfg),
      .i_job_addr       (i_job_addr),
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
      .i_job_cfg           (i_job_cfg),
      .i_job_cancel        (i_job_cancel),
      .i_bld_req           (i_bld_req),
      .i_bld_len           (i_bld_len),
      .o_bld_grant         (o_bld_grant),
      .i_beat_valid        (i_beat_valid),
      .o_beat_ready        (o_beat_ready),
      .i_beat_half         (i_beat_half),
      .i_beat_first        (i_beat_first),
      .i_beat_last         (i_beat_last),
      .i_beat_tag          (i_beat_tag),
      .i_fifo_level        (i_fifo_level),
      .o_filt_valid        (o_filt_valid),
      .o_filt_dir          (o_filt_dir),
      .o_filt_half         (o_filt_half),
      .o_filt_first        (o_filt_first),
      .o_filt_last         (o_filt_last),
      .o_filt_swap         (o_filt_swap),
      .o_filt_tag          (o_filt_tag),
      .i_egress_room       (i_egress_room),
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
  logic [5:0] build_left_r;
  logic re_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_left_r <= '0;
      re_open_r <= 1'b0;
    end else begin
      if (o_bld_grant) begin
        build_left_r <= i_bld_len;
      end else if (build_left_r != '0) begin
        build_left_r <= build_left_r - 1'b1;
      end
      if (o_filt_valid) begin
        re_open_r <= !o_filt_last;
      end
    end
  end

  a_array_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_filt_valid && (o_bld_grant || build_left_r != '0)))
  else $error("lm_seq: filter issue while a build owns the array");

  a_grant_between_res :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bld_grant |-> !re_open_r)
  else $error("lm_seq: build granted inside an RE");

  a_pop_with_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_ready |-> i_beat_valid && o_filt_valid);

  a_load_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid |-> i_bank_state[o_load_bank] == BANK_READING)
  else $error("lm_seq: load from bank %0d, which is not reading", o_load_bank);

  a_short_from_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stream_short_valid |-> $past(
      o_filt_valid && o_filt_tag.marker && o_filt_tag.short_end
  ) && o_stream_short_job == $past(
      o_filt_tag.job
  ))
  else $error("lm_seq: short stream reported without its end marker");
`endif

endmodule
