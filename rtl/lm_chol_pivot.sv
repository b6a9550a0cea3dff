// Pivot checks and inverse square roots of the decomposition engine
//
// A pivot arrives in the write stage of the group that produced it. In the next cycle we compare
// it with 2^PIVOT_FLOOR_EXP on a first attempt, and with its loaded diagonal scaled by
// 2^RETRY_PIVOT_REL_EXP on a retry, and issue its inverse square root to our own lm_sfu, tagged
// with the context, unless the check fails. The result lands in the context's r register, where
// the scale group of the step picks it up.
module lm_chol_pivot
  import lm_pkg::*;
  import lm_chol_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pivot in the write stage
    input logic              i_pivot_valid,
    input logic [ CTX_W-1:0] i_pivot_ctx,
    input logic [KIDX_W-1:0] i_pivot_index,
    input logic              i_pivot_first,
    input logic              i_pivot_poison,
    input logic [  FP_W-1:0] i_pivot_value,

    // Loaded diagonals in the write stage of L0 and L1
    input logic                  i_thr_valid,
    input logic [     CTX_W-1:0] i_thr_ctx,
    input logic                  i_thr_high,
    input logic [DIAG_LANES-1:0] i_thr_mask,
    input logic [      FP_W-1:0] i_thr_data [DIAG_LANES],

    // Check result, one cycle after the write stage
    output logic             o_event_valid,
    output logic [CTX_W-1:0] o_event_ctx,
    output logic             o_event_pass,

    // Inverse square roots per context
    output logic [FP_W-1:0] o_rsqrt[CONTEXTS]
);

  localparam int FRAC_W = 23;
  localparam int MAG_W = FP_W - 1;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [EXP_W-1:0] FIRST_SHIFT = EXP_W'(-PIVOT_FLOOR_EXP);
  localparam logic [EXP_W-1:0] RETRY_SHIFT = EXP_W'(-RETRY_PIVOT_REL_EXP);
  localparam logic [MAG_W-1:0] TINY = MAG_W'(1);

  // Thresholds
  // Kept in flops (2,048 bits), because the loaded diagonals arrive up to eight at a time under a
  // mask and a RAM wrapper has a single write port. More than twice CONTEXTS x K_MAX passes the
  // 4,096-bit limit, and would need a wrapper per diagonal lane.
  logic [FP_W-1:0] thr_r[CONTEXTS][K_MAX];

  always_ff @(posedge i_clk) begin
    if (i_thr_valid) begin
      for (int h = 0; h < DIAG_LANES; h++) begin
        if (i_thr_mask[h]) begin
          thr_r[i_thr_ctx][{i_thr_high, 3'(h)}] <= i_thr_data[h];
        end
      end
    end
  end

  // Check stage
  logic                 valid_r;
  logic [    CTX_W-1:0] ctx_r;
  logic                 poison_r;
  logic                 retry_r;
  logic [     FP_W-1:0] value_r;
  logic [     FP_W-1:0] base_r;
  logic                 pass;
  logic                 retry;

  // Attempt of each context
  // We follow the attempts from our own check results rather than from the scheduler, because the
  // first pivot of the next attempt always comes after the failed check that caused it. A failed
  // check of the last attempt ends the matrix, so the next first pivot starts attempt 0.
  logic [ATTEMPT_W-1:0] attempt_r [CONTEXTS];
  logic [ CONTEXTS-1:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        attempt_r[c] <= '0;
      end
      pending_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (i_pivot_valid && i_pivot_first && i_pivot_ctx == CTX_W'(c)) begin
          attempt_r[c] <= pending_r[c] ? attempt_r[c] + 1'b1 : '0;
          pending_r[c] <= 1'b0;
        end else if (valid_r && !pass && ctx_r == CTX_W'(c)) begin
          pending_r[c] <= attempt_r[c] != ATTEMPT_W'(MAX_RETRIES);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_pivot_valid;
    end
  end

  // Threshold base
  // The first attempt compares with 1.0 rather than the pivot's own diagonal, because the largest
  // live diagonal is normalized to [1, 2] and a faint copy of another layer must fail too. On a
  // retry the first pivot is its own loaded diagonal, which is written in this same cycle.
  assign retry = i_pivot_first ? pending_r[i_pivot_ctx] : attempt_r[i_pivot_ctx] != '0;

  always_ff @(posedge i_clk) begin
    ctx_r <= i_pivot_ctx;
    poison_r <= i_pivot_poison;
    retry_r <= retry;
    value_r <= i_pivot_value;
    if (!retry) begin
      base_r <= FP_ONE;
    end else if (i_pivot_first) begin
      base_r <= i_pivot_value;
    end else begin
      base_r <= thr_r[i_pivot_ctx][i_pivot_index];
    end
  end

  // d >= 2^-20 (2^-9 of the loaded diagonal on a retry) and finite; a scaled threshold below the
  // normal range counts as the smallest positive number, which no normal d falls below
  logic [EXP_W-1:0] shift;
  logic [EXP_W-1:0] base_exp;
  logic [EXP_W-1:0] value_exp;
  logic             value_nan;
  logic             base_nan;
  logic [MAG_W-1:0] thr_mag;
  logic [MAG_W-1:0] value_mag;
  logic             value_sign;
  logic             thr_sign;
  logic             at_least;

  assign shift      = retry_r ? RETRY_SHIFT : FIRST_SHIFT;
  assign base_exp   = base_r[FP_W-2-:EXP_W];
  assign value_exp  = value_r[FP_W-2-:EXP_W];
  assign value_nan  = value_exp == EXP_MAX && value_r[FRAC_W-1:0] != '0;
  assign base_nan   = base_exp == EXP_MAX && base_r[FRAC_W-1:0] != '0;
  assign value_mag  = value_r[MAG_W-1:0];
  assign value_sign = value_r[FP_W-1];
  assign thr_sign   = base_r[FP_W-1];

  always_comb begin
    if (base_exp == '0) begin
      thr_mag = '0;
    end else if (base_exp == EXP_MAX) begin
      thr_mag = base_r[MAG_W-1:0];
    end else if (base_exp > shift) begin
      thr_mag = {base_exp - shift, base_r[FRAC_W-1:0]};
    end else begin
      thr_mag = TINY;
    end
  end

  always_comb begin
    if (value_nan || base_nan) begin
      at_least = 1'b0;
    end else if (value_mag == '0 && thr_mag == '0) begin
      at_least = 1'b1;
    end else if (!value_sign && !thr_sign) begin
      at_least = value_mag >= thr_mag;
    end else if (!value_sign && thr_sign) begin
      at_least = 1'b1;
    end else if (value_sign && !thr_sign) begin
      at_least = 1'b0;
    end else begin
      at_least = value_mag <= thr_mag;
    end
  end

  assign pass = poison_r || (at_least && value_exp != EXP_MAX);

  assign o_event_valid = valid_r;
  assign o_event_ctx = ctx_r;
  assign o_event_pass = pass;

  // Inverse square root
  logic             sfu_valid;
  logic [ FP_W-1:0] sfu_y;
  logic [CTX_W-1:0] sfu_tag;

  lm_sfu #(
      .TAG_W(CTX_W)
  ) u_sfu (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r && pass),
      .i_op   (SFU_RSQRT),
      .i_x    (value_r),
      .i_tag  (ctx_r),
      .o_valid(sfu_valid),
      .o_y    (sfu_y),
      .o_tag  (sfu_tag)
  );

  logic [FP_W-1:0] rsqrt_r[CONTEXTS];

  always_ff @(posedge i_clk) begin
    if (sfu_valid) begin
      rsqrt_r[sfu_tag] <= sfu_y;
    end
  end

  assign o_rsqrt = rsqrt_r;

  // Assertions
`ifndef SYNTHESIS
  logic [CONTEXTS-1:0] waiting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (valid_r && pass && ctx_r == CTX_W'(c)) begin
          waiting_r[c] <= 1'b1;
        end else if (sfu_valid && sfu_tag == CTX_W'(c)) begin
          waiting_r[c] <= 1'b0;
        end
      end
    end
  end

  a_one_rsqrt_per_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && pass |-> !waiting_r[ctx_r])
  else $error("context %0d: second inverse square root in flight", ctx_r);

  a_no_first_pivot_at_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && !pass && i_pivot_valid && i_pivot_first |-> i_pivot_ctx != ctx_r)
  else $error("context %0d: first pivot of an attempt while its previous check fails", ctx_r);

  a_rsqrt_was_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sfu_valid |-> waiting_r[sfu_tag])
  else $error("inverse square root for context %0d that was not asked for", sfu_tag);
`endif

endmodule
