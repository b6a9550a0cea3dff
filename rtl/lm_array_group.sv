// One group of the array column: four rows and one register stage of every chain, laid out as one
// hard block
//
// Everything the rows take comes in from the group before, is registered once and goes on to the
// next group from that register, so beats, steps, loads and swaps keep their order down the column.
// The result chain takes the same hop: we drop the first group's worth of places, move the rest
// down and put our own rows last, so the rows leave the last group in order. Drain requests run out
// to the last group on the forward chain and come back on the drain chain, where every group ORs in
// the lanes of its own rows, one cycle behind the request. The group's place comes in on i_group,
// tied by the parent, so one layout serves all four.
module lm_array_group
  import lm_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic [ARRAY_GROUP_W-1:0] i_group,

    // Filter beats
    input  logic    i_filt_valid,
    input  dir_e    i_filt_dir,
    input  logic    i_filt_half,
    input  logic    i_filt_first,
    input  logic    i_filt_last,
    input  re_tag_t i_filt_tag,
    output logic    o_filt_valid,
    output dir_e    o_filt_dir,
    output logic    o_filt_half,
    output logic    o_filt_first,
    output logic    o_filt_last,
    output re_tag_t o_filt_tag,

    // Build steps
    input  logic i_bld_valid,
    input  logic i_bld_first,
    input  logic i_bld_high,
    input  logic i_bld_conj,
    output logic o_bld_valid,
    output logic o_bld_first,
    output logic o_bld_high,
    output logic o_bld_conj,

    // Operands and the active set
    input  cplx16_t [LANES-1:0] i_op_data,
    input  cplx16_t [K_MAX-1:0] i_row,
    input  logic                i_active,
    output cplx16_t [LANES-1:0] o_op_data,
    output cplx16_t [K_MAX-1:0] o_row,
    output logic                o_active,

    // Weight load
    input  logic                            i_load_valid,
    input  logic                            i_load_set,
    input  logic    [KIDX_W-1:0]            i_load_row,
    input  logic                            i_load_reg,
    input  cplx16_t [ LANES-1:0]            i_load_data,
    input  logic    [HALVES-1:0][EXP_W-1:0] i_load_exp,
    input  logic    [GAIN_W-1:0]            i_load_gain,
    output logic                            o_load_valid,
    output logic                            o_load_set,
    output logic    [KIDX_W-1:0]            o_load_row,
    output logic                            o_load_reg,
    output cplx16_t [ LANES-1:0]            o_load_data,
    output logic    [HALVES-1:0][EXP_W-1:0] o_load_exp,
    output logic    [GAIN_W-1:0]            o_load_gain,

    // Drain requests on their way to the last group
    input  logic              i_request_valid,
    input  logic              i_request_mode,
    input  logic [KIDX_W-1:0] i_request_index,
    output logic              o_request_valid,
    output logic              o_request_mode,
    output logic [KIDX_W-1:0] o_request_index,

    // Result chain
    input  cplx_acc_t [K_MAX-1:0][HALVES-1:0]            i_res,
    input  logic      [K_MAX-1:0][HALVES-1:0][EXP_W-1:0] i_exp,
    output cplx_acc_t [K_MAX-1:0][HALVES-1:0]            o_res,
    output logic      [K_MAX-1:0][HALVES-1:0][EXP_W-1:0] o_exp,

    // Drain chain, from the next group back to the one before. The word trails its request by a
    // cycle.
    input  logic                     i_drain_valid,
    input  logic                     i_drain_mode,
    input  logic      [KIDX_W-1:0]   i_drain_index,
    input  cplx_acc_t [ LANES-1:0]   i_drain_data,
    output logic                     o_drain_valid,
    output logic                     o_drain_mode,
    output logic      [KIDX_W-1:0]   o_drain_index,
    output cplx_acc_t [ LANES-1:0]   o_drain_data
);

  localparam int ROWS = ARRAY_GROUP_ROWS;
  localparam int STAGES = ARRAY_ROW_LAT;
  localparam int BUILD_STAGES = ARRAY_BLD_LAT - 1;
  localparam int HALF_LANES = LANES / HALVES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int OTHER_ROWS = K_MAX - ROWS;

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

  // Chain stage
  // A group's stage registers hold the same values as a later stage of the group before it, so
  // they are marked keep, or synthesis of the whole array could drive one group from the other's
  // pipeline across the block edge.
  (* keep *) logic [STAGES:1] filt_stage_r;
  (* keep *) logic [BUILD_STAGES:1] bld_stage_r;
  (* keep *) beat_t beat_r[STAGES-1:1];
  (* keep *) re_tag_t tag_r;
  (* keep *) step_t step_r[BUILD_STAGES:1];
  (* keep *) cplx16_t [LANES-1:0] op_r;
  (* keep *) cplx16_t [K_MAX-1:0] row_op_r;
  (* keep *) logic active_r;

  (* keep *) logic load_valid_r;
  (* keep *) logic load_set_r;
  (* keep *) logic [KIDX_W-1:0] load_row_r;
  (* keep *) logic load_reg_r;
  (* keep *) cplx16_t [LANES-1:0] load_data_r;
  (* keep *) logic [HALVES-1:0][EXP_W-1:0] load_exp_r;
  (* keep *) logic [GAIN_W-1:0] load_gain_r;

  (* keep *) logic request_valid_r;
  (* keep *) logic request_mode_r;
  (* keep *) logic [KIDX_W-1:0] request_index_r;

  logic [ARRAY_GROUP_W-1:0] group_r;

  logic bias_next;
  logic round_next;
  logic load_next;
  logic align_last;
  logic hold_first;
  cplx_acc_t [HALVES-1:0] row_res[ROWS];
  logic [HALVES-1:0][EXP_W-1:0] row_exp[ROWS];
  cplx_acc_t [LANES-1:0] row_acc[ROWS];
  cplx_acc_t [K_MAX-1:0][HALVES-1:0] res_r;
  logic [K_MAX-1:0][HALVES-1:0][EXP_W-1:0] exp_r;
  logic [LANES-1:0] own_mask;
  cplx_acc_t [LANES-1:0] own_lanes;
  logic drain_valid_r;
  logic drain_mode_r;
  logic [KIDX_W-1:0] drain_index_r;
  cplx_acc_t [LANES-1:0] drain_data_r;

  // The tie of i_group is static, so its register runs without reset and holds the group from the
  // first clock of the reset.
  always_ff @(posedge i_clk) begin
    group_r <= i_group;
  end

  // Chain stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filt_stage_r <= '0;
      bld_stage_r <= '0;
      active_r <= 1'b0;
      load_valid_r <= 1'b0;
      request_valid_r <= 1'b0;
    end else begin
      filt_stage_r <= {filt_stage_r[STAGES-1:1], i_filt_valid};
      bld_stage_r <= {bld_stage_r[BUILD_STAGES-1:1], i_bld_valid};
      active_r <= i_active;
      load_valid_r <= i_load_valid;
      request_valid_r <= i_request_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_filt_valid) begin
      tag_r <= i_filt_tag;
    end
    if (i_filt_valid || i_bld_valid) begin
      op_r <= i_op_data;
    end
    if (i_bld_valid) begin
      row_op_r <= i_row;
    end
    if (i_load_valid) begin
      load_set_r  <= i_load_set;
      load_row_r  <= i_load_row;
      load_reg_r  <= i_load_reg;
      load_data_r <= i_load_data;
      load_exp_r  <= i_load_exp;
      load_gain_r <= i_load_gain;
    end
    if (i_request_valid) begin
      request_mode_r  <= i_request_mode;
      request_index_r <= i_request_index;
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
          marker: i_filt_tag.marker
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

  // On to the next group
  // Row operands move down by one group's worth of places, so the next group finds its own rows
  // first. Ours go round to the end, which keeps every output on a register.
  assign o_filt_valid = filt_stage_r[1];
  assign o_filt_dir = beat_r[1].dir;
  assign o_filt_half = beat_r[1].half;
  assign o_filt_first = beat_r[1].first;
  assign o_filt_last = beat_r[1].last;
  assign o_filt_tag = tag_r;
  assign o_bld_valid = bld_stage_r[1];
  assign o_bld_first = step_r[1].first;
  assign o_bld_high = step_r[1].high;
  assign o_bld_conj = step_r[1].conj;
  assign o_op_data = op_r;
  assign o_row = {row_op_r[ROWS-1:0], row_op_r[K_MAX-1:ROWS]};
  assign o_active = active_r;
  assign o_load_valid = load_valid_r;
  assign o_load_set = load_set_r;
  assign o_load_row = load_row_r;
  assign o_load_reg = load_reg_r;
  assign o_load_data = load_data_r;
  assign o_load_exp = load_exp_r;
  assign o_load_gain = load_gain_r;
  assign o_request_valid = request_valid_r;
  assign o_request_mode = request_mode_r;
  assign o_request_index = request_index_r;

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
        .i_load_set  (load_set_r),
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

  // Result chain
  // Our rows' results come out in the cycle in which the chain brings the results of the group
  // before, because our operands arrived one hop after its own.
  always_ff @(posedge i_clk) begin
    res_r[OTHER_ROWS-1:0] <= i_res[K_MAX-1:ROWS];
    exp_r[OTHER_ROWS-1:0] <= i_exp[K_MAX-1:ROWS];
    for (int r = 0; r < ROWS; r++) begin
      res_r[OTHER_ROWS+r] <= row_res[r];
      exp_r[OTHER_ROWS+r] <= row_exp[r];
    end
  end

  assign o_res = res_r;
  assign o_exp = exp_r;

  // Drain requests
  // The request is registered before it selects, because the select is the longest path of the
  // group and must start from a flop. The word of the group after comes in one cycle behind its
  // request, in the cycle in which we read our own lanes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_valid_r <= 1'b0;
    end else begin
      drain_valid_r <= i_drain_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_drain_valid) begin
      drain_mode_r  <= i_drain_mode;
      drain_index_r <= i_drain_index;
    end
  end

  // Own drain lanes
  // Mode 0 takes one row, mode 1 columns 2 index and 2 index + 1 of every row. Lanes of rows in
  // other groups stay zero, so the chain can merge them with an OR.
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      own_mask[n] = drain_valid_r && (drain_mode_r
          ? ARRAY_GROUP_W'((n % HALF_LANES) / ROWS) == group_r
          : drain_index_r[KIDX_W-1-:ARRAY_GROUP_W] == group_r);
      own_lanes[n] = '0;
      if (own_mask[n]) begin
        own_lanes[n] = drain_mode_r
            ? row_acc[(n%HALF_LANES)%ROWS][HALVES*drain_index_r+n/HALF_LANES]
            : row_acc[drain_index_r[ROW_W-1:0]][n];
      end
    end
  end

  // Drain words
  // The data register runs every cycle. The last group's chain input is tied to zero, so the whole
  // chain is clear a few cycles into reset and stays clear between drains.
  always_ff @(posedge i_clk) begin
    drain_data_r <= i_drain_data | own_lanes;
  end

  assign o_drain_valid = drain_valid_r;
  assign o_drain_mode  = drain_mode_r;
  assign o_drain_index = drain_index_r;
  assign o_drain_data  = drain_data_r;

  logic unused_res;
  assign unused_res = ^{i_res[ROWS-1:0], i_exp[ROWS-1:0]};

  // Assertions
