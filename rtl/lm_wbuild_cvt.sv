// Unsigned 32-bit integer to FP32, nearest even, scaled by 2^-shift, in two register stages
module lm_wbuild_cvt
  import lm_pkg::*;
(
    input  logic              i_clk,
    input  logic [      31:0] i_value,
    input  logic [NORM_W-1:0] i_shift,
    output logic [  FP_W-1:0] o_fp
);

  localparam int IN_W = 32;
  localparam int LZ_W = $clog2(IN_W + 1);
  localparam int FRAC_W = 23;
  localparam int MAN_W = FRAC_W + 1;
  localparam int SEXP_W = EXP_W + 3;
  localparam int BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // Stage 1: normalize
  logic [LZ_W-1:0] lead_zeros;
  logic [IN_W-1:0] normalized_r;
  logic signed [SEXP_W-1:0] exp_r;
  logic zero_r;

  always_comb begin
    lead_zeros = LZ_W'(IN_W);
    for (int i = 0; i < IN_W; i++) begin
      if (i_value[i]) lead_zeros = LZ_W'(IN_W - 1 - i);
    end
  end

  always_ff @(posedge i_clk) begin
    normalized_r <= i_value << lead_zeros;
    exp_r <= SEXP_W'(IN_W - 1 + BIAS) - SEXP_W'(lead_zeros) - SEXP_W'(i_shift);
    zero_r <= i_value == '0;
  end

  // Stage 2: round and pack
  logic round_up;
  logic [MAN_W:0] rounded;
  logic signed [SEXP_W-1:0] exp_rounded;
  logic [FP_W-1:0] fp_r;

  assign round_up = normalized_r[IN_W-MAN_W-1]
      && (normalized_r[IN_W-MAN_W-2:0] != '0 || normalized_r[IN_W-MAN_W]);
  assign rounded = {1'b0, normalized_r[IN_W-1-:MAN_W]} + (MAN_W + 1)'(round_up);
  assign exp_rounded = exp_r + SEXP_W'(rounded[MAN_W]);

  always_ff @(posedge i_clk) begin
    if (zero_r || exp_rounded <= 0) begin
      fp_r <= '0;
    end else if (exp_rounded >= SEXP_W'(EXP_MAX)) begin
      fp_r <= {1'b0, EXP_MAX, {FRAC_W{1'b0}}};
    end else begin
      fp_r <= {
        1'b0, exp_rounded[EXP_W-1:0], rounded[MAN_W] ? rounded[FRAC_W:1] : rounded[FRAC_W-1:0]
      };
    end
  end

  assign o_fp = fp_r;

endmodule
