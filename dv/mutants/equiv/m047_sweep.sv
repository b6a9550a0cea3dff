// m047: flags every FMA input of lm_sfu where halve() takes its flush branch and its result is used
module m047_sweep
  import lm_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_valid,
    input  logic            i_op,
    input  logic [FP_W-1:0] i_x,
    output logic            o_valid,
    output logic [    32:0] o_tag,
    output logic            o_halve_y0,
    output logic            o_halve_y1,
    output logic            o_flush_y0,
    output logic            o_flush_y1,
    output logic            o_wrong_y0,
    output logic            o_wrong_y1
);

  localparam int Y_DEPTH = 2 * FMA_LAT;
  localparam int OP_DEPTH = 5 * FMA_LAT;

  // The tag carries the input, so every result names the input it belongs to
  lm_sfu #(
      .TAG_W(33)
  ) u_sfu (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_op   (sfu_op_e'(i_op)),
      .i_x    (i_x),
      .i_tag  ({i_op, i_x}),
      .o_valid(o_valid),
      .o_y    (),
      .o_tag  (o_tag)
  );

  // FMA 3 and FMA 6 take halve() of y0 and y1 when the operation is the inverse square root
  logic [EXP_W-1:0] exp_y0;
  logic [EXP_W-1:0] exp_y1;

  assign exp_y0 = u_sfu.y0_line[Y_DEPTH][FP_W-2-:EXP_W];
  assign exp_y1 = u_sfu.y1_line[Y_DEPTH][FP_W-2-:EXP_W];
  assign o_halve_y0 = u_sfu.fma_valid[2] && u_sfu.rsqrt_line[2*FMA_LAT];
  assign o_halve_y1 = u_sfu.fma_valid[5] && u_sfu.rsqrt_line[OP_DEPTH];
  assign o_flush_y0 = o_halve_y0 && exp_y0 <= EXP_W'(1);
  assign o_flush_y1 = o_halve_y1 && exp_y1 <= EXP_W'(1);

  // Outside the flush branch the FMA must see the watched value with its exponent less one
  logic [FP_W-1:0] half_y0;
  logic [FP_W-1:0] half_y1;

  assign half_y0 = u_sfu.y0_line[Y_DEPTH] - {1'b0, EXP_W'(1), (FP_W - EXP_W - 1)'(0)};
  assign half_y1 = u_sfu.y1_line[Y_DEPTH] - {1'b0, EXP_W'(1), (FP_W - EXP_W - 1)'(0)};
  assign o_wrong_y0 = o_halve_y0 && !o_flush_y0 && u_sfu.fma_a[2] != half_y0;
  assign o_wrong_y1 = o_halve_y1 && !o_flush_y1 && u_sfu.fma_a[5] != half_y1;

endmodule