`ifndef SYNTHESIS
  logic settle_r;
  logic [1:0] settle_step_r;
  logic oldest_valid;
  logic oldest_first;
  logic oldest_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= 1'b0;
    end else begin
      settle_r <= bld_stage_r[BUILD_STAGES];
    end
  end

  always_ff @(posedge i_clk) begin
    settle_step_r <= {step_r[BUILD_STAGES].first, step_r[BUILD_STAGES].high};
  end

  // Oldest build step that has not yet written the accumulators, the last one doing so this cycle
  always_comb begin
    oldest_valid = settle_r;
    {oldest_first, oldest_high} = settle_step_r;
    for (int s = BUILD_STAGES; s >= 1; s--) begin
      if (!oldest_valid && bld_stage_r[s]) begin
        oldest_valid = 1'b1;
        oldest_first = step_r[s].first;
        oldest_high = step_r[s].high;
      end
    end
  end

  // A drain reads the accumulators as its request passes, so every step of the build it drains
  // must have written them. Steps of the next pass pair may already be on their way, because they
  // write only at the end of their last stage and the first of them loads rather than adds.
  a_drain_after_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_valid_r && oldest_valid |-> oldest_first && !oldest_high)
  else $error("lm_array_group %0d: drain reads a row that a build step is still writing", group_r);

  // Beats read the active set as they pass this stage, and a load arrives behind every beat that
  // came ahead of it. A load into the set this group still reads has overtaken such a beat.
  a_load_after_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_valid_r |-> load_set_r != active_r)
  else $error("lm_array_group %0d: load into set %0d before the beats that read it", group_r,
              load_set_r);

  // The drain words have no reset, so the chain may hold a word cut off by a short reset until
  // it has run out through group 0
  logic [ARRAY_GROUPS:0] out_of_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset_r <= '0;
    end else begin
      out_of_reset_r <= {out_of_reset_r[ARRAY_GROUPS-1:0], 1'b1};
    end
  end

  // Each lane of a drain word comes from exactly one group, and the chain is clear between drains
  for (genvar n = 0; n < LANES; n++) begin : g_lane
    a_drain_lane_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        own_mask[n] || !drain_valid_r && out_of_reset_r[ARRAY_GROUPS] |-> i_drain_data[n] == '0)
    else $error("lm_array_group %0d: drain lane %0d taken before this group or without a drain",
                group_r, n);
  end
`endif

endmodule
