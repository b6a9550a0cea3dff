// Weight build: G^-1 to weight words, sideband and record
//
// lm_wbuild_post turns each block's G^-1 into the hi and lo build operands, which it leaves in a
// two-block operand store, and on the downlink forms the spread of each column from the weights
// that lm_wbuild_energy forms from lm_gram's unloaded diagonal. lm_wbuild_build runs the array
// passes of each antenna half and drains the raw accumulators into the hold RAM.
// lm_wbuild_measure rounds them to the filter rows and measures them (through lm_wbuild_probe on
// the uplink), lm_wbuild_factor turns the sums into per-layer factors, and lm_wbuild_scale writes
// the store words, the sideband and the record, which lm_wbuild_exit sends on. Every stage works
// on a different block.
module lm_wbuild
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [JOBS-1:0] i_job_cancel,

    // G^-1 from lm_chol
    input  logic      i_inv_valid,
    output logic      o_inv_ready,
    input  logic      i_inv_first,
    input  logic      i_inv_last,
    input  blk_info_t i_inv_info,
    input  cplx_fp_t  i_inv_data,

    // Unloaded diagonal from lm_gram
    input logic       i_diag_valid,
    input diag_beat_t i_diag_beat,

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
  logic post_valid;
  logic post_ready;
  wb_ctx_t post_ctx;
  wb_post_t post_result;
  logic post_operand_bank;
  logic energy_start;
  logic energy_valid;
  logic energy_take;
  logic [K_MAX-1:0][FP_W-1:0] energy_w;

  assign energy_start = i_inv_valid && o_inv_ready && i_inv_first;

  lm_wbuild_energy u_energy (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_diag_valid(i_diag_valid),
      .i_diag_beat (i_diag_beat),
      .i_start     (energy_start),
      .i_start_info(i_inv_info),
      .o_w_valid   (energy_valid),
      .i_w_take    (energy_take),
      .o_w         (energy_w)
  );

  lm_wbuild_post u_post (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_cancel        (i_job_cancel),
      .i_inv_valid         (i_inv_valid),
      .o_inv_ready         (o_inv_ready),
      .i_inv_first         (i_inv_first),
      .i_inv_last          (i_inv_last),
      .i_inv_info          (i_inv_info),
      .i_inv_data          (i_inv_data),
      .i_w_valid           (energy_valid),
      .o_w_take            (energy_take),
      .i_w                 (energy_w),
      .o_operand_wen       (operand_wen),
      .o_operand_waddr     (operand_waddr),
      .o_operand_wdata     (operand_wdata),
      .i_operand_free_valid(operand_free_valid),
      .i_operand_free_bank (operand_free_bank),
      .o_blk_valid         (post_valid),
      .i_blk_ready         (post_ready),
      .o_blk_ctx           (post_ctx),
      .o_blk_post          (post_result),
      .o_blk_operand_bank  (post_operand_bank)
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

  // H read data. The words run from the pins to the probe's H buffers across the unit, so they
  // pass a register first, and both readers take them HRD_TRIP cycles after their request.
  logic [ANT_DATA_W-1:0] hrd_data_r;

  always_ff @(posedge i_clk) begin
    hrd_data_r <= i_hrd_data;
  end

  // Array passes and drain into the hold RAM
  logic build_hrd_valid;
  logic [HSLOT_W-1:0] build_hrd_slot;
  logic [KIDX_W-1:0] build_hrd_layer;
  logic build_hrd_half;
  logic hold_alloc_valid;
  logic hold_alloc_slot;
  logic hold_take;
  logic hold_wen;
  logic [HOLD_ADDR_W-1:0] hold_waddr;
  cplx_acc_t [LANES-1:0] hold_wdata;
  logic build_slot_free_valid;
  logic [HSLOT_W-1:0] build_slot_free;
  logic probe_start;
  logic probe_queue_ready;
  logic built_valid;
  logic built_ready;
  wb_blk_t built_blk;

  lm_wbuild_build u_build (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_cancel        (i_job_cancel),
      .i_blk_valid         (post_valid),
      .o_blk_ready         (post_ready),
      .i_blk_ctx           (post_ctx),
      .i_blk_post          (post_result),
      .i_blk_operand_bank  (post_operand_bank),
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
      .o_hrd_valid         (build_hrd_valid),
      .o_hrd_slot          (build_hrd_slot),
      .o_hrd_layer         (build_hrd_layer),
      .o_hrd_half          (build_hrd_half),
      .i_hrd_data          (hrd_data_r),
      .i_hold_valid        (hold_alloc_valid),
      .i_hold_slot         (hold_alloc_slot),
      .o_hold_take         (hold_take),
      .o_hold_wen          (hold_wen),
      .o_hold_waddr        (hold_waddr),
      .o_hold_wdata        (hold_wdata),
      .o_slot_free_valid   (build_slot_free_valid),
      .o_slot_free         (build_slot_free),
      .o_probe_start       (probe_start),
      .i_probe_room        (probe_queue_ready),
      .o_out_valid         (built_valid),
      .i_out_ready         (built_ready),
      .o_out_blk           (built_blk)
  );

  // Hold RAM
  logic hold_free_valid;
  logic hold_free_slot;
  logic scale_hold_ren;
  logic [HOLD_ADDR_W-1:0] scale_hold_raddr;
  logic scale_hold_grant;
  logic measure_hold_ren;
  logic [HOLD_ADDR_W-1:0] measure_hold_raddr;
  logic measure_hold_grant;
  cplx_acc_t [LANES-1:0] hold_rdata;

  lm_wbuild_hold u_hold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_alloc_valid  (hold_alloc_valid),
      .o_alloc_slot   (hold_alloc_slot),
      .i_alloc_take   (hold_take),
      .i_free_valid   (hold_free_valid),
      .i_free_slot    (hold_free_slot),
      .i_wen          (hold_wen),
      .i_waddr        (hold_waddr),
      .i_wdata        (hold_wdata),
      .i_scale_ren    (scale_hold_ren),
      .i_scale_raddr  (scale_hold_raddr),
      .o_scale_grant  (scale_hold_grant),
      .i_measure_ren  (measure_hold_ren),
      .i_measure_raddr(measure_hold_raddr),
      .o_measure_grant(measure_hold_grant),
      .o_rdata        (hold_rdata)
  );

  // Blocks waiting for the measurement, and probe starts of the built uplink blocks
  logic measure_in_valid;
  logic measure_in_ready;
  wb_blk_t measure_in_blk;
  logic [1:0] measure_in_count;
  logic [1:0] probe_count;
  logic probe_valid;
  logic probe_ready;
  logic [M_W-1:0] probe_m;
  logic [K_W-1:0] probe_k;
  logic [HSLOT_W-1:0] probe_slot;

  lm_fifo #(
      .WIDTH  ($bits(wb_blk_t)),
      .DEPTH  (2),
      .USE_RAM(1'b0)
  ) u_measure_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(built_valid),
      .o_ready(built_ready),
      .i_data (built_blk),
      .o_valid(measure_in_valid),
      .i_ready(measure_in_ready),
      .o_data (measure_in_blk),
      .o_count(measure_in_count)
  );

  // The build's block context shows on built_blk while the block is in the build
  lm_fifo #(
      .WIDTH  (M_W + K_W + HSLOT_W),
      .DEPTH  (2),
      .USE_RAM(1'b0)
  ) u_probe_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(probe_start),
      .o_ready(probe_queue_ready),
      .i_data ({built_blk.ctx.m, built_blk.ctx.k, built_blk.ctx.info.slot}),
      .o_valid(probe_valid),
      .i_ready(probe_ready),
      .o_data ({probe_m, probe_k, probe_slot}),
      .o_count(probe_count)
  );

  // Measurement
  logic row_valid;
  logic row_ready;
  cplx16_t [LANES-1:0] row_data;
  logic probe_hrd_valid;
  logic probe_hrd_ready;
  logic [HSLOT_W-1:0] probe_hrd_slot;
  logic [KIDX_W-1:0] probe_hrd_layer;
  logic probe_hrd_half;
  logic sum_valid;
  logic sum_ready;
  logic [KIDX_W-1:0] sum_layer;
  logic sum_last;
  logic signed [DIAG_W-1:0] sum_diag_re;
  logic signed [DIAG_W-1:0] sum_diag_im;
  logic [INTF_W-1:0] sum_intf;
  logic [POW_W-1:0] sum_norm;
  logic meas_valid;
  logic meas_ready;
  logic meas_last;
  logic [KIDX_W-1:0] meas_layer;
  dir_e meas_dir;
  logic meas_live;
  logic [31:0] meas_noise_var;
  logic signed [VEXP_W-1:0] meas_value_exp;
  logic signed [DIAG_W-1:0] meas_diag_re;
  logic signed [DIAG_W-1:0] meas_diag_im;
  logic [INTF_W-1:0] meas_intf;
  logic [POW_W-1:0] meas_pow;
  logic meas_faint;
  logic [FP_W-1:0] meas_spread;
  logic [FP_W-1:0] meas_gdiag;
  logic measure_slot_free_valid;
  logic [HSLOT_W-1:0] measure_slot_free;
  logic measured_valid;
  logic measured_ready;
  wb_blk_t measured_blk;

  lm_wbuild_measure u_measure (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_blk_valid      (measure_in_valid),
      .o_blk_ready      (measure_in_ready),
      .i_blk            (measure_in_blk),
      .o_hold_ren       (measure_hold_ren),
      .o_hold_raddr     (measure_hold_raddr),
      .i_hold_grant     (measure_hold_grant),
      .i_hold_rdata     (hold_rdata),
      .o_row_valid      (row_valid),
      .i_row_ready      (row_ready),
      .o_row_data       (row_data),
      .i_sum_valid      (sum_valid),
      .o_sum_ready      (sum_ready),
      .i_sum_layer      (sum_layer),
      .i_sum_last       (sum_last),
      .i_sum_diag_re    (sum_diag_re),
      .i_sum_diag_im    (sum_diag_im),
      .i_sum_intf       (sum_intf),
      .i_sum_norm       (sum_norm),
      .o_meas_valid     (meas_valid),
      .i_meas_ready     (meas_ready),
      .o_meas_last      (meas_last),
      .o_meas_layer     (meas_layer),
      .o_meas_dir       (meas_dir),
      .o_meas_live      (meas_live),
      .o_meas_noise_var (meas_noise_var),
      .o_meas_value_exp (meas_value_exp),
      .o_meas_diag_re   (meas_diag_re),
      .o_meas_diag_im   (meas_diag_im),
      .o_meas_intf      (meas_intf),
      .o_meas_pow       (meas_pow),
      .o_meas_faint     (meas_faint),
      .o_meas_spread    (meas_spread),
      .o_meas_gdiag     (meas_gdiag),
      .o_slot_free_valid(measure_slot_free_valid),
      .o_slot_free      (measure_slot_free),
      .o_out_valid      (measured_valid),
      .i_out_ready      (measured_ready),
      .o_out_blk        (measured_blk)
  );

  lm_wbuild_probe #(
      .DIAG_W  (DIAG_W),
      .INTF_W  (INTF_W),
      .ROWPOW_W(POW_W),
      .READ_LAT(HRD_TRIP)
  ) u_probe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_blk_valid  (probe_valid),
      .o_blk_ready  (probe_ready),
      .i_blk_m      (probe_m),
      .i_blk_k      (probe_k),
      .i_blk_slot   (probe_slot),
      .i_row_valid  (row_valid),
      .o_row_ready  (row_ready),
      .i_row_data   (row_data),
      .o_hrd_valid  (probe_hrd_valid),
      .i_hrd_ready  (probe_hrd_ready),
      .o_hrd_slot   (probe_hrd_slot),
      .o_hrd_layer  (probe_hrd_layer),
      .o_hrd_half   (probe_hrd_half),
      .i_hrd_data   (hrd_data_r),
      .o_sum_valid  (sum_valid),
      .i_sum_ready  (sum_ready),
      .o_sum_layer  (sum_layer),
      .o_sum_last   (sum_last),
      .o_sum_diag_re(sum_diag_re),
      .o_sum_diag_im(sum_diag_im),
      .o_sum_intf   (sum_intf),
      .o_sum_norm   (sum_norm)
  );

  // H store port: the build's reads come at fixed steps and keep priority over the probe's
  logic hrd_valid_r;
  logic [HSLOT_W-1:0] hrd_slot_r;
  logic [KIDX_W-1:0] hrd_layer_r;
  logic hrd_half_r;

  assign probe_hrd_ready = !build_hrd_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hrd_valid_r <= 1'b0;
    end else begin
      hrd_valid_r <= build_hrd_valid || probe_hrd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_hrd_valid) begin
      hrd_slot_r  <= build_hrd_slot;
      hrd_layer_r <= build_hrd_layer;
      hrd_half_r  <= build_hrd_half;
    end else begin
      hrd_slot_r  <= probe_hrd_slot;
      hrd_layer_r <= probe_hrd_layer;
      hrd_half_r  <= probe_hrd_half;
    end
  end

  assign o_hrd_valid = hrd_valid_r;
  assign o_hrd_slot  = hrd_slot_r;
  assign o_hrd_layer = hrd_layer_r;
  assign o_hrd_half  = hrd_half_r;

  // Factors
  logic fac_valid;
  logic fac_ready;
  logic fac_last;
  logic [KIDX_W-1:0] fac_layer;
  logic [23:0] fac_mant;
  logic signed [FEXP_W-1:0] fac_exp;
  logic fac_weak;
  logic fac_dead;
  logic [FP_W-1:0] fac_value;

  lm_wbuild_factor #(
      .DIAG_W    (DIAG_W),
      .INTF_W    (INTF_W),
      .POW_W     (POW_W),
      .SPREAD_EXP(DL_SPREAD_EXP)
  ) u_factor (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_meas_valid    (meas_valid),
      .o_meas_ready    (meas_ready),
      .i_meas_last     (meas_last),
      .i_meas_layer    (meas_layer),
      .i_meas_dir      (meas_dir),
      .i_meas_live     (meas_live),
      .i_meas_noise_var(meas_noise_var),
      .i_meas_value_exp(meas_value_exp),
      .i_meas_diag_re  (meas_diag_re),
      .i_meas_diag_im  (meas_diag_im),
      .i_meas_intf     (meas_intf),
      .i_meas_pow      (meas_pow),
      .i_meas_faint    (meas_faint),
      .i_meas_spread   (meas_spread),
      .i_meas_gdiag    (meas_gdiag),
      .o_fac_valid     (fac_valid),
      .i_fac_ready     (fac_ready),
      .o_fac_last      (fac_last),
      .o_fac_layer     (fac_layer),
      .o_fac_mant      (fac_mant),
      .o_fac_exp       (fac_exp),
      .o_fac_weak      (fac_weak),
      .o_fac_dead      (fac_dead),
      .o_fac_value     (fac_value)
  );

  // Blocks waiting for their factors and the store
  logic scale_in_valid;
  logic scale_in_ready;
  wb_blk_t scale_in_blk;
  logic [1:0] scale_in_count;

  lm_fifo #(
      .WIDTH  ($bits(wb_blk_t)),
      .DEPTH  (2),
      .USE_RAM(1'b0)
  ) u_scale_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(measured_valid),
      .o_ready(measured_ready),
      .i_data (measured_blk),
      .o_valid(scale_in_valid),
      .i_ready(scale_in_ready),
      .o_data (scale_in_blk),
      .o_count(scale_in_count)
  );

  // Scaling and store writes
  logic exit_valid;
  logic exit_ready;
  blk_info_t exit_info;
  logic exit_record;
  logic exit_weak;
  logic exit_dead;
  logic [AXI_ADDR_W-1:0] exit_addr;
  logic [RECORD_W-1:0] exit_data;

  lm_wbuild_scale u_scale (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_cancel     (i_job_cancel),
      .i_blk_valid      (scale_in_valid),
      .o_blk_ready      (scale_in_ready),
      .i_blk            (scale_in_blk),
      .i_fac_valid      (fac_valid),
      .o_fac_ready      (fac_ready),
      .i_fac_last       (fac_last),
      .i_fac_layer      (fac_layer),
      .i_fac_mant       (fac_mant),
      .i_fac_exp        (fac_exp),
      .i_fac_weak       (fac_weak),
      .i_fac_dead       (fac_dead),
      .i_fac_value      (fac_value),
      .o_hold_ren       (scale_hold_ren),
      .o_hold_raddr     (scale_hold_raddr),
      .i_hold_grant     (scale_hold_grant),
      .i_hold_rdata     (hold_rdata),
      .o_hold_free_valid(hold_free_valid),
      .o_hold_free_slot (hold_free_slot),
      .o_wr_valid       (o_wr_valid),
      .o_wr_job         (o_wr_job),
      .o_wr_t           (o_wr_t),
      .o_wr_f           (o_wr_f),
      .o_wr_index       (o_wr_index),
      .o_wr_data        (o_wr_data),
      .o_wr_tb_last     (o_wr_tb_last),
      .i_wr_ready       (i_wr_ready),
      .o_exit_valid     (exit_valid),
      .i_exit_ready     (exit_ready),
      .o_exit_info      (exit_info),
      .o_exit_record    (exit_record),
      .o_exit_weak      (exit_weak),
      .o_exit_dead      (exit_dead),
      .o_exit_addr      (exit_addr),
      .o_exit_data      (exit_data)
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
      .i_exit_dead       (exit_dead),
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

  // H slot releases. The build and the measurement each release at most one slot per block,
  // many cycles apart, so a release that meets one from the build waits a single cycle.
  logic slot_wait_r;
  logic [HSLOT_W-1:0] slot_wait_slot_r;
  logic slot_free_valid_r;
  logic [HSLOT_W-1:0] slot_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_wait_r <= 1'b0;
      slot_free_valid_r <= 1'b0;
    end else begin
      slot_free_valid_r <= build_slot_free_valid || slot_wait_r || measure_slot_free_valid;
      slot_wait_r <= build_slot_free_valid && (slot_wait_r || measure_slot_free_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_slot_free_valid) begin
      slot_free_r <= build_slot_free;
    end else if (slot_wait_r) begin
      slot_free_r <= slot_wait_slot_r;
    end else begin
      slot_free_r <= measure_slot_free;
    end
    if (!slot_wait_r) begin
      slot_wait_slot_r <= measure_slot_free;
    end
  end

  assign o_slot_free_valid = slot_free_valid_r;
  assign o_slot_free = slot_free_r;

  logic unused_counts;
  assign unused_counts = ^{measure_in_count, probe_count, scale_in_count};

  // Assertions
`ifndef SYNTHESIS
  // Every block releases its H slot exactly once, and before it leaves
  logic [HSLOTS-1:0] slot_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_held_r <= '0;
    end else begin
      for (int s = 0; s < HSLOTS; s++) begin
        if (post_valid && post_ready && post_ctx.info.slot == HSLOT_W'(s)) begin
          slot_held_r[s] <= 1'b1;
        end else if (o_slot_free_valid && o_slot_free == HSLOT_W'(s)) begin
          slot_held_r[s] <= 1'b0;
        end
      end
    end
  end

  a_slot_taken_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_valid && post_ready |-> !slot_held_r[post_ctx.info.slot])
  else $error("lm_wbuild: block arrived on an H slot that is still held");

  a_slot_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_free_valid |-> slot_held_r[o_slot_free])
  else $error("lm_wbuild: H slot released twice");

  a_slot_free_before_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exit_valid |-> !slot_held_r[exit_info.slot])
  else $error("lm_wbuild: block left without releasing its H slot");

  a_slot_wait_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_wait_r |-> !measure_slot_free_valid)
  else $error("lm_wbuild: H slot release overrun");

  // The store answers the job and t of the cycle before, so they must not move under a write,
  // and they move only when the scaling stage takes its next block
  logic [JOB_W+TB_W-1:0] wr_tag_r;
  logic wr_taken_r;
  logic wr_tag_known_r;
  logic wr_tag_moved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_taken_r <= 1'b0;
      wr_tag_known_r <= 1'b0;
    end else begin
      wr_taken_r <= scale_in_valid && scale_in_ready;
      wr_tag_known_r <= wr_tag_known_r || wr_taken_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_tag_r <= {o_wr_job, o_wr_t};
  end

  assign wr_tag_moved = wr_tag_known_r && {o_wr_job, o_wr_t} != wr_tag_r;

  a_wr_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> wr_tag_known_r && !wr_tag_moved)
  else $error("lm_wbuild: store write with a job or t that changed since the cycle before");

  a_wr_tag_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_tag_moved |-> wr_taken_r)
  else $error("lm_wbuild: store job or t changed within a block");

  a_probe_read_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      probe_hrd_valid && probe_hrd_ready |-> !build_hrd_valid)
  else $error("lm_wbuild: probe H read granted over the build");

  // The port answers a read HRD_LAT cycles after it leaves and hrd_data_r holds the word one cycle
  // later, which must be HRD_TRIP cycles after the build or the probe asked for it
  logic [HRD_LAT:0] hrd_word_line_r;
  logic [HRD_TRIP-1:0] hrd_request_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hrd_word_line_r <= '0;
      hrd_request_line_r <= '0;
    end else begin
      hrd_word_line_r <= {hrd_word_line_r[HRD_LAT-1:0], o_hrd_valid};
      hrd_request_line_r <= {
        hrd_request_line_r[HRD_TRIP-2:0], build_hrd_valid || probe_hrd_valid && probe_hrd_ready
      };
    end
  end

  a_hrd_trip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hrd_word_line_r[HRD_LAT] == hrd_request_line_r[HRD_TRIP-1])
  else $error("lm_wbuild: registered H word out of step with its request");
`endif

endmodule
