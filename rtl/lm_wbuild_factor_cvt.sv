// Unsigned integer of any width to FP32, nearest even, in three register stages
module lm_wbuild_factor_cvt
  import lm_pkg::*;
#(
    parameter int IN_W = 82
) (
    input  logic            i_clk,
    input  logic [IN_W-1:0] i_value,
    output logic [FP_W-1:0] o_fp
);

  localparam int LZ_W = $clog2(IN_W + 1);
  localparam int FRAC_W = 23;
  localparam int MAN_W = FRAC_W + 1;
  localparam int WORK_W = IN_W > MAN_W + 1 ? IN_W : MAN_W + 2;
  localparam int BIAS = 127;

  // Stage 1: leading one
  logic [LZ_W-1:0] lead_zeros;
  logic [LZ_W-1:0] lead_zeros_r;
  logic [WORK_W-1:0] value_r;
  logic zero_r;

  always_comb begin
    lead_zeros = LZ_W'(IN_W);
    for (int i = 0; i < IN_W; i++) begin
      if (i_value[i]) lead_zeros = LZ_W'(IN_W - 1 - i);
    end
  end

  always_ff @(posedge i_clk) begin
    value_r <= {i_value, {(WORK_W - IN_W) {1'b0}}};
    lead_zeros_r <= lead_zeros;
    zero_r <= i_value == '0;
  end

  // Stage 2: normalize
  logic [WORK_W-1:0] normalized_r;
  logic [EXP_W-1:0] exp_r;
  logic zero_norm_r;

  always_ff @(posedge i_clk) begin
    normalized_r <= value_r << lead_zeros_r;
    exp_r <= EXP_W'(IN_W - 1 + BIAS) - EXP_W'(lead_zeros_r);
    zero_norm_r <= zero_r;
  end

  // Stage 3: round and pack
  logic round_up;
  logic [MAN_W:0] rounded;
  logic [EXP_W-1:0] exp_rounded;
  logic [FP_W-1:0] fp_r;

  assign round_up = normalized_r[WORK_W-MAN_W-1]
      && (normalized_r[WORK_W-MAN_W-2:0] != '0 || normalized_r[WORK_W-MAN_W]);
  assign rounded = {1'b0, normalized_r[WORK_W-1-:MAN_W]} + (MAN_W + 1)'(round_up);
  assign exp_rounded = exp_r + EXP_W'(rounded[MAN_W]);

  always_ff @(posedge i_clk) begin
    if (zero_norm_r) begin
      fp_r <= '0;
    end else begin
      fp_r <= {
        1'b0, exp_rounded[EXP_W-1:0], rounded[MAN_W] ? rounded[FRAC_W:1] : rounded[FRAC_W-1:0]
      };
    end
  end

  assign o_fp = fp_r;

  // The largest input stays below 2^127, so the exponent never reaches the infinity code
  if (IN_W > 127) begin : g_width_check
    $error("lm_wbuild_factor_cvt: IN_W above 127 can overflow FP32");
  end

endmodule
