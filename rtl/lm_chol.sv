// FP32 decomposition engine: G^-1 of every normalized, loaded Gram matrix
//
// Sixteen complex lanes work on four matrix contexts. The scheduler issues one group per cycle,
// and each step of a matrix is a scale group that forms the broadcast vector of row k of U and X,
// followed by update groups that give every position of the triangle its Cholesky update, its
// term of L^-1 or its term of X^H X. Pivots are checked and inverted by our own lm_sfu, a failed
// check restarts the matrix from its kept input with a larger loading, and inverses leave in
// entry order from a two-matrix output buffer.
module lm_chol
  import lm_pkg::*;
  import lm_chol_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job cancel bits
    input logic [JOBS-1:0] i_job_cancel,

    // Matrix in from lm_gram
    input  logic      i_mat_valid,
    output logic      o_mat_ready,
    input  logic      i_mat_first,
    input  logic      i_mat_last,
    input  blk_info_t i_mat_info,
    input  cplx_fp_t  i_mat_data,

    // G^-1 out to lm_wbuild
    output logic      o_inv_valid,
    input  logic      i_inv_ready,
    output logic      o_inv_first,
    output logic      o_inv_last,
    output blk_info_t o_inv_info,
    output cplx_fp_t  o_inv_data,

    // Status and counters
    output logic                    o_stat_valid,
    output logic        [JOB_W-1:0] o_stat_job,
    output stat_flags_t             o_stat_flags,
    output logic                    o_retry_inc,
    output logic                    o_fail_inc
);

  localparam int PIPE_STAGES = WRITE_STAGE - READ_STAGE;
  localparam int OPERAND_AT = OPERAND_STAGE - READ_STAGE - 1;
  localparam int SCALE_AT = SCALE_STAGE - READ_STAGE - 1;
  localparam int WRITE_AT = WRITE_STAGE - READ_STAGE - 1;
  localparam logic [SLOT_W-1:0] FIRST_MAC_SLOT = SLOT_W'(1);

  // Intake
  logic                        retire_room;
  logic      [   RETIRE_W-1:0] retire_tail;
  logic                        push_valid;
  blk_info_t                   push_info;
  logic      [        K_W-1:0] push_layers;
  logic                        push_zero;
  logic                        zero_done;
  logic      [   RETIRE_W-1:0] zero_retire;
  logic      [ KEPT_SLOTS-1:0] kept_release;
  logic      [ KEPT_SLOTS-1:0] kept_full;
  kept_cfg_t                   kept_cfg     [KEPT_SLOTS];
  logic      [ CHOL_LANES-1:0] kept_wen;
  logic      [KEPT_ADDR_W-1:0] kept_waddr;
  cplx_fp_t                    kept_wdata;

  // Matrix input slice, so that ready leaves a flop
  typedef struct packed {
    logic      first;
    logic      last;
    blk_info_t info;
    cplx_fp_t  data;
  } mat_beat_t;

  mat_beat_t mat_in;
  mat_beat_t mat;
  logic mat_valid;
  logic mat_ready;

  assign mat_in = '{first: i_mat_first, last: i_mat_last, info: i_mat_info, data: i_mat_data};

  lm_skid #(
      .WIDTH($bits(mat_beat_t))
  ) u_mat_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_mat_valid),
      .o_ready(o_mat_ready),
      .i_data (mat_in),
      .o_valid(mat_valid),
      .i_ready(mat_ready),
      .o_data (mat)
  );

  lm_chol_intake u_intake (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_cancel  (i_job_cancel),
      .i_mat_valid   (mat_valid),
      .o_mat_ready   (mat_ready),
      .i_mat_first   (mat.first),
      .i_mat_last    (mat.last),
      .i_mat_info    (mat.info),
      .i_mat_data    (mat.data),
      .i_retire_room (retire_room),
      .i_retire_tail (retire_tail),
      .o_push_valid  (push_valid),
      .o_push_info   (push_info),
      .o_push_layers (push_layers),
      .o_push_zero   (push_zero),
      .o_zero_done   (zero_done),
      .o_zero_retire (zero_retire),
      .i_kept_release(kept_release),
      .o_kept_full   (kept_full),
      .o_kept_cfg    (kept_cfg),
      .o_kept_wen    (kept_wen),
      .o_kept_waddr  (kept_waddr),
      .o_kept_wdata  (kept_wdata)
  );

  // Scheduler
  logic                 pivot_event_valid;
  logic     [CTX_W-1:0] pivot_event_ctx;
  logic                 pivot_event_pass;
  logic                 obuf_release;
  issue_t               issue;
  outcome_t             done;
  outcome_t             fail;

  lm_chol_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kept_full   (kept_full),
      .i_kept_cfg    (kept_cfg),
      .o_kept_release(kept_release),
      .i_pivot_valid (pivot_event_valid),
      .i_pivot_ctx   (pivot_event_ctx),
      .i_pivot_pass  (pivot_event_pass),
      .i_obuf_release(obuf_release),
      .o_issue       (issue),
      .o_done        (done),
      .o_fail        (fail),
      .o_retry_inc   (o_retry_inc),
      .o_fail_inc    (o_fail_inc)
  );

  // Group pipeline behind the read stage
  typedef struct packed {
    logic              valid;
    logic [CTX_W-1:0]  ctx;
    group_e            kind;
    logic [KIDX_W-1:0] step;
    logic [SLOT_W-1:0] slot;
    logic              last_step;
    logic              poison;
  } stage_t;

  stage_t pipe_r[PIPE_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < PIPE_STAGES; i++) begin
        pipe_r[i] <= '0;
      end
    end else begin
      pipe_r[0] <= '{
          valid: issue.valid,
          ctx: issue.ctx,
          kind: issue.kind,
          step: issue.step,
          slot: issue.slot,
          last_step: issue.last_step,
          poison: issue.poison
      };
      for (int i = 1; i < PIPE_STAGES; i++) begin
        pipe_r[i] <= pipe_r[i-1];
      end
    end
  end

  logic   [ CTX_W-1:0] operand_ctx;
  logic                scale_capture;
  logic   [ CTX_W-1:0] scale_ctx;
  logic   [LANE_W-1:0] scale_diag_lane;
  stage_t              write_group;

  assign operand_ctx = pipe_r[OPERAND_AT].ctx;
  assign scale_capture = pipe_r[SCALE_AT].valid && pipe_r[SCALE_AT].kind == GROUP_SCALE;
  assign scale_ctx = pipe_r[SCALE_AT].ctx;
  assign scale_diag_lane = {pipe_r[SCALE_AT].step[KIDX_W-2:0], 1'b0};
  assign write_group = pipe_r[WRITE_AT];

  // Broadcast vectors, one per context
  // Kept in flops at exactly the 4,096-bit limit, because a scale group writes any subset of the
  // 16 lanes of one context in a cycle and a RAM wrapper has a single write port. A fifth context,
  // more lanes or a wider word passes the limit, and would need a wrapper per lane.
  cplx_fp_t [CHOL_LANES-1:0] broadcast_r     [  CONTEXTS];
  cplx_fp_t [CHOL_LANES-1:0] broadcast_sel_r;
  logic     [      FP_W-1:0] rsqrt           [  CONTEXTS];
  logic     [CHOL_LANES-1:0] scale_valid;
  cplx_fp_t                  scale           [CHOL_LANES];

  always_ff @(posedge i_clk) begin
    broadcast_sel_r <= broadcast_r[issue.ctx];
    if (scale_capture) begin
      for (int l = 0; l < CHOL_LANES; l++) begin
        if (scale_valid[l]) begin
          broadcast_r[scale_ctx][l] <= scale[l];
        end
      end
    end
  end

  // Lanes
  logic     [ CHOL_LANES-1:0] update_valid;
  logic     [       FP_W-1:0] update_re    [CHOL_LANES];
  logic     [ CHOL_LANES-1:0] obuf_ren;
  logic     [OBUF_ADDR_W-1:0] obuf_raddr;
  cplx_fp_t                   obuf_rdata   [CHOL_LANES];

  for (genvar l = 0; l < CHOL_LANES; l++) begin : g_lane
    lm_chol_lane #(
        .LANE(l)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_issue       (issue),
        .i_broadcast   (broadcast_sel_r),
        .i_rsqrt       (rsqrt[operand_ctx]),
        .i_kept_wen    (kept_wen[l]),
        .i_kept_waddr  (kept_waddr),
        .i_kept_wdata  (kept_wdata),
        .i_obuf_ren    (obuf_ren[l]),
        .i_obuf_raddr  (obuf_raddr),
        .o_obuf_rdata  (obuf_rdata[l]),
        .o_scale_valid (scale_valid[l]),
        .o_scale       (scale[l]),
        .o_update_valid(update_valid[l]),
        .o_update_re   (update_re[l])
    );
  end

  // Pivots: d_0 from L0 in lane 0, d_(k+1) from M1 of step k in lane 2(k+1) mod 16
  logic                  pivot_first;
  logic                  pivot_next;
  logic [    KIDX_W-1:0] pivot_index;
  logic [    LANE_W-1:0] pivot_lane;
  logic                  thr_valid;
  logic [DIAG_LANES-1:0] thr_mask;
  logic [      FP_W-1:0] thr_data    [DIAG_LANES];

  assign pivot_first = write_group.valid && write_group.kind == GROUP_LOAD &&
      write_group.slot == '0;
  assign pivot_next = write_group.valid && write_group.kind == GROUP_MAC &&
      write_group.slot == FIRST_MAC_SLOT && !write_group.last_step;
  assign pivot_index = pivot_first ? '0 : write_group.step + 1'b1;
  assign pivot_lane = {pivot_index[KIDX_W-2:0], 1'b0};
  assign thr_valid = write_group.valid && write_group.kind == GROUP_LOAD;

  always_comb begin
    for (int h = 0; h < DIAG_LANES; h++) begin
      thr_mask[h] = update_valid[2*h];
      thr_data[h] = update_re[2*h];
    end
  end

  lm_chol_pivot u_pivot (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pivot_valid (pivot_first || pivot_next),
      .i_pivot_ctx   (write_group.ctx),
      .i_pivot_index (pivot_index),
      .i_pivot_first (pivot_first),
      .i_pivot_poison(write_group.poison),
      .i_pivot_value (update_re[pivot_lane]),
      .i_thr_valid   (thr_valid),
      .i_thr_ctx     (write_group.ctx),
      .i_thr_high    (write_group.slot[0]),
      .i_thr_mask    (thr_mask),
      .i_thr_data    (thr_data),
      .o_event_valid (pivot_event_valid),
      .o_event_ctx   (pivot_event_ctx),
      .o_event_pass  (pivot_event_pass),
      .o_rsqrt       (rsqrt)
  );

  // Retire queue and output
  lm_chol_drain u_drain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (push_valid),
      .i_push_info   (push_info),
      .i_push_layers (push_layers),
      .i_push_zero   (push_zero),
      .i_zero_done   (zero_done),
      .i_zero_retire (zero_retire),
      .o_room        (retire_room),
      .o_tail        (retire_tail),
      .i_done        (done),
      .i_fail        (fail),
      .o_obuf_ren    (obuf_ren),
      .o_obuf_raddr  (obuf_raddr),
      .i_obuf_rdata  (obuf_rdata),
      .o_obuf_release(obuf_release),
      .o_inv_valid   (o_inv_valid),
      .i_inv_ready   (i_inv_ready),
      .o_inv_first   (o_inv_first),
      .o_inv_last    (o_inv_last),
      .o_inv_info    (o_inv_info),
      .o_inv_data    (o_inv_data),
      .o_stat_valid  (o_stat_valid),
      .o_stat_job    (o_stat_job),
      .o_stat_flags  (o_stat_flags)
  );

  // Assertions
