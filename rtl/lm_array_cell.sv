// One cell of the MAC array
//
// The cell multiplies a weight by an antenna or layer sample when filtering, and a G^-1 word by an
// H word when building. Both modes share the operand bus, the operand register, the four real
// multipliers and the complex combine, and only the build adds the product into the 40-bit
// accumulator. The weights sit in two sets of two registers. Loads write the set that is not active.
module lm_array_cell
  import lm_pkg::*;
#(
    localparam int PROD_W = 2 * SAMPLE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Weight load
    input logic    i_load_en,
    input logic    i_load_set,
    input logic    i_load_reg,
    input cplx16_t i_load_data,

    // Operand stage
    input logic    i_op_en,
    input logic    i_op_build,
    input logic    i_op_conj,
    input logic    i_active,
    input logic    i_half,
    input cplx16_t i_op_data,
    input cplx16_t i_row,

    // Product and combine stages
    input logic i_mul_en,
    input logic i_sum_en,
    input logic i_sum_bias,

    // Accumulator stage
    input logic i_acc_en,
    input logic i_acc_load,
    input logic i_acc_round,

    output logic signed [PROD_W-1:0] o_sum_re,
    output logic signed [PROD_W-1:0] o_sum_im,
    output cplx_acc_t                o_acc
);

  localparam int NEG_W = SAMPLE_W + 1;
  localparam int MUL_W = SAMPLE_W + NEG_W;
  localparam int ROUND_SHIFT = 15;
  localparam int ROUND_BIAS = 1 << (ROUND_SHIFT - 1);

  cplx16_t weight_r[2][2];
  cplx16_t weight;
  cplx16_t a_r;
  logic signed [SAMPLE_W-1:0] b_re_r;
  logic signed [NEG_W-1:0] b_im;
  logic signed [NEG_W-1:0] b_im_neg;
  logic signed [NEG_W-1:0] b_im_for_re_r;
  logic signed [NEG_W-1:0] b_im_for_im_r;
  logic signed [MUL_W-1:0] rr_r;
  logic signed [MUL_W-1:0] ii_r;
  logic signed [MUL_W-1:0] ir_r;
  logic signed [MUL_W-1:0] ri_r;
  logic signed [PROD_W-1:0] bias;
  logic signed [PROD_W-1:0] sum_re_r;
  logic signed [PROD_W-1:0] sum_im_r;
  logic carry_re;
  logic carry_im;
  logic signed [ACC_W-1:0] addend_re;
  logic signed [ACC_W-1:0] addend_im;
  logic signed [ACC_W-1:0] step_re;
  logic signed [ACC_W-1:0] step_im;
  logic signed [ACC_W-1:0] base_re;
  logic signed [ACC_W-1:0] base_im;
  cplx_acc_t acc_r;

  // Weight sets
  always_ff @(posedge i_clk) begin
    if (i_load_en) begin
      weight_r[i_load_set][i_load_reg] <= i_load_data;
    end
  end

  assign weight = weight_r[i_active][i_half];

  // Operands
  // The imaginary part of the second operand is kept in 17 bits with the sign that each product
  // needs, so the combine is two plain adds and -(-32768) still fits.
  // re = a.re b.re + a.im (-b.im)  and  im = a.im b.re + a.re b.im  for a b
  // re = a.re b.re + a.im b.im     and  im = a.im b.re + a.re (-b.im)  for a conj(b)
  assign b_im = NEG_W'(i_op_data.im);
  assign b_im_neg = -b_im;

  always_ff @(posedge i_clk) begin
    if (i_op_en) begin
      a_r <= i_op_build ? i_row : weight;
      b_re_r <= i_op_data.re;
      b_im_for_re_r <= i_op_conj ? b_im : b_im_neg;
      b_im_for_im_r <= i_op_conj ? b_im_neg : b_im;
    end
  end

  // Real products
  always_ff @(posedge i_clk) begin
    if (i_mul_en) begin
      rr_r <= a_r.re * b_re_r;
      ii_r <= a_r.im * b_im_for_re_r;
      ir_r <= a_r.im * b_re_r;
      ri_r <= a_r.re * b_im_for_im_r;
    end
  end

  // Complex combine
  // RHU(acc, 15) is (acc >>> 15) plus bit 14, or (acc + 2^14) >>> 15. When a build step is added
  // in the rounding cycle, that step carries 2^14 from here. When none is, the accumulator is only
  // shifted and bit 14 is added here to the first high step, which is in this stage then. The
  // accumulator add therefore has two operands and no control in front of it.
  assign bias = i_sum_bias ? PROD_W'(ROUND_BIAS) : '0;
  assign carry_re = i_acc_round && !i_acc_en && acc_r.re[ROUND_SHIFT-1];
  assign carry_im = i_acc_round && !i_acc_en && acc_r.im[ROUND_SHIFT-1];

  always_ff @(posedge i_clk) begin
    if (i_sum_en) begin
      sum_re_r <= PROD_W'(rr_r) + PROD_W'(ii_r) + bias + PROD_W'(carry_re);
      sum_im_r <= PROD_W'(ir_r) + PROD_W'(ri_r) + bias + PROD_W'(carry_im);
    end
  end

  assign o_sum_re  = sum_re_r;
  assign o_sum_im  = sum_im_r;

  // Accumulator
  assign addend_re = ACC_W'(sum_re_r);
  assign addend_im = ACC_W'(sum_im_r);
  assign step_re   = acc_r.re + addend_re;
  assign step_im   = acc_r.im + addend_im;

  always_comb begin
    if (i_acc_load) begin
      base_re = addend_re;
      base_im = addend_im;
    end else if (i_acc_en) begin
      base_re = step_re;
      base_im = step_im;
    end else begin
      base_re = acc_r.re;
      base_im = acc_r.im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_acc_round) begin
      acc_r.re <= base_re >>> ROUND_SHIFT;
      acc_r.im <= base_im >>> ROUND_SHIFT;
    end else if (i_acc_en) begin
      acc_r.re <= base_re;
      acc_r.im <= base_im;
    end
  end

  assign o_acc = acc_r;

  // Assertions
`ifndef SYNTHESIS
  a_load_with_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_load |-> i_acc_en)
  else $error("lm_array_cell: accumulator load without a build step");

  a_bias_with_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_bias |-> i_sum_en)
  else $error("lm_array_cell: rounding bias without a step in the combine stage");

  a_idle_round_before_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_round && !i_acc_en |-> i_sum_en)
  else $error("lm_array_cell: rounding carry without the first high step in the combine stage");

  a_build_operands_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_build |-> i_op_en)
  else $error("lm_array_cell: build operands without the operand enable");

  a_load_to_shadow_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_en && i_op_en && !i_op_build |-> i_load_set != i_active)
  else $error("lm_array_cell: load into the weight set that is being read");
`endif

endmodule
