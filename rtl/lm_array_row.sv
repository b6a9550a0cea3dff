// One row of the MAC array: 32 cells, the row adder tree and the uplink exponent alignment
//
// The tree reduces the 32 cell products in two 4:1 stages to one sum per column half. On the
// downlink the two half sums leave as two antennas. On the uplink they are added, the first beat's
// sum of a two-beat RE is held, and on the last beat the two are aligned to the smaller exponent
// with round half up and added. The row's weight exponents, one per set, register and column
// half, are read with the operands and travel with the beat.
module lm_array_row
  import lm_pkg::*;
#(
    localparam int STAGES = ARRAY_ROW_LAT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Weight load
    input logic                            i_load_en,
    input logic                            i_load_set,
    input logic                            i_load_reg,
    input cplx16_t [ LANES-1:0]            i_load_data,
    input logic    [HALVES-1:0][EXP_W-1:0] i_load_exp,

    // Filter and build stage valids, stage 1 being the group stage in front of the row
    input logic [STAGES:1] i_filt_stage,
    input logic [ARRAY_BLD_LAT-1:1] i_bld_stage,

    // Operands and controls
    input logic                i_active,
    input logic                i_half,
    input cplx16_t [LANES-1:0] i_op_data,
    input cplx16_t             i_row,
    input logic                i_conj,
    input logic                i_bias_next,
    input logic                i_round_next,
    input logic                i_load_next,

    // Uplink flag at stage 5, and alignment controls at stages 6 and 7
    input logic i_ul5,
    input logic i_align_last,
    input logic i_hold_first,

    // Results at stage 8, and accumulators
    output cplx_acc_t [HALVES-1:0]            o_res,
    output logic      [HALVES-1:0][EXP_W-1:0] o_exp,
    output cplx_acc_t [ LANES-1:0]            o_acc
);

  localparam int PROD_W = 2 * SAMPLE_W + 1;
  localparam int GROUP = 4;
  localparam int GROUPS = LANES / GROUP;
  localparam int GROUP_W = PROD_W + 2;
  localparam int HALF_W = GROUP_W + 2;
  localparam int ROW_W = HALF_W + 1;
  localparam int WIDE_W = ACC_W + 1;
  localparam int DIFF_W = EXP_W + 1;
  localparam int SHIFT_AMOUNT_W = $clog2(ACC_W + 1);

  typedef struct packed {
    logic mul_en;
    logic sum_en;
    logic sum_bias;
    logic acc_en;
    logic acc_load;
    logic acc_round;
  } cell_ctrl_t;

  logic signed [PROD_W-1:0] sum_re[LANES];
  logic signed [PROD_W-1:0] sum_im[LANES];
  logic signed [GROUP_W-1:0] group_re_r[GROUPS];
  logic signed [GROUP_W-1:0] group_im_r[GROUPS];
  logic signed [HALF_W-1:0] half_re_r[HALVES];
  logic signed [HALF_W-1:0] half_im_r[HALVES];
  logic ul6_r;
  logic ul7_r;
  logic signed [ROW_W-1:0] lane0_re_r;
  logic signed [ROW_W-1:0] lane0_im_r;
  logic signed [HALF_W-1:0] lane1_re_r;
  logic signed [HALF_W-1:0] lane1_im_r;
  logic signed [ROW_W-1:0] held_re_r;
  logic signed [ROW_W-1:0] held_im_r;
  logic signed [EXP_W-1:0] held_exp_r;

  logic signed [EXP_W-1:0] exp_r[2][2][HALVES];
  logic [HALVES-1:0][EXP_W-1:0] exp_pipe_r[STAGES:2];

  logic signed [EXP_W-1:0] first_exp;
  logic signed [EXP_W-1:0] last_exp;
  logic signed [DIFF_W-1:0] diff;
  logic shift_any;
  logic shift_first;
  logic [SHIFT_AMOUNT_W-1:0] shift_amount;
  logic [SHIFT_AMOUNT_W-1:0] shift_less;
  logic signed [EXP_W-1:0] res_exp;
  logic use_held;
  logic shift_any_r;
  logic shift_first_r;
  logic [SHIFT_AMOUNT_W-1:0] shift_amount_r;
  logic [SHIFT_AMOUNT_W-1:0] shift_less_r;
  logic signed [EXP_W-1:0] res_exp_r;
  logic use_held_r;

  logic signed [WIDE_W-1:0] held_re;
  logic signed [WIDE_W-1:0] held_im;
  logic signed [WIDE_W-1:0] shift_in_re;
  logic signed [WIDE_W-1:0] shift_in_im;
  logic signed [WIDE_W-1:0] kept_re;
  logic signed [WIDE_W-1:0] kept_im;
  logic signed [WIDE_W-1:0] shifted_re;
  logic signed [WIDE_W-1:0] shifted_im;
  logic carry_re;
  logic carry_im;
  logic signed [ACC_W-1:0] aligned_re;
  logic signed [ACC_W-1:0] aligned_im;
  cplx_acc_t [HALVES-1:0] res_r;
  logic [HALVES-1:0][EXP_W-1:0] exp_out_r;

  // Cell stage controls and cells
  // Every group of four cells gets its own copies of the stage controls, registered one stage
  // ahead. The copies are marked keep because synthesis joins equal registers, and one register
  // would then drive the accumulator selects of the whole array.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    (* keep *)
    cell_ctrl_t ctrl_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctrl_r <= '0;
      end else begin
        ctrl_r.mul_en <= i_filt_stage[1] || i_bld_stage[1];
        ctrl_r.sum_en <= i_filt_stage[2] || i_bld_stage[2];
        ctrl_r.sum_bias <= i_bias_next;
        ctrl_r.acc_en <= i_bld_stage[3];
        ctrl_r.acc_load <= i_load_next;
        ctrl_r.acc_round <= i_round_next;
      end
    end

    for (genvar i = 0; i < GROUP; i++) begin : g_cell
      localparam int C = GROUP * g + i;

      lm_array_cell u_cell (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_load_en  (i_load_en),
          .i_load_set (i_load_set),
          .i_load_reg (i_load_reg),
          .i_load_data(i_load_data[C]),
          .i_op_en    (i_filt_stage[1] || i_bld_stage[1]),
          .i_op_build (i_bld_stage[1]),
          .i_op_conj  (i_bld_stage[1] && i_conj),
          .i_active   (i_active),
          .i_half     (i_half),
          .i_op_data  (i_op_data[C]),
          .i_row      (i_row),
          .i_mul_en   (ctrl_r.mul_en),
          .i_sum_en   (ctrl_r.sum_en),
          .i_sum_bias (ctrl_r.sum_bias),
          .i_acc_en   (ctrl_r.acc_en),
          .i_acc_load (ctrl_r.acc_load),
          .i_acc_round(ctrl_r.acc_round),
          .o_sum_re   (sum_re[C]),
          .o_sum_im   (sum_im[C]),
          .o_acc      (o_acc[C])
      );
    end
  end

  // Exponents
  always_ff @(posedge i_clk) begin
    if (i_load_en) begin
      exp_r[i_load_set][i_load_reg][0] <= i_load_exp[0];
      exp_r[i_load_set][i_load_reg][1] <= i_load_exp[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_filt_stage[1]) begin
      exp_pipe_r[2][0] <= exp_r[i_active][i_half][0];
      exp_pipe_r[2][1] <= exp_r[i_active][i_half][1];
    end
    for (int s = 3; s <= STAGES; s++) begin
      if (i_filt_stage[s-1]) begin
        exp_pipe_r[s] <= exp_pipe_r[s-1];
      end
    end
  end

  // Tree, groups of four columns
  always_ff @(posedge i_clk) begin
    if (i_filt_stage[4]) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_re_r[g] <= GROUP_W'(sum_re[GROUP*g]) + GROUP_W'(sum_re[GROUP*g+1])
            + GROUP_W'(sum_re[GROUP*g+2]) + GROUP_W'(sum_re[GROUP*g+3]);
        group_im_r[g] <= GROUP_W'(sum_im[GROUP*g]) + GROUP_W'(sum_im[GROUP*g+1])
            + GROUP_W'(sum_im[GROUP*g+2]) + GROUP_W'(sum_im[GROUP*g+3]);
      end
    end
  end

  // Tree, column halves
  always_ff @(posedge i_clk) begin
    if (i_filt_stage[5]) begin
      for (int h = 0; h < HALVES; h++) begin
        half_re_r[h] <= HALF_W'(group_re_r[GROUP*h]) + HALF_W'(group_re_r[GROUP*h+1])
            + HALF_W'(group_re_r[GROUP*h+2]) + HALF_W'(group_re_r[GROUP*h+3]);
        half_im_r[h] <= HALF_W'(group_im_r[GROUP*h]) + HALF_W'(group_im_r[GROUP*h+1])
            + HALF_W'(group_im_r[GROUP*h+2]) + HALF_W'(group_im_r[GROUP*h+3]);
      end
    end
  end

  // Row sum on the uplink, two antennas on the downlink
  // The direction is taken at stage 5 and held here, so that it selects the row sum from a register.
  always_ff @(posedge i_clk) begin
    if (i_filt_stage[5]) begin
      ul6_r <= i_ul5;
    end
    if (i_filt_stage[6]) begin
      ul7_r <= ul6_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_filt_stage[6]) begin
      if (ul6_r) begin
        lane0_re_r <= ROW_W'(half_re_r[0]) + ROW_W'(half_re_r[1]);
        lane0_im_r <= ROW_W'(half_im_r[0]) + ROW_W'(half_im_r[1]);
      end else begin
        lane0_re_r <= ROW_W'(half_re_r[0]);
        lane0_im_r <= ROW_W'(half_im_r[0]);
      end
      lane1_re_r <= half_re_r[1];
      lane1_im_r <= half_im_r[1];
    end
  end

  // First beat of a two-beat RE
  always_ff @(posedge i_clk) begin
    if (i_hold_first) begin
      held_re_r  <= lane0_re_r;
      held_im_r  <= lane0_im_r;
      held_exp_r <= exp_pipe_r[7][0];
    end
  end

  // Alignment shifts, worked out one stage early
  // The first beat's exponent is taken from stage 7 when that beat is still there, because the
  // held register is written only at the end of this cycle.
  assign first_exp = i_hold_first ? exp_pipe_r[7][0] : held_exp_r;
  assign last_exp = exp_pipe_r[6][0];
  assign diff = DIFF_W'(first_exp) - DIFF_W'(last_exp);

  // Only the sum with the larger exponent is shifted, by at most ACC_W, which already gives 0 or
  // -1 before rounding.
  always_comb begin
    shift_any = 1'b0;
    shift_first = 1'b0;
    shift_amount = '0;
    res_exp = last_exp;
    use_held = 1'b0;
    if (i_align_last) begin
      use_held = 1'b1;
      res_exp  = first_exp;
      if (diff > 0) begin
        shift_any = 1'b1;
        shift_first = 1'b1;
        shift_amount = SHIFT_AMOUNT_W'(diff > DIFF_W'(ACC_W) ? DIFF_W'(ACC_W) : diff);
        res_exp = last_exp;
      end else if (diff < 0) begin
        shift_any = 1'b1;
        shift_amount = SHIFT_AMOUNT_W'(-diff > DIFF_W'(ACC_W) ? DIFF_W'(ACC_W) : -diff);
      end
    end
  end

  assign shift_less = shift_any ? shift_amount - 1'b1 : '0;

  // Rounding select, reset so that no carry is added before the first aligned beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_any_r  <= 1'b0;
      shift_less_r <= '0;
    end else if (i_filt_stage[6]) begin
      shift_any_r  <= shift_any;
      shift_less_r <= shift_less;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_filt_stage[6]) begin
      shift_first_r <= shift_first;
      shift_amount_r <= shift_amount;
      res_exp_r <= res_exp;
      use_held_r <= use_held;
    end
  end

  // Round half up and add
  // RHU(x, d) is (x >>> d) plus bit d - 1 of x. The rounding bit is picked beside the shifter and
  // goes in as the carry of the final add. The shifter takes the held sum without its gate,
  // because shift_first_r implies use_held_r.
  assign held_re = use_held_r ? WIDE_W'(held_re_r) : '0;
  assign held_im = use_held_r ? WIDE_W'(held_im_r) : '0;
  assign shift_in_re = shift_first_r ? WIDE_W'(held_re_r) : WIDE_W'(lane0_re_r);
  assign shift_in_im = shift_first_r ? WIDE_W'(held_im_r) : WIDE_W'(lane0_im_r);
  assign kept_re = shift_first_r ? WIDE_W'(lane0_re_r) : held_re;
  assign kept_im = shift_first_r ? WIDE_W'(lane0_im_r) : held_im;
  assign shifted_re = shift_in_re >>> shift_amount_r;
  assign shifted_im = shift_in_im >>> shift_amount_r;

  // The rounding bit is read from the shifter's input widened to every value of the index, so an
  // index past bit 40 reads the sign instead of X. The shift is clamped to 40, so only a netlist
  // that powers up with a stray index ever reads there.
  logic signed [2**SHIFT_AMOUNT_W-1:0] round_src_re;
  logic signed [2**SHIFT_AMOUNT_W-1:0] round_src_im;

  assign round_src_re = (2 ** SHIFT_AMOUNT_W)'(shift_in_re);
  assign round_src_im = (2 ** SHIFT_AMOUNT_W)'(shift_in_im);
  assign carry_re = shift_any_r && round_src_re[shift_less_r];
  assign carry_im = shift_any_r && round_src_im[shift_less_r];
  assign aligned_re = ACC_W'(shifted_re + kept_re + WIDE_W'(carry_re));
  assign aligned_im = ACC_W'(shifted_im + kept_im + WIDE_W'(carry_im));

  // Results
  always_ff @(posedge i_clk) begin
    if (i_filt_stage[7]) begin
      if (ul7_r) begin
        res_r[0].re  <= aligned_re;
        res_r[0].im  <= aligned_im;
        exp_out_r[0] <= res_exp_r;
      end else begin
        res_r[0].re  <= ACC_W'(lane0_re_r);
        res_r[0].im  <= ACC_W'(lane0_im_r);
        exp_out_r[0] <= exp_pipe_r[7][0];
      end
      res_r[1].re  <= ACC_W'(lane1_re_r);
      res_r[1].im  <= ACC_W'(lane1_im_r);
      exp_out_r[1] <= exp_pipe_r[7][1];
    end
  end

  assign o_res = res_r;
  assign o_exp = exp_out_r;

  // Assertions
`ifndef SYNTHESIS
  // First beat of an uplink RE held and not yet aligned
  logic held_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (i_hold_first || i_align_last) begin
      held_valid_r <= !i_align_last;
    end
  end

  a_align_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_align_last |-> i_hold_first || held_valid_r)
  else $error("lm_array_row: second uplink beat aligned before the first was held");

  a_hold_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_first && !i_align_last |-> !held_valid_r)
  else $error("lm_array_row: first uplink beat held over an unaligned one");

  a_align_at_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_align_last |-> i_filt_stage[6] && ul6_r) and (i_hold_first |-> i_filt_stage[7] && ul7_r))
  else $error("lm_array_row: uplink alignment control without its beat");

  for (genvar s = 1; s < ARRAY_BLD_LAT; s++) begin : g_shared_stage
    a_build_or_filter :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_bld_stage[s] && i_filt_stage[s]))
    else $error("lm_array_row: build step and filter beat in stage %0d", s);
  end

  a_accumulator_controls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_load_next |-> i_bld_stage[3]) and (i_round_next |-> i_bld_stage[2])
      and (i_bias_next |-> i_bld_stage[1] && i_bld_stage[2]))
  else $error("lm_array_row: accumulator control without its build step");
`endif

endmodule