`ifndef SYNTHESIS
  a_pivot_lane_wrote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pivot_first || pivot_next |-> update_valid[pivot_lane])
  else $error("pivot lane %0d has no result", pivot_lane);

  a_scale_group_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scale_capture |-> scale_valid[scale_diag_lane])
  else $error("scale group without r_k in its diagonal lane");

  a_handshake_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inv_valid && !i_inv_ready |=> o_inv_valid && $stable(
      o_inv_data
  ) && $stable(
      o_inv_info
  ) && $stable(
      o_inv_first
  ) && $stable(
      o_inv_last
  ))
  else $error("o_inv beat changed while stalled");

  // Every block, a zero block included, leaves after its last input beat
  logic [7:0] blocks_in_r;
  logic [7:0] blocks_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocks_in_r  <= '0;
      blocks_out_r <= '0;
    end else begin
      if (i_mat_valid && o_mat_ready && i_mat_last) begin
        blocks_in_r <= blocks_in_r + 1'b1;
      end
      if (o_inv_valid && i_inv_ready && o_inv_first) begin
        blocks_out_r <= blocks_out_r + 1'b1;
      end
    end
  end

  a_block_out_after_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inv_valid && o_inv_first |-> blocks_in_r != blocks_out_r)
  else $error("block %0d leaves before its last input beat", blocks_out_r);
`endif

endmodule
