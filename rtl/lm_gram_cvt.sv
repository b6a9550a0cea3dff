// Loaded Gram entry to FP32, round to nearest even, scaled by 2^-s
//
// Four stages: loading add, magnitude, normalize, round. The entry is at most 2^38 plus a 32-bit
// loading, so its FP32 exponent always lies between 127 - 38 and 127 + 39 and never leaves the
// normal range, and the scaling is a plain exponent subtract.
module lm_gram_cvt
  import lm_pkg::*;
(
    input  logic                     i_clk,
    input  logic signed [GRAM_W-1:0] i_value,
    input  logic        [      31:0] i_load,
    input  logic        [NORM_W-1:0] i_shift,
    output logic        [  FP_W-1:0] o_fp
);

  localparam int MANT_W = 24;
  localparam int LZ_W = $clog2(GRAM_W + 1);
  localparam int EXP_TOP = 127 + GRAM_W - 1;

  logic signed [GRAM_W-1:0] loaded_r;
  logic [NORM_W-1:0] shift_r;
  logic sign_r;
  logic [GRAM_W-1:0] magnitude_r;
  logic [NORM_W-1:0] magnitude_shift_r;
  logic [LZ_W-1:0] leading_zeros;
  logic norm_sign_r;
  logic norm_zero_r;
  logic [GRAM_W-1:0] normalized_r;
  logic [EXP_W-1:0] exponent_r;
  logic [MANT_W-1:0] mantissa;
  logic guard;
  logic sticky;
  logic round_up;
  logic [MANT_W:0] rounded;
  logic [EXP_W-1:0] exponent_rounded;
  logic [FP_W-1:0] fp_r;

  function automatic logic [LZ_W-1:0] count_leading_zeros(input logic [GRAM_W-1:0] value);
    count_leading_zeros = LZ_W'(GRAM_W);
    for (int bit_index = 0; bit_index < GRAM_W; bit_index++) begin
      if (value[bit_index]) begin
        count_leading_zeros = LZ_W'(GRAM_W - 1 - bit_index);
      end
    end
  endfunction

  // Loading
  always_ff @(posedge i_clk) begin
    loaded_r <= i_value + GRAM_W'(i_load);
    shift_r  <= i_shift;
  end

  // Magnitude
  always_ff @(posedge i_clk) begin
    sign_r <= loaded_r[GRAM_W-1];
    magnitude_r <= loaded_r[GRAM_W-1] ? GRAM_W'(-loaded_r) : GRAM_W'(loaded_r);
    magnitude_shift_r <= shift_r;
  end

  // Normalize
  assign leading_zeros = count_leading_zeros(magnitude_r);

  always_ff @(posedge i_clk) begin
    norm_sign_r  <= sign_r;
    norm_zero_r  <= magnitude_r == '0;
    normalized_r <= magnitude_r << leading_zeros;
    exponent_r   <= EXP_W'(EXP_TOP) - EXP_W'(leading_zeros) - EXP_W'(magnitude_shift_r);
  end

  // Round
  assign mantissa = normalized_r[GRAM_W-1-:MANT_W];
  assign guard = normalized_r[GRAM_W-1-MANT_W];
  assign sticky = |normalized_r[GRAM_W-2-MANT_W:0];
  assign round_up = guard && (sticky || mantissa[0]);
  assign rounded = {1'b0, mantissa} + (MANT_W + 1)'(round_up);
  assign exponent_rounded = exponent_r + EXP_W'(rounded[MANT_W]);

  always_ff @(posedge i_clk) begin
    if (norm_zero_r) begin
      fp_r <= '0;
    end else if (rounded[MANT_W]) begin
      fp_r <= {norm_sign_r, exponent_rounded, 23'd0};
    end else begin
      fp_r <= {norm_sign_r, exponent_rounded, rounded[MANT_W-2:0]};
    end
  end

  assign o_fp = fp_r;

endmodule
