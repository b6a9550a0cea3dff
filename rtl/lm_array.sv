// 16 x 32 complex MAC array for uplink and downlink filtering and for the weight build
//
// The rows stand in a column of four groups. The input stage shares the operand bus between filter
// beats and build steps, decodes load words and feeds the first group, and every group passes what
// it took on to the next, so beats, steps, loads and swaps reach each group in input order, one
// cycle after the group before. Results leave the last group into the output stage, which keeps the
// layer gains, and drain words leave the first group. A swap returns o_swap_done from the input end.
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
    input  logic                             i_wload_valid,
    input  dir_e                             i_wload_dir,
    input  logic [    WORD_W-1:0]            i_wload_index,
    input  logic [ANT_DATA_W-1:0]            i_wload_data,
    input  logic [           1:0][EXP_W-1:0] i_wload_exp,
    input  logic [    GAIN_W-1:0]            i_wload_gain,
    output logic                             o_swap_done,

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
  localparam int GROUPS = ARRAY_GROUPS;
  localparam int HALF_LANES = LANES / HALVES;
  localparam int BEAT_STAGES = ARRAY_ROW_LAT;

  typedef struct packed {
    dir_e dir;
    logic half;
    logic first;
    logic last;
  } beat_t;

  typedef struct packed {
    dir_e    dir;
    logic    set;
    logic    half;
    logic    last;
    re_tag_t tag;
  } out_beat_t;

  typedef struct packed {
    logic first;
    logic high;
    logic conj;
  } step_t;

  typedef struct packed {
    logic                         set;
    logic [KIDX_W-1:0]            row;
    logic                         reg_sel;
    logic [HALVES-1:0][EXP_W-1:0] exp;
  } load_t;

  typedef struct packed {
    logic              mode;
    logic [KIDX_W-1:0] index;
  } request_t;

  // Chains between the groups, entry g feeding group g
  logic filt_valid[GROUPS+1];
  beat_t beat[GROUPS+1];
  re_tag_t tag[GROUPS+1];
  logic bld_valid[GROUPS+1];
  step_t step[GROUPS+1];
  cplx16_t [LANES-1:0] op_data[GROUPS+1];
  cplx16_t [ROWS-1:0] row_op[GROUPS+1];
  logic active[GROUPS+1];
  logic load_valid[GROUPS+1];
  load_t load[GROUPS+1];
  cplx16_t [LANES-1:0] load_data[GROUPS+1];
  logic [GAIN_W-1:0] load_gain[GROUPS+1];
  logic request_valid[GROUPS+1];
  request_t request[GROUPS+1];
  cplx_acc_t [ROWS-1:0][HALVES-1:0] res[GROUPS+1];
  logic [ROWS-1:0][HALVES-1:0][EXP_W-1:0] res_exp[GROUPS+1];

  // Drain chain, entry g leaving group g
  logic drain_valid[GROUPS+1];
  request_t drain[GROUPS+1];
  cplx_acc_t [LANES-1:0] drain_data[GROUPS+1];

  // Input stage
  cplx16_t [LANES-1:0] data_in;
  load_t load_in;
  logic filt_valid_r;
  beat_t beat_r;
  re_tag_t tag_r;
  logic bld_valid_r;
  step_t step_r;
  cplx16_t [LANES-1:0] op_r;
  cplx16_t [ROWS-1:0] row_op_r;
  logic active_r;
  logic load_valid_r;
  load_t load_r;
  cplx16_t [LANES-1:0] load_data_r;
  logic [GAIN_W-1:0] load_gain_r;
  logic request_valid_r;
  request_t request_r;
  logic [ARRAY_SWAP_DONE_LAT:1] swap_line_r;

  // Output stage
  logic [BEAT_STAGES:1] out_stage_r;
  out_beat_t out_beat_r[BEAT_STAGES:1];
  logic out_active_r;
  logic [K_MAX-1:0][GAIN_W-1:0] staged_gain_r;
  logic [K_MAX-1:0][GAIN_W-1:0] gain_r[2];
  logic res_valid_r;
  dir_e res_dir_r;
  logic res_half_r;
  logic res_last_r;
  re_tag_t res_tag_r;
  cplx_acc_t [LANES-1:0] res_data_r;
  logic [LANES-1:0][EXP_W-1:0] res_exp_r;
  logic [K_MAX-1:0][GAIN_W-1:0] res_gain_r;

  assign data_in = i_filt_data;

  // Load word to row, register and exponents. The load goes into the set that is shadow once a
  // swap in the same cycle has taken effect.
  always_comb begin
    load_in.set = (i_filt_valid && i_filt_swap) ? active_r : !active_r;
    if (i_wload_dir == DIR_UL) begin
      load_in.row = i_wload_index[WORD_W-1:1];
      load_in.reg_sel = i_wload_index[0];
      load_in.exp = {i_wload_exp[0], i_wload_exp[0]};
    end else begin
      load_in.row = i_wload_index[KIDX_W-1:0];
      load_in.reg_sel = i_wload_index[WORD_W-1];
      load_in.exp = i_wload_exp;
    end
  end

  // Input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filt_valid_r <= 1'b0;
      bld_valid_r <= 1'b0;
      active_r <= 1'b0;
      load_valid_r <= 1'b0;
      request_valid_r <= 1'b0;
      swap_line_r <= '0;
    end else begin
      if (i_filt_valid && i_filt_swap) begin
        active_r <= !active_r;
      end
      filt_valid_r <= i_filt_valid;
      bld_valid_r <= i_bld_valid;
      load_valid_r <= i_wload_valid;
      request_valid_r <= i_drain_valid;
      swap_line_r <= {swap_line_r[ARRAY_SWAP_DONE_LAT-1:1], i_filt_valid && i_filt_swap};
    end
  end

  // Filter samples and build columns share one operand bus. On the downlink the 16 layers go to
  // both column halves.
  always_ff @(posedge i_clk) begin
    if (i_filt_valid) begin
      beat_r <= '{dir: i_filt_dir, half: i_filt_half, first: i_filt_first, last: i_filt_last};
      tag_r  <= i_filt_tag;
      for (int c = 0; c < LANES; c++) begin
        op_r[c] <= i_filt_dir == DIR_DL ? data_in[c%HALF_LANES] : data_in[c];
      end
    end else if (i_bld_valid) begin
      op_r <= i_bld_col;
    end
    if (i_bld_valid) begin
      step_r   <= '{first: i_bld_first, high: i_bld_high, conj: i_bld_conj};
      row_op_r <= i_bld_row;
    end
    if (i_wload_valid) begin
      load_r <= load_in;
      load_data_r <= i_wload_data;
      load_gain_r <= i_wload_gain;
    end
    if (i_drain_valid) begin
      request_r <= '{mode: i_drain_mode, index: i_drain_index};
    end
  end

  assign o_swap_done = swap_line_r[ARRAY_SWAP_DONE_LAT];

  assign filt_valid[0] = filt_valid_r;
  assign beat[0] = beat_r;
  assign tag[0] = tag_r;
  assign bld_valid[0] = bld_valid_r;
  assign step[0] = step_r;
  assign op_data[0] = op_r;
  assign row_op[0] = row_op_r;
  assign active[0] = active_r;
  assign load_valid[0] = load_valid_r;
  assign load[0] = load_r;
  assign load_data[0] = load_data_r;
  assign load_gain[0] = load_gain_r;
  assign request_valid[0] = request_valid_r;
  assign request[0] = request_r;
  assign res[0] = '0;
  assign res_exp[0] = '0;

  // Reset wave
  // Each group takes its reset from a register of its own, so the group's reset tree starts at a
  // nearby flop and only the port's wire to that flop crosses the column. The reset reaches every
  // group a cycle after the input stage, and the release follows the beats one group per cycle, so
  // each group leaves reset in the cycle in which the first beat after reset can reach it. The drain
  // output and the output stage stay in reset until the group that feeds them has left it.
  // Simulation starts the wave in reset, where the first clock edge under i_rst_n would leave it,
  // because the groups' checks hold off only while their own reset is low and would otherwise
  // look at the random state before that edge
