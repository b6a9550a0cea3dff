// 16 x 32 complex MAC array for uplink and downlink filtering and for the weight build
//
// Every input is registered once at the edge of the array and then broadcast to the rows. A filter
// beat takes the operand, product, combine and two tree stages in every row, then the row sum and
// the uplink alignment, and leaves ARRAY_FILT_LAT cycles after it came in. A build step goes
// through the same first four stages into the cell accumulators, where a drain issued
// ARRAY_BLD_LAT cycles after the step finds it. Drains read the accumulators only, so they can run
// beside filter beats. The active weight set is a single select bit, flipped by a swap, and loads
// always write the other set. The uplink layer gains are kept outside the rows and picked at the
// output by the set bit that travels with each beat.
module lm_array
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Filter
    input  logic                                   i_filt_valid,
    input  dir_e                                   i_filt_dir,
    input  logic                                   i_filt_half,
    input  logic                                   i_filt_first,
    input  logic                                   i_filt_last,
    input  logic                                   i_filt_swap,
    input  re_tag_t                                i_filt_tag,
    input  logic      [ANT_DATA_W-1:0]             i_filt_data,
    output logic                                   o_res_valid,
    output dir_e                                   o_res_dir,
    output logic                                   o_res_half,
    output logic                                   o_res_last,
    output re_tag_t                                o_res_tag,
    output cplx_acc_t [     LANES-1:0]             o_res_data,
    output logic      [     LANES-1:0][ EXP_W-1:0] o_res_exp,
    output logic      [     K_MAX-1:0][GAIN_W-1:0] o_res_gain,

    // Shadow weight load
    input logic                             i_wload_valid,
    input dir_e                             i_wload_dir,
    input logic [    WORD_W-1:0]            i_wload_index,
    input logic [ANT_DATA_W-1:0]            i_wload_data,
    input logic [           1:0][EXP_W-1:0] i_wload_exp,
    input logic [    GAIN_W-1:0]            i_wload_gain,

    // Build
    input logic                i_bld_valid,
    input logic                i_bld_first,
    input logic                i_bld_high,
    input logic                i_bld_conj,
    input cplx16_t [K_MAX-1:0] i_bld_row,
    input cplx16_t [LANES-1:0] i_bld_col,

    // Drain
    input  logic                   i_drain_valid,
    input  logic                   i_drain_mode,
    input  logic      [KIDX_W-1:0] i_drain_index,
    output logic                   o_drain_valid,
    output cplx_acc_t [ LANES-1:0] o_drain_data
);

  localparam int ROWS = K_MAX;
  localparam int STAGES = ARRAY_FILT_LAT;
  // The array tracks a build step through its first three stages and the rows carry it on to
  // the accumulators
  localparam int BUILD_STAGES = ARRAY_BLD_LAT - 1;
  localparam int HALF_LANES = LANES / HALVES;

  typedef struct packed {
    dir_e    dir;
    logic    set;
    logic    half;
    logic    first;
    logic    last;
    re_tag_t tag;
  } beat_t;

  typedef struct packed {
    logic first;
    logic high;
    logic conj;
  } step_t;

  cplx16_t [LANES-1:0] data_in;
  beat_t beat_r[STAGES:1];
  step_t step_r[BUILD_STAGES:1];
  logic [STAGES:1] filt_stage_r;
  logic [BUILD_STAGES:1] bld_stage_r;
  logic active_r;

  cplx16_t [LANES-1:0] x_r;
  cplx16_t [K_MAX-1:0] row_op_r;
  cplx16_t [LANES-1:0] col_op_r;

  logic load_valid_r;
  dir_e load_dir_r;
  logic [WORD_W-1:0] load_index_r;
  cplx16_t [LANES-1:0] load_data_r;
  logic [1:0][EXP_W-1:0] load_exp_r;
  logic [GAIN_W-1:0] load_gain_r;
  logic [KIDX_W-1:0] load_row;
  logic load_reg;
  logic [HALVES-1:0][EXP_W-1:0] load_exp;

  logic swap_r;
  logic [K_MAX-1:0][GAIN_W-1:0] staged_gain_r;
  logic [K_MAX-1:0][GAIN_W-1:0] gain_r[2];

  logic drain_valid_r;
  logic drain_mode_r;
  logic [KIDX_W-1:0] drain_index_r;
  logic drain_out_valid_r;
  cplx_acc_t [LANES-1:0] drain_data_r;

  logic hold_first;
  logic align_last;
  logic ul_open_r;
  logic bias_next;
  logic round_next;
  logic load_next;
  cplx_acc_t [HALVES-1:0] row_res[ROWS];
  logic [HALVES-1:0][EXP_W-1:0] row_exp[ROWS];
  cplx_acc_t [LANES-1:0] row_acc[ROWS];

  // Input registers
  assign data_in = i_filt_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      swap_r <= 1'b0;
      load_valid_r <= 1'b0;
      drain_valid_r <= 1'b0;
      drain_out_valid_r <= 1'b0;
      filt_stage_r <= '0;
      bld_stage_r <= '0;
    end else begin
      if (i_filt_valid && i_filt_swap) begin
        active_r <= !active_r;
      end
      swap_r <= i_filt_valid && i_filt_swap;
      load_valid_r <= i_wload_valid;
      drain_valid_r <= i_drain_valid;
      drain_out_valid_r <= drain_valid_r;
      filt_stage_r <= {filt_stage_r[STAGES-1:1], i_filt_valid};
      bld_stage_r <= {bld_stage_r[BUILD_STAGES-1:1], i_bld_valid};
    end
  end

  // Beat and step controls
  always_ff @(posedge i_clk) begin
    if (i_filt_valid) begin
      beat_r[1] <= '{
          dir: i_filt_dir,
          set: i_filt_swap ? !active_r : active_r,
          half: i_filt_half,
          first: i_filt_first,
          last: i_filt_last,
          tag: i_filt_tag
      };
    end
    for (int s = 2; s <= STAGES; s++) begin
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

  // Operand broadcast
  // On the downlink the 16 layers go to both column halves.
  always_ff @(posedge i_clk) begin
    if (i_filt_valid) begin
      for (int c = 0; c < LANES; c++) begin
        x_r[c] <= i_filt_dir == DIR_DL ? data_in[c%HALF_LANES] : data_in[c];
      end
    end
    if (i_bld_valid) begin
      row_op_r <= i_bld_row;
      col_op_r <= i_bld_col;
    end
  end

  // Weight load
  always_ff @(posedge i_clk) begin
    if (i_wload_valid) begin
      load_dir_r   <= i_wload_dir;
      load_index_r <= i_wload_index;
      load_data_r  <= i_wload_data;
      load_exp_r   <= i_wload_exp;
      load_gain_r  <= i_wload_gain;
    end
  end

  always_comb begin
    if (load_dir_r == DIR_UL) begin
      load_row = load_index_r[WORD_W-1:1];
      load_reg = load_index_r[0];
      load_exp[0] = load_exp_r[0];
      load_exp[1] = load_exp_r[0];
    end else begin
      load_row = load_index_r[KIDX_W-1:0];
      load_reg = load_index_r[WORD_W-1];
      load_exp = load_exp_r;
    end
  end

  // Layer gains
  // The gains are read at the output, long after the cells have taken their weights, and a load
  // may start in the swap cycle. So a load writes a staging copy by row, which goes into the new
  // active set one cycle after the swap, and the set that earlier beats still use stays intact.
  always_ff @(posedge i_clk) begin
    if (load_valid_r) begin
      staged_gain_r[load_index_r[WORD_W-1:1]] <= load_gain_r;
    end
    if (swap_r) begin
      gain_r[active_r] <= staged_gain_r;
    end
  end

  // Build controls one cycle ahead of the cells
  // The accumulator is rounded for RHU(acc, 15) in the cycle before the first high step adds, which
  // is when that step is in stage 3. The step just ahead of it, if there is one, carries the
  // rounding bias through the combine stage.
  assign bias_next  = bld_stage_r[1] && step_r[1].first && step_r[1].high && bld_stage_r[2];
  assign round_next = bld_stage_r[2] && step_r[2].first && step_r[2].high;
  assign load_next  = bld_stage_r[3] && step_r[3].first && !step_r[3].high;

  // Uplink RE between its two beats, for the checks only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ul_open_r <= 1'b0;
    end else if (i_filt_valid && i_filt_dir == DIR_UL && !i_filt_tag.marker) begin
      ul_open_r <= i_filt_first && !i_filt_last;
    end
  end

  // Uplink alignment controls
  assign align_last = filt_stage_r[6] && beat_r[6].dir == DIR_UL && beat_r[6].last
      && !beat_r[6].first && !beat_r[6].tag.marker;
  assign hold_first = filt_stage_r[7] && beat_r[7].dir == DIR_UL && beat_r[7].first
      && !beat_r[7].last && !beat_r[7].tag.marker;

  // Rows
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    lm_array_row u_row (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_load_en   (load_valid_r && load_row == KIDX_W'(r)),
        .i_load_set  (!active_r),
        .i_load_reg  (load_reg),
        .i_load_data (load_data_r),
        .i_load_exp  (load_exp),
        .i_filt_stage(filt_stage_r),
        .i_bld_stage (bld_stage_r),
        .i_active    (active_r),
        .i_half      (beat_r[1].half),
        .i_x         (x_r),
        .i_row       (row_op_r[r]),
        .i_col       (col_op_r),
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
  // Uplink rows give layers 0 to 15, downlink rows give two antennas each.
  assign o_res_valid = filt_stage_r[STAGES]
      && (beat_r[STAGES].dir == DIR_DL || beat_r[STAGES].last || beat_r[STAGES].tag.marker);
  assign o_res_dir = beat_r[STAGES].dir;
  assign o_res_half = beat_r[STAGES].half;
  assign o_res_last = beat_r[STAGES].last;
  assign o_res_tag = beat_r[STAGES].tag;
  assign o_res_gain = gain_r[beat_r[STAGES].set];

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      if (beat_r[STAGES].dir == DIR_DL) begin
        o_res_data[n] = row_res[n/HALVES][n%HALVES];
        o_res_exp[n]  = row_exp[n/HALVES][n%HALVES];
      end else if (n < ROWS) begin
        o_res_data[n] = row_res[n][0];
        o_res_exp[n]  = row_exp[n][0];
      end else begin
        o_res_data[n] = '0;
        o_res_exp[n]  = '0;
      end
    end
  end

  // Drain
  always_ff @(posedge i_clk) begin
    if (i_drain_valid) begin
      drain_mode_r  <= i_drain_mode;
      drain_index_r <= i_drain_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_valid_r) begin
      for (int n = 0; n < LANES; n++) begin
        if (drain_mode_r) begin
          drain_data_r[n] <= row_acc[n%HALF_LANES][HALVES*drain_index_r+n/HALF_LANES];
        end else begin
          drain_data_r[n] <= row_acc[drain_index_r][n];
        end
      end
    end
  end

  assign o_drain_valid = drain_out_valid_r;
  assign o_drain_data  = drain_data_r;

  // A swap must find the gains of every row staged since the last one
`ifndef SYNTHESIS
  logic [K_MAX-1:0] staged_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_rows_r <= '0;
    end else if (swap_r) begin
      staged_rows_r <= load_valid_r ? K_MAX'(1) << load_index_r[WORD_W-1:1] : '0;
    end else if (load_valid_r) begin
      staged_rows_r[load_index_r[WORD_W-1:1]] <= 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_r |-> &staged_rows_r)
  else $error("lm_array: swap to a set whose gains are not all staged");
`endif

  // Filter and build share the multipliers
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_filt_valid && i_bld_valid))
  else $error("lm_array: filter beat and build step in one cycle");

  // A drain must not see a build step still on its way to the accumulators
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_valid |-> !(i_bld_valid || bld_stage_r[1] || bld_stage_r[2] || bld_stage_r[3]))
  else $error("lm_array: drain during a build");

  // The two beats of an uplink RE come in order, with no other uplink beat between them
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_filt_valid && i_filt_dir == DIR_UL && !i_filt_tag.marker |-> ul_open_r == !i_filt_first)
  else $error("lm_array: uplink beats out of order");

  // Uplink beats of a two-beat RE come as half 0 then half 1
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_filt_valid && i_filt_dir == DIR_UL && !i_filt_tag.marker && i_filt_first != i_filt_last
      |-> i_filt_half == i_filt_last)
  else $error("lm_array: uplink beat with the wrong half");

endmodule
