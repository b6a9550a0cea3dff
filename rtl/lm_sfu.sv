// FP32 reciprocal and inverse square root by table seed and two Newton steps
//
// The first stage flushes x, looks up an 8-bit seed and sorts out the special inputs. Six FMAs in
// a chain then run two Newton steps of three operations each (t, e, y), and both operations share
// the chain: the reciprocal multiplies y by 1.0 where the inverse square root squares it, and
// scales e by y where the other scales it by y/2. Special results skip the chain and are merged at the output stage.
module lm_sfu
  import lm_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  sfu_op_e             i_op,
    input  logic    [ FP_W-1:0] i_x,
    input  logic    [TAG_W-1:0] i_tag,
    output logic                o_valid,
    output logic    [ FP_W-1:0] o_y,
    output logic    [TAG_W-1:0] o_tag
);

  localparam int FRAC_W = 23;
  localparam int INDEX_W = 6;
  localparam int SEED_FRAC_W = 7;
  localparam int SEXP_W = EXP_W + 2;
  localparam int BIAS = 127;
  localparam int RECIP_SEED_BASE = 2 * BIAS - 1;
  localparam int RSQRT_SEED_BASE = BIAS - 1;
  localparam int RECIP_FLUSH_EXP = 253;

  // Stage numbers: the seed is registered in stage 1, FMA n takes its inputs in stage
  // 1 + (n - 1) * FMA_LAT and the result is registered in stage OUT_STAGE.
  localparam int STEPS = 6;
  localparam int OUT_STAGE = STEPS * FMA_LAT + 2;
  localparam int PAD_LAT = SFU_LAT - OUT_STAGE;
  localparam int X_DEPTH = 4 * FMA_LAT;
  localparam int Y_DEPTH = 2 * FMA_LAT;
  localparam int OP_DEPTH = 5 * FMA_LAT;
  localparam int SIDE_DEPTH = STEPS * FMA_LAT;
  localparam int Y1_STAGE = 3 * FMA_LAT + 1;

  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // Special result kinds
  localparam int KIND_W = 2;
  localparam logic [KIND_W-1:0] SPECIAL_NONE = 2'd0;
  localparam logic [KIND_W-1:0] SPECIAL_ZERO = 2'd1;
  localparam logic [KIND_W-1:0] SPECIAL_INF = 2'd2;
  localparam logic [KIND_W-1:0] SPECIAL_NAN = 2'd3;

  // y / 2 by the exponent, flushed where it would be subnormal
  function automatic logic [FP_W-1:0] halve(input logic [FP_W-1:0] value);
    logic [EXP_W-1:0] exponent;
    exponent = value[FP_W-2-:EXP_W];
    if (exponent <= EXP_W'(1)) begin
      return {value[FP_W-1], {(FP_W - 1) {1'b0}}};
    end
    return {value[FP_W-1], exponent - EXP_W'(1), value[FRAC_W-1:0]};
  endfunction

  function automatic logic [FP_W-1:0] negate(input logic [FP_W-1:0] value);
    return {!value[FP_W-1], value[FP_W-2:0]};
  endfunction

  // Unpack and classify
  logic             sign_x;
  logic [EXP_W-1:0] exp_x;
  logic             zero_x;
  logic             inf_x;
  logic             nan_x;
  logic [ FP_W-1:0] x_flushed;

  assign sign_x = i_x[FP_W-1];
  assign exp_x = i_x[FP_W-2-:EXP_W];
  assign zero_x = exp_x == '0;
  assign inf_x = exp_x == EXP_MAX && i_x[FRAC_W-1:0] == '0;
  assign nan_x = exp_x == EXP_MAX && i_x[FRAC_W-1:0] != '0;
  assign x_flushed = zero_x ? {sign_x, {(FP_W - 1) {1'b0}}} : i_x;

  // Seed
  logic                          rsqrt;
  logic                          parity;
  logic                          seed_carry;
  logic        [SEED_FRAC_W-1:0] seed_frac;
  logic signed [     SEXP_W-1:0] exp_unbiased;
  logic signed [     SEXP_W-1:0] half_exp;
  logic        [      EXP_W-1:0] seed_exp;
  logic        [       FP_W-1:0] seed;

  assign rsqrt  = i_op == SFU_RSQRT;
  assign parity = rsqrt && !exp_x[0];

  lm_sfu_table u_table (
      .i_op    (i_op),
      .i_parity(parity),
      .i_index (i_x[FRAC_W-1-:INDEX_W]),
      .o_carry (seed_carry),
      .o_frac  (seed_frac)
  );

  // Exponent of x halved, rounded toward minus infinity
  assign exp_unbiased = SEXP_W'(exp_x) - SEXP_W'(BIAS);
  assign half_exp = exp_unbiased >>> 1;

  always_comb begin
    if (rsqrt) begin
      seed_exp = EXP_W'(SEXP_W'(RSQRT_SEED_BASE) + SEXP_W'(seed_carry) - half_exp);
      seed = {1'b0, seed_exp, seed_frac, {(FRAC_W - SEED_FRAC_W) {1'b0}}};
    end else begin
      seed_exp = EXP_W'(SEXP_W'(RECIP_SEED_BASE) + SEXP_W'(seed_carry) - SEXP_W'(exp_x));
      seed = {sign_x, seed_exp, seed_frac, {(FRAC_W - SEED_FRAC_W) {1'b0}}};
    end
  end

  // Special inputs
  logic [KIND_W-1:0] special;
  logic              special_sign;

  always_comb begin
    special_sign = sign_x;
    if (nan_x) begin
      special = SPECIAL_NAN;
    end else if (rsqrt) begin
      special_sign = 1'b0;
      if (zero_x) begin
        special = SPECIAL_INF;
      end else if (sign_x) begin
        special = SPECIAL_NAN;
      end else if (inf_x) begin
        special = SPECIAL_ZERO;
      end else begin
        special = SPECIAL_NONE;
      end
    end else if (zero_x) begin
      special = SPECIAL_INF;
    end else if (exp_x >= EXP_W'(RECIP_FLUSH_EXP)) begin
      special = SPECIAL_ZERO;
    end else begin
      special = SPECIAL_NONE;
    end
  end

  // Stage valids
  logic [SFU_LAT:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SFU_LAT-1:1], i_valid};
    end
  end

  // Delay lines, entry k holds stage k + 1
  logic [X_DEPTH:0][FP_W-1:0] x_line;
  logic [Y_DEPTH:0][FP_W-1:0] y0_line;
  logic [OP_DEPTH:0] rsqrt_line;
  logic [SIDE_DEPTH:0][TAG_W-1:0] tag_line;
  logic [SIDE_DEPTH:0][KIND_W-1:0] special_line;
  logic [SIDE_DEPTH:0] sign_line;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_line[0] <= x_flushed;
      y0_line[0] <= seed;
      rsqrt_line[0] <= rsqrt;
      tag_line[0] <= i_tag;
      special_line[0] <= special;
      sign_line[0] <= special_sign;
    end
    for (int k = 1; k <= X_DEPTH; k++) begin
      if (valid_r[k]) x_line[k] <= x_line[k-1];
    end
    for (int k = 1; k <= Y_DEPTH; k++) begin
      if (valid_r[k]) y0_line[k] <= y0_line[k-1];
    end
    for (int k = 1; k <= OP_DEPTH; k++) begin
      if (valid_r[k]) rsqrt_line[k] <= rsqrt_line[k-1];
    end
    for (int k = 1; k <= SIDE_DEPTH; k++) begin
      if (valid_r[k]) begin
        tag_line[k] <= tag_line[k-1];
        special_line[k] <= special_line[k-1];
        sign_line[k] <= sign_line[k-1];
      end
    end
  end

  // Newton chain
  logic [STEPS-1:0] fma_valid;
  logic [STEPS-1:0][FP_W-1:0] fma_a;
  logic [STEPS-1:0][FP_W-1:0] fma_b;
  logic [STEPS-1:0][FP_W-1:0] fma_c;
  logic [STEPS-1:0] fma_out_valid;
  logic [STEPS-1:0][FP_W-1:0] fma_result;
  logic [Y_DEPTH:1][FP_W-1:0] y1_line;

  // Step 1: t = y0 * (1 or y0), e = 1 - x t, y1 = (y0 or y0 / 2) e + y0
  assign fma_a[0] = y0_line[0];
  assign fma_b[0] = rsqrt_line[0] ? y0_line[0] : FP_ONE;
  assign fma_c[0] = FP_NEG_ZERO;

  assign fma_a[1] = negate(x_line[FMA_LAT]);
  assign fma_b[1] = fma_result[0];
  assign fma_c[1] = FP_ONE;

  assign fma_a[2] = rsqrt_line[2*FMA_LAT] ? halve(y0_line[Y_DEPTH]) : y0_line[Y_DEPTH];
  assign fma_b[2] = fma_result[1];
  assign fma_c[2] = y0_line[Y_DEPTH];

  // Step 2, the same on y1
  always_ff @(posedge i_clk) begin
    if (valid_r[Y1_STAGE]) y1_line[1] <= fma_result[2];
    for (int k = 2; k <= Y_DEPTH; k++) begin
      if (valid_r[Y1_STAGE+k-1]) y1_line[k] <= y1_line[k-1];
    end
  end

  assign fma_a[3] = fma_result[2];
  assign fma_b[3] = rsqrt_line[3*FMA_LAT] ? fma_result[2] : FP_ONE;
  assign fma_c[3] = FP_NEG_ZERO;

  assign fma_a[4] = negate(x_line[X_DEPTH]);
  assign fma_b[4] = fma_result[3];
  assign fma_c[4] = FP_ONE;

  assign fma_a[5] = rsqrt_line[OP_DEPTH] ? halve(y1_line[Y_DEPTH]) : y1_line[Y_DEPTH];
  assign fma_b[5] = fma_result[4];
  assign fma_c[5] = y1_line[Y_DEPTH];

  for (genvar n = 0; n < STEPS; n++) begin : g_fma
    assign fma_valid[n] = valid_r[n*FMA_LAT+1];

    lm_fp32_fma u_fma (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (fma_valid[n]),
        .i_a     (fma_a[n]),
        .i_b     (fma_b[n]),
        .i_c     (fma_c[n]),
        .o_valid (fma_out_valid[n]),
        .o_result(fma_result[n])
    );
  end

  // Output merge
  logic [KIND_W-1:0] special_out;
  logic              sign_out;
  logic [  FP_W-1:0] y_out;

  assign special_out = special_line[SIDE_DEPTH];
  assign sign_out = sign_line[SIDE_DEPTH];

  always_comb begin
    unique case (special_out)
      SPECIAL_ZERO: y_out = {sign_out, {(FP_W - 1) {1'b0}}};
      SPECIAL_INF: y_out = {sign_out, EXP_MAX, {FRAC_W{1'b0}}};
      SPECIAL_NAN: y_out = FP_QNAN;
      default: y_out = fma_result[STEPS-1];
    endcase
  end

  logic [PAD_LAT:0][ FP_W-1:0] y_line;
  logic [PAD_LAT:0][TAG_W-1:0] tag_out_line;

  always_ff @(posedge i_clk) begin
    if (valid_r[OUT_STAGE-1]) begin
      y_line[0] <= y_out;
      tag_out_line[0] <= tag_line[SIDE_DEPTH];
    end
    for (int k = 1; k <= PAD_LAT; k++) begin
      if (valid_r[OUT_STAGE+k-1]) begin
        y_line[k] <= y_line[k-1];
        tag_out_line[k] <= tag_out_line[k-1];
      end
    end
  end

  assign o_valid = valid_r[SFU_LAT];
  assign o_y = y_line[PAD_LAT];
  assign o_tag = tag_out_line[PAD_LAT];

  // Assertions
  if (PAD_LAT < 0) begin : g_lat_check
    $error("lm_sfu needs SFU_LAT >= %0d", OUT_STAGE);
  end

  for (genvar n = 0; n < STEPS; n++) begin : g_fma_check
    a_fma_in_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fma_out_valid[n] == valid_r[(n+1)*FMA_LAT+1]);
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_y, o_tag}));

endmodule