`ifdef SYNTHESIS
  logic [GROUPS:0] rst_wave_r;
`else
  /* verilator lint_off PROCASSINIT */
  logic [GROUPS:0] rst_wave_r = '0;
  /* verilator lint_on PROCASSINIT */
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_wave_r <= '0;
    end else begin
      rst_wave_r <= {rst_wave_r[GROUPS-1:0], 1'b1};
    end
  end

  // The request turns round at the last group, which reads its rows first
  assign drain_valid[GROUPS] = request_valid[GROUPS];
  assign drain[GROUPS] = request[GROUPS];
  assign drain_data[GROUPS] = '0;

  // Groups
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    lm_array_group u_group (
        .i_clk          (i_clk),
        .i_rst_n        (rst_wave_r[g]),
        .i_group        (ARRAY_GROUP_W'(g)),
        .i_filt_valid   (filt_valid[g]),
        .i_filt_dir     (beat[g].dir),
        .i_filt_half    (beat[g].half),
        .i_filt_first   (beat[g].first),
        .i_filt_last    (beat[g].last),
        .i_filt_tag     (tag[g]),
        .o_filt_valid   (filt_valid[g+1]),
        .o_filt_dir     (beat[g+1].dir),
        .o_filt_half    (beat[g+1].half),
        .o_filt_first   (beat[g+1].first),
        .o_filt_last    (beat[g+1].last),
        .o_filt_tag     (tag[g+1]),
        .i_bld_valid    (bld_valid[g]),
        .i_bld_first    (step[g].first),
        .i_bld_high     (step[g].high),
        .i_bld_conj     (step[g].conj),
        .o_bld_valid    (bld_valid[g+1]),
        .o_bld_first    (step[g+1].first),
        .o_bld_high     (step[g+1].high),
        .o_bld_conj     (step[g+1].conj),
        .i_op_data      (op_data[g]),
        .i_row          (row_op[g]),
        .i_active       (active[g]),
        .o_op_data      (op_data[g+1]),
        .o_row          (row_op[g+1]),
        .o_active       (active[g+1]),
        .i_load_valid   (load_valid[g]),
        .i_load_set     (load[g].set),
        .i_load_row     (load[g].row),
        .i_load_reg     (load[g].reg_sel),
        .i_load_data    (load_data[g]),
        .i_load_exp     (load[g].exp),
        .i_load_gain    (load_gain[g]),
        .o_load_valid   (load_valid[g+1]),
        .o_load_set     (load[g+1].set),
        .o_load_row     (load[g+1].row),
        .o_load_reg     (load[g+1].reg_sel),
        .o_load_data    (load_data[g+1]),
        .o_load_exp     (load[g+1].exp),
        .o_load_gain    (load_gain[g+1]),
        .i_request_valid(request_valid[g]),
        .i_request_mode (request[g].mode),
        .i_request_index(request[g].index),
        .o_request_valid(request_valid[g+1]),
        .o_request_mode (request[g+1].mode),
        .o_request_index(request[g+1].index),
        .i_res          (res[g]),
        .i_exp          (res_exp[g]),
        .o_res          (res[g+1]),
        .o_exp          (res_exp[g+1]),
        .i_drain_valid  (drain_valid[g+1]),
        .i_drain_mode   (drain[g+1].mode),
        .i_drain_index  (drain[g+1].index),
        .i_drain_data   (drain_data[g+1]),
        .o_drain_valid  (drain_valid[g]),
        .o_drain_mode   (drain[g].mode),
        .o_drain_index  (drain[g].index),
        .o_drain_data   (drain_data[g])
    );
  end

  // Drain words leave the first group a cycle behind their requests
  logic drain_out_valid_r;

  // The two output valids also take the port reset, because a reset of one edge finds the wave
  // still high, and what they loaded at that edge would reach units that already run again. The
  // rest of the output stage needs only the wave, which clears it at the next edge beside them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !rst_wave_r[0]) begin
      drain_out_valid_r <= 1'b0;
    end else begin
      drain_out_valid_r <= drain_valid[0];
    end
  end

  assign o_drain_valid = drain_out_valid_r;
  assign o_drain_data  = drain_data[0];

  // Beat line of the output stage, from the last group's chain stage to its results
  always_ff @(posedge i_clk) begin
    if (!rst_wave_r[GROUPS]) begin
      out_stage_r <= '0;
    end else begin
      out_stage_r <= {out_stage_r[BEAT_STAGES-1:1], filt_valid[GROUPS]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (filt_valid[GROUPS]) begin
      out_beat_r[1] <= '{
          dir: beat[GROUPS].dir,
          set: active[GROUPS],
          half: beat[GROUPS].half,
          last: beat[GROUPS].last,
          tag: tag[GROUPS]
      };
    end
    for (int s = 2; s <= BEAT_STAGES; s++) begin
      if (out_stage_r[s-1]) begin
        out_beat_r[s] <= out_beat_r[s-1];
      end
    end
  end

  // Layer gains
  // The gains are read here, long after the rows have taken their weights. Loads and swaps reach
  // this stage in the order they reached the rows, a load writes a staging copy by row, and a swap
  // copies it into the new active set, so the set that earlier beats still use stays intact.
  always_ff @(posedge i_clk) begin
    if (!rst_wave_r[GROUPS]) begin
      out_active_r <= 1'b0;
    end else begin
      out_active_r <= active[GROUPS];
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_valid[GROUPS]) begin
      staged_gain_r[load[GROUPS].row] <= load_gain[GROUPS];
    end
    if (active[GROUPS] != out_active_r) begin
      gain_r[active[GROUPS]] <= staged_gain_r;
    end
  end

  // Output stage
  // Uplink rows give layers 0 to 15, downlink rows give two antennas each.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !rst_wave_r[GROUPS]) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= out_stage_r[BEAT_STAGES] && (out_beat_r[BEAT_STAGES].dir == DIR_DL
          || out_beat_r[BEAT_STAGES].last || out_beat_r[BEAT_STAGES].tag.marker);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_stage_r[BEAT_STAGES]) begin
      res_dir_r  <= out_beat_r[BEAT_STAGES].dir;
      res_half_r <= out_beat_r[BEAT_STAGES].half;
      res_last_r <= out_beat_r[BEAT_STAGES].last;
      res_tag_r  <= out_beat_r[BEAT_STAGES].tag;
      res_gain_r <= gain_r[out_beat_r[BEAT_STAGES].set];
      for (int n = 0; n < LANES; n++) begin
        if (out_beat_r[BEAT_STAGES].dir == DIR_DL) begin
          res_data_r[n] <= res[GROUPS][n/HALVES][n%HALVES];
          res_exp_r[n]  <= res_exp[GROUPS][n/HALVES][n%HALVES];
        end else if (n < ROWS) begin
          res_data_r[n] <= res[GROUPS][n][0];
          res_exp_r[n]  <= res_exp[GROUPS][n][0];
        end else begin
          res_data_r[n] <= '0;
          res_exp_r[n]  <= '0;
        end
      end
    end
  end

  assign o_res_valid = res_valid_r;
  assign o_res_dir   = res_dir_r;
  assign o_res_half  = res_half_r;
  assign o_res_last  = res_last_r;
  assign o_res_tag   = res_tag_r;
  assign o_res_data  = res_data_r;
  assign o_res_exp   = res_exp_r;
  assign o_res_gain  = res_gain_r;

  // The last group's copies of the step, operand and load fields have no taker
  logic unused_tail;
  assign unused_tail = ^{beat[GROUPS].first, bld_valid[GROUPS], step[GROUPS], op_data[GROUPS],
      row_op[GROUPS], load[GROUPS].set, load[GROUPS].reg_sel, load[GROUPS].exp, load_data[GROUPS],
      drain[0]};

  // Assertions
