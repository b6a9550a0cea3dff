// Group stage of the MAC array and the four rows behind it, laid out as one hard block
//
// The group registers everything its rows take from the half stage and works out the row controls
// from its own copy of the beat and step pipelines, so filter beats, build steps, loads, swaps and
// drain requests reach the rows in the order they entered the array. Row results go out through a
// register, and a drain reads the accumulators here and leaves its lanes through a register, zero
// where another group supplies them, so the stages behind can merge groups with an OR. The group's
// place in the column comes in on i_group, tied by the parent, so one layout serves all four.
module lm_array_group
  import lm_pkg::*;
#(
    localparam int ROWS = ARRAY_GROUP_ROWS,
    localparam int GROUP_W = KIDX_W - $clog2(ARRAY_GROUP_ROWS)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [GROUP_W-1:0] i_group,

    // Filter beats
    input logic i_filt_valid,
    input dir_e i_filt_dir,
    input logic i_filt_half,
    input logic i_filt_first,
    input logic i_filt_last,
    input logic i_filt_marker,

    // Build steps
    input logic i_bld_valid,
    input logic i_bld_first,
    input logic i_bld_high,
    input logic i_bld_conj,

    // Operands and the active set
    input cplx16_t [LANES-1:0] i_op_data,
    input cplx16_t [ ROWS-1:0] i_row,
    input logic                i_active,

    // Weight load
    input logic                            i_load_valid,
    input logic    [KIDX_W-1:0]            i_load_row,
    input logic                            i_load_reg,
    input cplx16_t [ LANES-1:0]            i_load_data,
    input logic    [HALVES-1:0][EXP_W-1:0] i_load_exp,

    // Drain
    input logic              i_drain_valid,
    input logic              i_drain_mode,
    input logic [KIDX_W-1:0] i_drain_index,

    output cplx_acc_t [ ROWS-1:0][HALVES-1:0]            o_res,
    output logic      [ ROWS-1:0][HALVES-1:0][EXP_W-1:0] o_exp,
    output cplx_acc_t [LANES-1:0]                        o_drain_data
);

  localparam int STAGES = ARRAY_ROW_LAT;
  localparam int BUILD_STAGES = ARRAY_BLD_LAT - 1;
  localparam int HALF_LANES = LANES / HALVES;
  localparam int ROW_W = $clog2(ROWS);

  typedef struct packed {
    dir_e dir;
    logic half;
    logic first;
    logic last;
    logic marker;
  } beat_t;

  typedef struct packed {
    logic first;
    logic high;
    logic conj;
  } step_t;

  // Groups of one half take equal values, and so does the array's own beat pipeline. The registers
  // are marked keep so that synthesis does not join them across groups.
  (* keep *) logic [STAGES:1] filt_stage_r;
  (* keep *) logic [BUILD_STAGES:1] bld_stage_r;
  (* keep *) beat_t beat_r[STAGES-1:1];
  (* keep *) step_t step_r[BUILD_STAGES:1];
  (* keep *) cplx16_t [LANES-1:0] op_r;
  (* keep *) cplx16_t [ROWS-1:0] row_op_r;
  (* keep *) logic active_r;

  (* keep *) logic load_valid_r;
  (* keep *) logic [KIDX_W-1:0] load_row_r;
  (* keep *) logic load_reg_r;
  (* keep *) cplx16_t [LANES-1:0] load_data_r;
  (* keep *) logic [HALVES-1:0][EXP_W-1:0] load_exp_r;

  (* keep *) logic drain_valid_r;
  (* keep *) logic drain_mode_r;
  (* keep *) logic [KIDX_W-1:0] drain_index_r;

  logic [GROUP_W-1:0] group_r;

  logic bias_next;
  logic round_next;
  logic load_next;
  logic align_last;
  logic hold_first;
  cplx_acc_t [HALVES-1:0] row_res[ROWS];
  logic [HALVES-1:0][EXP_W-1:0] row_exp[ROWS];
  cplx_acc_t [LANES-1:0] row_acc[ROWS];
  cplx_acc_t [LANES-1:0] drain_word;
  cplx_acc_t [ROWS-1:0][HALVES-1:0] res_r;
  logic [ROWS-1:0][HALVES-1:0][EXP_W-1:0] exp_r;
  cplx_acc_t [LANES-1:0] drain_r;

  // The tie of i_group is static, so its register runs without reset and holds the group from the
  // first clock of the reset.
  always_ff @(posedge i_clk) begin
    group_r <= i_group;
  end

  // Group stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filt_stage_r <= '0;
      bld_stage_r <= '0;
      active_r <= 1'b0;
      load_valid_r <= 1'b0;
      drain_valid_r <= 1'b0;
    end else begin
      filt_stage_r <= {filt_stage_r[STAGES-1:1], i_filt_valid};
      bld_stage_r <= {bld_stage_r[BUILD_STAGES-1:1], i_bld_valid};
      active_r <= i_active;
      load_valid_r <= i_load_valid;
      drain_valid_r <= i_drain_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_filt_valid || i_bld_valid) begin
      op_r <= i_op_data;
    end
    if (i_bld_valid) begin
      row_op_r <= i_row;
    end
    if (i_load_valid) begin
      load_row_r  <= i_load_row;
      load_reg_r  <= i_load_reg;
      load_data_r <= i_load_data;
      load_exp_r  <= i_load_exp;
    end
    if (i_drain_valid) begin
      drain_mode_r  <= i_drain_mode;
      drain_index_r <= i_drain_index;
    end
  end

  // Beat and step pipelines
  always_ff @(posedge i_clk) begin
    if (i_filt_valid) begin
      beat_r[1] <= '{
          dir: i_filt_dir,
          half: i_filt_half,
          first: i_filt_first,
          last: i_filt_last,
          marker: i_filt_marker
      };
    end
    for (int s = 2; s < STAGES; s++) begin
      if (filt_stage_r[s-1]) begin
        beat_r[s] <= beat_r[s-1];
      end
    end
    if (i_bld_valid) begin
      step_r[1] <= '{first: i_bld_first, high: i_bld_high, conj: i_bld_conj};
    end
    for (int s = 2; s <= BUILD_STAGES; s++) begin
      if (bld_stage_r[s-1]) begin
        step_r[s] <= step_r[s-1];
      end
    end
  end

  // Build controls one cycle ahead of the cells
  // The accumulator is rounded for RHU(acc, 15) in the cycle before the first high step adds, which
  // is when that step is in stage 3. The step just ahead of it, if there is one, carries the
  // rounding bias through the combine stage.
  assign bias_next = bld_stage_r[1] && step_r[1].first && step_r[1].high && bld_stage_r[2];
  assign round_next = bld_stage_r[2] && step_r[2].first && step_r[2].high;
  assign load_next = bld_stage_r[3] && step_r[3].first && !step_r[3].high;

  // Uplink alignment controls
  assign align_last = filt_stage_r[6] && beat_r[6].dir == DIR_UL && beat_r[6].last
      && !beat_r[6].first && !beat_r[6].marker;
  assign hold_first = filt_stage_r[7] && beat_r[7].dir == DIR_UL && beat_r[7].first
      && !beat_r[7].last && !beat_r[7].marker;

  // Rows
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    lm_array_row u_row (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_load_en   (load_valid_r && load_row_r == {group_r, ROW_W'(r)}),
        .i_load_set  (!active_r),
        .i_load_reg  (load_reg_r),
        .i_load_data (load_data_r),
        .i_load_exp  (load_exp_r),
        .i_filt_stage(filt_stage_r),
        .i_bld_stage (bld_stage_r),
        .i_active    (active_r),
        .i_half      (beat_r[1].half),
        .i_op_data   (op_r),
        .i_row       (row_op_r[r]),
        .i_conj      (step_r[1].conj),
        .i_bias_next (bias_next),
        .i_round_next(round_next),
        .i_load_next (load_next),
        .i_ul5       (beat_r[5].dir == DIR_UL),
        .i_align_last(align_last),
        .i_hold_first(hold_first),
        .o_res       (row_res[r]),
        .o_exp       (row_exp[r]),
        .o_acc       (row_acc[r])
    );
  end

  // Results
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < ROWS; r++) begin
      res_r[r] <= row_res[r];
      exp_r[r] <= row_exp[r];
    end
  end

  assign o_res = res_r;
  assign o_exp = exp_r;

  // Drain select
  // Mode 0 takes one row, mode 1 columns 2 index and 2 index + 1 of every row. Lanes of rows in
  // other groups stay zero.
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      drain_word[n] = '0;
      if (drain_valid_r) begin
        if (drain_mode_r) begin
          if (GROUP_W'((n % HALF_LANES) / ROWS) == group_r) begin
            drain_word[n] = row_acc[(n%HALF_LANES)%ROWS][HALVES*drain_index_r+n/HALF_LANES];
          end
        end else if (drain_index_r[KIDX_W-1-:GROUP_W] == group_r) begin
          drain_word[n] = row_acc[drain_index_r[ROW_W-1:0]][n];
        end
      end
    end
  end

  // The drain register runs every cycle, so it is zero one cycle after reset or a drain.
  always_ff @(posedge i_clk) begin
    drain_r <= drain_word;
  end

  assign o_drain_data = drain_r;

  // Assertions
`ifndef SYNTHESIS
  logic settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= 1'b0;
    end else begin
      settle_r <= bld_stage_r[BUILD_STAGES];
    end
  end

  // A drain reads the accumulators in the group stage, so every step ahead of it must have left
  // the accumulator stage.
  a_drain_after_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_valid_r |-> !(|bld_stage_r || settle_r))
  else $error("lm_array_group %0d: drain during a build", group_r);
`endif

endmodule
