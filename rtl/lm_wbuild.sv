// Weight build: G^-1 to weight words, sideband and record
//
// lm_wbuild_post turns each block's G^-1 into gains or column scales, record values and the hi
// and lo build operands, which it leaves in a two-block operand store. lm_wbuild_build then runs
// the array passes of each antenna half, rounds the drained words into the weight store and
// writes the sideband, and lm_wbuild_exit sends the record and reports the block and job done.
// The three parts work on different blocks at the same time.
module lm_wbuild
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input job_cfg_t             i_job_cfg   [JOBS],
    input job_load_t            i_job_load  [JOBS],
    input job_addr_t            i_job_addr  [JOBS],
    input logic      [JOBS-1:0] i_job_cancel,

    // G^-1 from lm_chol
    input  logic      i_inv_valid,
    output logic      o_inv_ready,
    input  logic      i_inv_first,
    input  logic      i_inv_last,
    input  blk_info_t i_inv_info,
    input  cplx_fp_t  i_inv_data,

    // Array grant from lm_seq
    output logic                 o_bld_req,
    output logic [BLD_LEN_W-1:0] o_bld_len,
    input  logic                 i_bld_grant,

    // Array build and drain
    output logic                   o_bld_valid,
    output logic                   o_bld_first,
    output logic                   o_bld_high,
    output logic                   o_bld_conj,
    output cplx16_t   [ K_MAX-1:0] o_bld_row,
    output cplx16_t   [ LANES-1:0] o_bld_col,
    output logic                   o_drain_valid,
    output logic                   o_drain_mode,
    output logic      [KIDX_W-1:0] o_drain_index,
    input  logic                   i_drain_valid,
    input  cplx_acc_t [ LANES-1:0] i_drain_data,

    // H store read
    output logic                  o_hrd_valid,
    output logic [   HSLOT_W-1:0] o_hrd_slot,
    output logic [    KIDX_W-1:0] o_hrd_layer,
    output logic                  o_hrd_half,
    input  logic [ANT_DATA_W-1:0] i_hrd_data,

    // Weight store writes
    output logic                  o_wr_valid,
    output logic [     JOB_W-1:0] o_wr_job,
    output logic [      TB_W-1:0] o_wr_t,
    output logic [      FB_W-1:0] o_wr_f,
    output logic [   WADDR_W-1:0] o_wr_index,
    output logic [ANT_DATA_W-1:0] o_wr_data,
    output logic                  o_wr_tb_last,
    input  logic                  i_wr_ready,

    // Record writes through lm_dma
    output logic                  o_rwr_valid,
    input  logic                  i_rwr_ready,
    output logic [AXI_ADDR_W-1:0] o_rwr_addr,
    output logic [     JOB_W-1:0] o_rwr_job,
    output logic [  RECORD_W-1:0] o_rwr_data,
    input  logic                  i_rwr_done_valid,
    input  logic [     JOB_W-1:0] i_rwr_done_job,
    input  logic                  i_rwr_done_err,

    // Bookkeeping
    output logic                      o_slot_free_valid,
    output logic        [HSLOT_W-1:0] o_slot_free,
    output logic                      o_blk_done_valid,
    output blk_info_t                 o_blk_done_info,
    output logic                      o_wpath_done_valid,
    output logic        [  JOB_W-1:0] o_wpath_done_job,
    output logic                      o_stat_valid,
    output logic        [  JOB_W-1:0] o_stat_job,
    output stat_flags_t               o_stat_flags
);

  // Post-processing
  logic operand_wen;
  logic [OPERAND_ADDR_W-1:0] operand_waddr;
  logic [OPERAND_W-1:0] operand_wdata;
  logic operand_ren;
  logic [OPERAND_ADDR_W-1:0] operand_raddr;
  logic [OPERAND_W-1:0] operand_rdata;
  logic operand_free_valid;
  logic operand_free_bank;
  logic blk_valid;
  logic blk_ready;
  wb_ctx_t blk_ctx;
  wb_post_t blk_post;
  logic blk_operand_bank;

  lm_wbuild_post u_post (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_cfg           (i_job_cfg),
      .i_job_load          (i_job_load),
      .i_job_addr          (i_job_addr),
      .i_job_cancel        (i_job_cancel),
      .i_inv_valid         (i_inv_valid),
      .o_inv_ready         (o_inv_ready),
      .i_inv_first         (i_inv_first),
      .i_inv_last          (i_inv_last),
      .i_inv_info          (i_inv_info),
      .i_inv_data          (i_inv_data),
      .o_operand_wen       (operand_wen),
      .o_operand_waddr     (operand_waddr),
      .o_operand_wdata     (operand_wdata),
      .i_operand_free_valid(operand_free_valid),
      .i_operand_free_bank (operand_free_bank),
      .o_blk_valid         (blk_valid),
      .i_blk_ready         (blk_ready),
      .o_blk_ctx           (blk_ctx),
      .o_blk_post          (blk_post),
      .o_blk_operand_bank  (blk_operand_bank)
  );

  // Operand store, hi and lo words of every step for two blocks
  lm_ram_1r1w #(
      .DEPTH(OPERAND_DEPTH),
      .WIDTH(OPERAND_W)
  ) u_operand (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (operand_wen),
      .i_waddr(operand_waddr),
      .i_wdata(operand_wdata),
      .i_ren  (operand_ren),
      .i_raddr(operand_raddr),
      .o_rdata(operand_rdata)
  );

  // Build, drain and store writes
  logic exit_valid;
  logic exit_ready;
  blk_info_t exit_info;
  logic exit_record;
  logic exit_weak;
  logic [AXI_ADDR_W-1:0] exit_addr;
  logic [RECORD_W-1:0] exit_data;

  lm_wbuild_build u_build (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_cancel        (i_job_cancel),
      .i_blk_valid         (blk_valid),
      .o_blk_ready         (blk_ready),
      .i_blk_ctx           (blk_ctx),
      .i_blk_post          (blk_post),
      .i_blk_operand_bank  (blk_operand_bank),
      .o_operand_ren       (operand_ren),
      .o_operand_raddr     (operand_raddr),
      .i_operand_rdata     (operand_rdata),
      .o_operand_free_valid(operand_free_valid),
      .o_operand_free_bank (operand_free_bank),
      .o_bld_req           (o_bld_req),
      .o_bld_len           (o_bld_len),
      .i_bld_grant         (i_bld_grant),
      .o_bld_valid         (o_bld_valid),
      .o_bld_first         (o_bld_first),
      .o_bld_high          (o_bld_high),
      .o_bld_conj          (o_bld_conj),
      .o_bld_row           (o_bld_row),
      .o_bld_col           (o_bld_col),
      .o_drain_valid       (o_drain_valid),
      .o_drain_mode        (o_drain_mode),
      .o_drain_index       (o_drain_index),
      .i_drain_valid       (i_drain_valid),
      .i_drain_data        (i_drain_data),
      .o_hrd_valid         (o_hrd_valid),
      .o_hrd_slot          (o_hrd_slot),
      .o_hrd_layer         (o_hrd_layer),
      .o_hrd_half          (o_hrd_half),
      .i_hrd_data          (i_hrd_data),
      .o_wr_valid          (o_wr_valid),
      .o_wr_job            (o_wr_job),
      .o_wr_t              (o_wr_t),
      .o_wr_f              (o_wr_f),
      .o_wr_index          (o_wr_index),
      .o_wr_data           (o_wr_data),
      .o_wr_tb_last        (o_wr_tb_last),
      .i_wr_ready          (i_wr_ready),
      .o_slot_free_valid   (o_slot_free_valid),
      .o_slot_free         (o_slot_free),
      .o_exit_valid        (exit_valid),
      .i_exit_ready        (exit_ready),
      .o_exit_info         (exit_info),
      .o_exit_record       (exit_record),
      .o_exit_weak         (exit_weak),
      .o_exit_addr         (exit_addr),
      .o_exit_data         (exit_data)
  );

  // Records and completion
  lm_wbuild_exit u_exit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_exit_valid      (exit_valid),
      .o_exit_ready      (exit_ready),
      .i_exit_info       (exit_info),
      .i_exit_record     (exit_record),
      .i_exit_weak       (exit_weak),
      .i_exit_addr       (exit_addr),
      .i_exit_data       (exit_data),
      .o_rwr_valid       (o_rwr_valid),
      .i_rwr_ready       (i_rwr_ready),
      .o_rwr_addr        (o_rwr_addr),
      .o_rwr_job         (o_rwr_job),
      .o_rwr_data        (o_rwr_data),
      .i_rwr_done_valid  (i_rwr_done_valid),
      .i_rwr_done_job    (i_rwr_done_job),
      .i_rwr_done_err    (i_rwr_done_err),
      .o_blk_done_valid  (o_blk_done_valid),
      .o_blk_done_info   (o_blk_done_info),
      .o_wpath_done_valid(o_wpath_done_valid),
      .o_wpath_done_job  (o_wpath_done_job),
      .o_stat_valid      (o_stat_valid),
      .o_stat_job        (o_stat_job),
      .o_stat_flags      (o_stat_flags)
  );

  // Assertions
`ifndef SYNTHESIS
  // Every block that leaves has released its H slot exactly once
  logic slot_released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_released_r <= 1'b0;
    end else if (blk_valid && blk_ready) begin
      slot_released_r <= 1'b0;
    end else if (o_slot_free_valid) begin
      slot_released_r <= 1'b1;
    end
  end

  a_slot_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_free_valid |-> !slot_released_r)
  else $error("lm_wbuild: H slot released twice");

  a_slot_free_before_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exit_valid |-> slot_released_r || o_slot_free_valid)
  else $error("lm_wbuild: block left without releasing its H slot");
`endif

endmodule
