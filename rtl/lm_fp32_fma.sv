// FP32 fused multiply-add, round to nearest even, flush to zero
//
// We compute a * b + c with one rounding in five register stages: partial products, product sum and
// addend alignment, add or subtract, normalize, round. The addend is placed in a 76-bit window
// above the product and shifted right, so the product never moves and nothing of it is lost.
// Subnormal inputs count as zeros, a result that IEEE 754 would round to a subnormal is flushed
// to a zero of its sign, and every NaN comes out as the canonical quiet NaN.
module lm_fp32_fma
  import lm_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_valid,
    input  logic [FP_W-1:0] i_a,
    input  logic [FP_W-1:0] i_b,
    input  logic [FP_W-1:0] i_c,
    output logic            o_valid,
    output logic [FP_W-1:0] o_result
);

  localparam int CORE_LAT = 5;
  localparam int PAD_LAT = FMA_LAT - CORE_LAT;

  localparam int FRAC_W = 23;
  localparam int MAN_W = FRAC_W + 1;
  localparam int HALF_W = MAN_W / 2;
  localparam int PART_W = MAN_W + HALF_W;
  localparam int PROD_W = 2 * MAN_W;
  localparam int ADDEND_LSB = PROD_W + 3;
  localparam int WIN_W = ADDEND_LSB + MAN_W + 1;
  localparam int ADDEND_W = WIN_W - 1;
  localparam int SUM_W = WIN_W + 1;
  localparam int ALIGN_W = 7;
  localparam int SHIFT_MAX = 76;
  localparam int EXT_W = ADDEND_W + SHIFT_MAX;
  localparam int LZ_W = 7;
  localparam int SEXP_W = 12;
  localparam int GUARD = WIN_W - MAN_W - 1;

  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam int EXP_INF = 255;

  // Window bit 0 sits at 2^(Ea + Eb - 47) when the addend fits, else at 2^(Ec - 74).
  localparam int PROD_BASE = 301;
  localparam int ADDEND_BASE = 201;
  localparam int SHIFT_OFFSET = 100;
  localparam int BIAS = 127;

  // Unpack and classify
  logic sign_a, sign_b, sign_c, sign_p;
  logic [EXP_W-1:0] exp_a, exp_b, exp_c;
  logic zero_a, zero_b, zero_c;
  logic inf_a, inf_b, inf_c;
  logic nan_a, nan_b, nan_c;
  logic [MAN_W-1:0] man_a, man_b, man_c;

  assign sign_a = i_a[FP_W-1];
  assign sign_b = i_b[FP_W-1];
  assign sign_c = i_c[FP_W-1];
  assign sign_p = sign_a ^ sign_b;
  assign exp_a  = i_a[FP_W-2-:EXP_W];
  assign exp_b  = i_b[FP_W-2-:EXP_W];
  assign exp_c  = i_c[FP_W-2-:EXP_W];

  assign zero_a = exp_a == '0;
  assign zero_b = exp_b == '0;
  assign zero_c = exp_c == '0;
  assign inf_a  = exp_a == EXP_MAX && i_a[FRAC_W-1:0] == '0;
  assign inf_b  = exp_b == EXP_MAX && i_b[FRAC_W-1:0] == '0;
  assign inf_c  = exp_c == EXP_MAX && i_c[FRAC_W-1:0] == '0;
  assign nan_a  = exp_a == EXP_MAX && i_a[FRAC_W-1:0] != '0;
  assign nan_b  = exp_b == EXP_MAX && i_b[FRAC_W-1:0] != '0;
  assign nan_c  = exp_c == EXP_MAX && i_c[FRAC_W-1:0] != '0;

  assign man_a  = zero_a ? '0 : {1'b1, i_a[FRAC_W-1:0]};
  assign man_b  = zero_b ? '0 : {1'b1, i_b[FRAC_W-1:0]};
  assign man_c  = zero_c ? '0 : {1'b1, i_c[FRAC_W-1:0]};

  // Special results
  logic            result_nan;
  logic            product_inf;
  logic            product_zero;
  logic            special_s0;
  logic [FP_W-1:0] special_value_s0;

  assign product_inf = inf_a || inf_b;
  assign product_zero = zero_a || zero_b;
  assign result_nan = nan_a || nan_b || nan_c || (inf_a && zero_b) || (inf_b && zero_a)
      || (product_inf && inf_c && sign_p != sign_c);

  always_comb begin
    special_s0 = 1'b1;
    if (result_nan) begin
      special_value_s0 = FP_QNAN;
    end else if (product_inf) begin
      special_value_s0 = {sign_p, EXP_MAX, {FRAC_W{1'b0}}};
    end else if (inf_c) begin
      special_value_s0 = {sign_c, EXP_MAX, {FRAC_W{1'b0}}};
    end else if (product_zero && zero_c) begin
      special_value_s0 = {sign_p && sign_c, {(FP_W - 1) {1'b0}}};
    end else if (product_zero) begin
      special_value_s0 = i_c;
    end else begin
      special_s0 = 1'b0;
      special_value_s0 = '0;
    end
  end

  // Exponents and addend shift
  // An addend that would sit higher is pinned to the top of the window. The product then stays
  // below half an ulp of the result, so its exact distance no longer matters.
  logic signed [ SEXP_W-1:0] shift_raw;
  logic signed [ SEXP_W-1:0] base_prod;
  logic signed [ SEXP_W-1:0] base_addend;
  logic                      addend_above;
  logic        [ALIGN_W-1:0] shift_s0;
  logic signed [ SEXP_W-1:0] base_s0;

  assign shift_raw = SEXP_W'(exp_a) + SEXP_W'(exp_b) - SEXP_W'(exp_c) - SEXP_W'(SHIFT_OFFSET);
  assign base_prod = SEXP_W'(exp_a) + SEXP_W'(exp_b) - SEXP_W'(PROD_BASE);
  assign base_addend = SEXP_W'(exp_c) - SEXP_W'(ADDEND_BASE);
  assign addend_above = shift_raw < 0 && !zero_c;

  always_comb begin
    if (addend_above) begin
      shift_s0 = '0;
      base_s0  = base_addend;
    end else begin
      shift_s0 = shift_raw > SEXP_W'(SHIFT_MAX) ? ALIGN_W'(SHIFT_MAX) : shift_raw[ALIGN_W-1:0];
      base_s0  = base_prod;
    end
  end

  // Stage 1: partial products
  logic [PART_W-1:0] part_lo_r, part_hi_r;
  logic [MAN_W-1:0] man_c_r;
  logic [ALIGN_W-1:0] shift_r;
  logic signed [SEXP_W-1:0] base_1_r;
  logic sign_p_1_r, sign_c_1_r;
  logic special_1_r;
  logic [FP_W-1:0] special_value_1_r;
  logic [CORE_LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      part_lo_r <= man_a * man_b[HALF_W-1:0];
      part_hi_r <= man_a * man_b[MAN_W-1:HALF_W];
      man_c_r <= man_c;
      shift_r <= shift_s0;
      base_1_r <= base_s0;
      sign_p_1_r <= sign_p;
      sign_c_1_r <= sign_c;
      special_1_r <= special_s0;
      special_value_1_r <= special_value_s0;
    end
  end

  // Stage 2: product sum and addend alignment
  logic [PROD_W-1:0] product;
  logic [EXT_W-1:0] addend_ext;
  logic [ADDEND_W-1:0] addend_aligned;

  assign product = PROD_W'(part_lo_r) + (PROD_W'(part_hi_r) << HALF_W);
  assign addend_ext = {man_c_r, {(EXT_W - MAN_W) {1'b0}}} >> shift_r;
  assign addend_aligned = {
    addend_ext[EXT_W-1-:ADDEND_W-1], addend_ext[SHIFT_MAX] || addend_ext[SHIFT_MAX-1:0] != '0
  };

  logic [PROD_W-1:0] product_r;
  logic [ADDEND_W-1:0] addend_r;
  logic signed [SEXP_W-1:0] base_2_r;
  logic sign_p_2_r, sign_c_2_r;
  logic special_2_r;
  logic [FP_W-1:0] special_value_2_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      product_r <= product;
      addend_r <= addend_aligned;
      base_2_r <= base_1_r;
      sign_p_2_r <= sign_p_1_r;
      sign_c_2_r <= sign_c_1_r;
      special_2_r <= special_1_r;
      special_value_2_r <= special_value_1_r;
    end
  end

  // Stage 3: add, or subtract both ways and keep the magnitude
  logic effective_sub;
  logic [SUM_W-1:0] product_win, addend_win;
  logic [SUM_W-1:0] sum_pc;
  logic [WIN_W-1:0] diff_cp;
  logic addend_larger;
  logic [WIN_W-1:0] magnitude;
  logic sign_sum;

  assign effective_sub = sign_p_2_r ^ sign_c_2_r;
  assign product_win = {{(SUM_W - PROD_W - 1) {1'b0}}, product_r, 1'b0};
  assign addend_win = {{(SUM_W - ADDEND_W) {1'b0}}, addend_r};
  assign sum_pc = product_win + (effective_sub ? ~addend_win : addend_win) + SUM_W'(effective_sub);
  assign diff_cp = WIN_W'(addend_win - product_win);
  assign addend_larger = effective_sub && sum_pc[SUM_W-1];
  assign magnitude = addend_larger ? diff_cp : sum_pc[WIN_W-1:0];
  assign sign_sum = addend_larger ? sign_c_2_r : sign_p_2_r;

  logic [WIN_W-1:0] magnitude_r;
  logic signed [SEXP_W-1:0] base_3_r;
  logic sign_3_r;
  logic special_3_r;
  logic [FP_W-1:0] special_value_3_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      magnitude_r <= magnitude;
      base_3_r <= base_2_r;
      sign_3_r <= sign_sum;
      special_3_r <= special_2_r;
      special_value_3_r <= special_value_2_r;
    end
  end

  // Stage 4: leading-zero count and normalize
  logic [LZ_W-1:0] lead_zeros;
  logic [WIN_W-1:0] normalized;
  logic signed [SEXP_W-1:0] exp_norm;
  logic sum_zero;

  always_comb begin
    lead_zeros = LZ_W'(WIN_W);
    for (int i = 0; i < WIN_W; i++) begin
      if (magnitude_r[i]) lead_zeros = LZ_W'(WIN_W - 1 - i);
    end
  end

  assign sum_zero   = magnitude_r == '0;
  assign normalized = magnitude_r << lead_zeros;
  assign exp_norm   = base_3_r + SEXP_W'(WIN_W - 1 + BIAS) - SEXP_W'(lead_zeros);

  logic [MAN_W-1:0] kept_r;
  logic guard_r, sticky_r;
  logic signed [SEXP_W-1:0] exp_4_r;
  logic sign_4_r;
  logic zero_4_r;
  logic special_4_r;
  logic [FP_W-1:0] special_value_4_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      kept_r <= normalized[WIN_W-1-:MAN_W];
      guard_r <= normalized[GUARD];
      sticky_r <= normalized[GUARD-1:0] != '0;
      exp_4_r <= exp_norm;
      sign_4_r <= sign_3_r;
      zero_4_r <= sum_zero;
      special_4_r <= special_3_r;
      special_value_4_r <= special_value_3_r;
    end
  end

  // Stage 5: round and pack
  logic round_up;
  logic [MAN_W:0] rounded;
  logic signed [SEXP_W-1:0] exp_rounded;
  logic [FP_W-1:0] result;

  assign round_up = guard_r && (sticky_r || kept_r[0]);
  assign rounded = {1'b0, kept_r} + (MAN_W + 1)'(round_up);
  assign exp_rounded = exp_4_r + SEXP_W'(rounded[MAN_W]);

  // Exponent -127 with an all-ones significand lies within half an ulp of 2^-126, so IEEE rounding
  // reaches the smallest normal there even when the unbounded rounding would not.
  always_comb begin
    if (special_4_r) begin
      result = special_value_4_r;
    end else if (zero_4_r) begin
      result = '0;
    end else if (exp_4_r > 0) begin
      if (exp_rounded >= SEXP_W'(EXP_INF)) begin
        result = {sign_4_r, EXP_MAX, {FRAC_W{1'b0}}};
      end else begin
        result = {sign_4_r, exp_rounded[EXP_W-1:0], rounded[FRAC_W-1:0]};
      end
    end else if (exp_4_r == 0 && kept_r == '1) begin
      result = {sign_4_r, EXP_W'(1), {FRAC_W{1'b0}}};
    end else begin
      result = {sign_4_r, {(FP_W - 1) {1'b0}}};
    end
  end

  logic [FP_W-1:0] result_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      result_r <= result;
    end
  end

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CORE_LAT-2:0], i_valid};
    end
  end

  // Latency padding
  logic [PAD_LAT:0] out_valid;
  logic [PAD_LAT:0][FP_W-1:0] out_result;

  assign out_valid[0]  = valid_r[CORE_LAT-1];
  assign out_result[0] = result_r;

  for (genvar i = 1; i <= PAD_LAT; i++) begin : g_pad
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid[i] <= 1'b0;
      end else begin
        out_valid[i] <= out_valid[i-1];
      end
    end

    always_ff @(posedge i_clk) begin
      out_result[i] <= out_result[i-1];
    end
  end

  assign o_valid  = out_valid[PAD_LAT];
  assign o_result = out_result[PAD_LAT];

  // Assertions
  if (FMA_LAT < CORE_LAT) begin : g_lat_check
    $error("lm_fp32_fma needs FMA_LAT >= %0d", CORE_LAT);
  end

  a_no_unknown_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_result));

endmodule