`ifndef SYNTHESIS
  logic ul_open_r;
  logic [SWAP_SEQ_W:0] swaps_open_r;
  logic [WORDS_PER_BLOCK-1:0] shadow_words_r;
  logic [WORDS_PER_BLOCK-1:0] shadow_words;

  // Uplink RE between its two beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ul_open_r <= 1'b0;
    end else if (i_filt_valid && i_filt_dir == DIR_UL && !i_filt_tag.marker) begin
      ul_open_r <= i_filt_first && !i_filt_last;
    end
  end

  // Swaps that entered the array and have not yet returned o_swap_done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swaps_open_r <= '0;
    end else begin
      swaps_open_r <= swaps_open_r + (SWAP_SEQ_W + 1)'(i_filt_valid && i_filt_swap)
          - (SWAP_SEQ_W + 1)'(o_swap_done);
    end
  end

  // Words in the shadow set since the last swap, counted at the input, where loads and swaps take
  // the order that every group keeps. A load starts with word 0, so word 0 begins a new set of
  // words, which also covers a reload of a shadow set before its swap. A word beside a swap goes
  // into the set that the swap frees.
  always_comb begin
    shadow_words = shadow_words_r;
    if (i_wload_valid) begin
      if (i_wload_index == '0) begin
        shadow_words = '0;
      end
      shadow_words[i_wload_index] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_words_r <= '0;
    end else if (i_filt_valid && i_filt_swap) begin
      shadow_words_r <= WORDS_PER_BLOCK'(i_wload_valid) << i_wload_index;
    end else begin
      shadow_words_r <= shadow_words;
    end
  end

  // The array's latencies are the depths of its stages. A request reaches the last group after the
  // input stage and all four group stages, group g registers it 4 - g cycles later and reads, and
  // its lanes take g + 1 more hops out of the first group.
  initial begin
    if (ARRAY_FILT_LAT != ARRAY_IN_LAT + (GROUPS - 1) + ARRAY_ROW_LAT + 1 + ARRAY_OUT_LAT
        || ARRAY_DRAIN_LAT != ARRAY_IN_LAT + GROUPS + GROUPS + 1
        || ARRAY_IN_LAT != 1 || ARRAY_OUT_LAT != 1 || BEAT_STAGES + ARRAY_OUT_LAT + ARRAY_IN_LAT
        + GROUPS != ARRAY_FILT_LAT || GROUPS * ARRAY_GROUP_ROWS != ROWS
        || ARRAY_SWAP_DONE_LAT < ARRAY_IN_LAT + 1) begin
      $fatal(1, "lm_array: package latencies do not match the array's stages");
    end
    for (int g = 0; g < GROUPS; g++) begin
      int step_at;
      int read_at;
      step_at = ARRAY_IN_LAT + 1 + g;
      read_at = ARRAY_IN_LAT + GROUPS + (GROUPS - g);
      if (ARRAY_DRAIN_OFFSET + read_at < step_at + ARRAY_BLD_LAT
          || ARRAY_BUILD_GAP + step_at + ARRAY_BLD_LAT - 1 < read_at) begin
        $fatal(1, "lm_array: drain offset or build gap too short for group %0d", g);
      end
    end
  end

  // Inputs taken since the last port reset, entry g in the cycle in which they reach group g
  logic taken;
  logic res_due;
  logic [GROUPS-1:0] taken_r;
  logic [ARRAY_FILT_LAT:1] res_due_r;
  logic [ARRAY_DRAIN_LAT:1] drain_due_r;

  assign taken   = i_filt_valid || i_bld_valid || i_wload_valid || i_drain_valid;
  assign res_due = i_filt_valid && (i_filt_dir == DIR_DL || i_filt_last || i_filt_tag.marker);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
      res_due_r <= '0;
      drain_due_r <= '0;
    end else begin
      taken_r <= {taken_r[GROUPS-2:0], taken};
      res_due_r <= {res_due_r[ARRAY_FILT_LAT-1:1], res_due};
      drain_due_r <= {drain_due_r[ARRAY_DRAIN_LAT-1:1], i_drain_valid};
    end
  end

  // Group inputs against the reset wave
  // A beat, step, load or request cut off by a reset of one edge can still reach a group in the
  // next cycle, while the group is in its reset and drops it. So we check only that nothing taken
  // after the reset finds a group still in reset, and that a group out of reset sees exactly what
  // was taken after the reset.
  for (genvar g = 0; g < GROUPS; g++) begin : g_wave_check
    a_group_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !rst_wave_r[g] |-> !taken_r[g])
    else $error("lm_array: group %0d is still in reset when an input taken after it arrives", g);

    a_group_input :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rst_wave_r[g] |-> (filt_valid[g] || bld_valid[g] || load_valid[g] || request_valid[g])
        == taken_r[g])
    else $error("lm_array: group %0d takes an input from before the reset or misses one", g);
  end

  // Results and drain words leave only for beats and requests taken since the last reset, exactly
  // ARRAY_FILT_LAT and ARRAY_DRAIN_LAT cycles after them
  a_result_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid == res_due_r[ARRAY_FILT_LAT])
  else $error("lm_array: result out of step with the beats taken since the reset");

  a_drain_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_valid == drain_due_r[ARRAY_DRAIN_LAT])
  else $error("lm_array: drain word out of step with the requests taken since the reset");

  // Filter and build share the operand bus and the multipliers
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_filt_valid && i_bld_valid))
  else $error("lm_array: filter beat and build step in one cycle");

  // No load word may enter between a swap and its o_swap_done, because lm_wstore holds the next
  // load until the pulse
  a_load_after_swap_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wload_valid |-> swaps_open_r == '0 && !(i_filt_valid && i_filt_swap))
  else $error("lm_array: load word before the swap that frees its set has passed");

  // A swap must find one whole load in the shadow set, so no word of the next block reached it early
  a_swap_whole_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_filt_valid && i_filt_swap |-> &shadow_words_r)
  else $error("lm_array: swap to a set without one whole load, words %h", shadow_words_r);

  // The two beats of an uplink RE come in order, with no other uplink beat between them
  a_uplink_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_filt_valid && i_filt_dir == DIR_UL && !i_filt_tag.marker |-> ul_open_r == !i_filt_first)
  else $error("lm_array: uplink beats out of order");

  // Uplink beats of a two-beat RE come as half 0 then half 1
  a_uplink_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_filt_valid && i_filt_dir == DIR_UL && !i_filt_tag.marker && i_filt_first != i_filt_last
      |-> i_filt_half == i_filt_last)
  else $error("lm_array: uplink beat with the wrong half");
`endif

endmodule
