// 16 x 32 complex MAC array for uplink and downlink filtering and for the weight build
//
// The rows stand in a column of four groups of four. Everything the rows take passes the input
// stage, one stage per column half and one per group, so beats, build steps, loads, swaps and drain
// requests reach every row in input order and at one depth. Results and drained words come back
// through a register per group, one per half and the output register, and a swap returns
// o_swap_done once it has reached the rows and the layer gains staged for it are active.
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
  localparam int STAGES = ARRAY_FILT_LAT;
  localparam int GROUP_ROWS = ARRAY_GROUP_ROWS;
  localparam int GROUPS = ROWS / GROUP_ROWS;
  localparam int HALF_GROUPS = GROUPS / HALVES;
  localparam int HALF_ROWS = ROWS / HALVES;
  localparam int HALF_LANES = LANES / HALVES;
  localparam int GROUP_W = $clog2(GROUPS);

  typedef struct packed {
    dir_e    dir;
    logic    set;
    logic    half;
    logic    first;
    logic    last;
    re_tag_t tag;
  } beat_t;

  typedef struct packed {
    dir_e dir;
    logic half;
    logic first;
    logic last;
    logic marker;
  } fan_beat_t;

  typedef struct packed {
    logic first;
    logic high;
    logic conj;
  } step_t;

  typedef struct packed {
    logic [KIDX_W-1:0]            row;
    logic                         reg_sel;
    logic [HALVES-1:0][EXP_W-1:0] exp;
  } load_t;

  typedef struct packed {
    logic              mode;
    logic [KIDX_W-1:0] index;
  } drain_t;

  cplx16_t [LANES-1:0] data_in;
  logic active_r;
  logic [STAGES-1:1] filt_stage_r;
  beat_t beat_r[STAGES-1:1];

  // Input stage
  logic bld_valid_r;
  step_t step_r;
  cplx16_t [LANES-1:0] op_r;
  cplx16_t [ROWS-1:0] row_op_r;
  load_t load_in;
  logic load_valid_r;
  load_t load_r;
  cplx16_t [LANES-1:0] load_data_r;
  logic drain_valid_r;
  drain_t drain_r;

  // Half stages
  // The copies are marked keep because synthesis joins equal registers, and one register would
  // then drive both halves again.
  (* keep *) logic [HALVES-1:0] filt_half_r;
  (* keep *) fan_beat_t beat_half_r[HALVES];
  (* keep *) logic [HALVES-1:0] bld_half_r;
  (* keep *) step_t step_half_r[HALVES];
  (* keep *) cplx16_t [LANES-1:0] op_half_r[HALVES];
  (* keep *) cplx16_t [HALF_ROWS-1:0] row_half_r[HALVES];
  (* keep *) logic [HALVES-1:0] active_half_r;
  (* keep *) logic [HALVES-1:0] load_half_valid_r;
  (* keep *) load_t load_half_r[HALVES];
  (* keep *) cplx16_t [LANES-1:0] load_data_half_r[HALVES];
  (* keep *) logic [HALVES-1:0] drain_half_valid_r;
  (* keep *) drain_t drain_half_r[HALVES];

  // Gathered results and drains
  cplx_acc_t [GROUP_ROWS-1:0][HALVES-1:0] group_res[GROUPS];
  logic [GROUP_ROWS-1:0][HALVES-1:0][EXP_W-1:0] group_exp[GROUPS];
  cplx_acc_t [LANES-1:0] group_drain[GROUPS];
  cplx_acc_t [HALF_ROWS-1:0][HALVES-1:0] gather_res_r[HALVES];
  logic [HALF_ROWS-1:0][HALVES-1:0][EXP_W-1:0] gather_exp_r[HALVES];
  cplx_acc_t [LANES-1:0] drain_gather_r[HALVES];
  logic [ARRAY_DRAIN_LAT:1] drain_line_r;
  cplx_acc_t [LANES-1:0] drain_data_r;
  cplx_acc_t [ROWS-1:0][HALVES-1:0] row_res;
  logic [ROWS-1:0][HALVES-1:0][EXP_W-1:0] row_exp;

  // Gain staging
  logic [ARRAY_FAN_LAT:1] gain_load_r;
  logic [WORD_W-1:0] gain_index_r[ARRAY_FAN_LAT:1];
  logic [GAIN_W-1:0] gain_value_r[ARRAY_FAN_LAT:1];
  logic [ARRAY_FAN_LAT:1] swap_line_r;
  logic [ARRAY_FAN_LAT:1] swap_set_r;
  logic [K_MAX-1:0][GAIN_W-1:0] staged_gain_r;
  logic [K_MAX-1:0][GAIN_W-1:0] gain_r[2];
  logic swap_done_r;

  // Output stage
  logic res_valid_r;
  dir_e res_dir_r;
  logic res_half_r;
  logic res_last_r;
  re_tag_t res_tag_r;
  cplx_acc_t [LANES-1:0] res_data_r;
  logic [LANES-1:0][EXP_W-1:0] res_exp_r;
  logic [K_MAX-1:0][GAIN_W-1:0] res_gain_r;

  assign data_in = i_filt_data;

  // Load word to row, register and exponents
  always_comb begin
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
      active_r <= 1'b0;
      filt_stage_r <= '0;
      bld_valid_r <= 1'b0;
      load_valid_r <= 1'b0;
      drain_valid_r <= 1'b0;
    end else begin
      if (i_filt_valid && i_filt_swap) begin
        active_r <= !active_r;
      end
      filt_stage_r  <= {filt_stage_r[STAGES-2:1], i_filt_valid};
      bld_valid_r   <= i_bld_valid;
      load_valid_r  <= i_wload_valid;
      drain_valid_r <= i_drain_valid;
    end
  end

  // Filter samples and build columns share one operand bus. On the downlink the 16 layers go to
  // both column halves.
  always_ff @(posedge i_clk) begin
    if (i_filt_valid) begin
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
    end
    if (i_drain_valid) begin
      drain_r <= '{mode: i_drain_mode, index: i_drain_index};
    end
  end

  // Beat pipeline for the outputs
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
    for (int s = 2; s < STAGES; s++) begin
      if (filt_stage_r[s-1]) begin
        beat_r[s] <= beat_r[s-1];
      end
    end
  end

  // Half stages
  // Each half of the column gets its own copy of the input stage, placed between its two groups.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filt_half_r <= '0;
      bld_half_r <= '0;
      active_half_r <= '0;
      load_half_valid_r <= '0;
      drain_half_valid_r <= '0;
    end else begin
      for (int h = 0; h < HALVES; h++) begin
        filt_half_r[h] <= filt_stage_r[1];
        bld_half_r[h] <= bld_valid_r;
        active_half_r[h] <= active_r;
        load_half_valid_r[h] <= load_valid_r;
        drain_half_valid_r[h] <= drain_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HALVES; h++) begin
      if (filt_stage_r[1]) begin
        beat_half_r[h] <= '{
            dir: beat_r[1].dir,
            half: beat_r[1].half,
            first: beat_r[1].first,
            last: beat_r[1].last,
            marker: beat_r[1].tag.marker
        };
      end
      if (filt_stage_r[1] || bld_valid_r) begin
        op_half_r[h] <= op_r;
      end
      if (bld_valid_r) begin
        step_half_r[h] <= step_r;
        row_half_r[h]  <= row_op_r[HALF_ROWS*h+:HALF_ROWS];
      end
      if (load_valid_r) begin
        load_half_r[h] <= load_r;
        load_data_half_r[h] <= load_data_r;
      end
      if (drain_valid_r) begin
        drain_half_r[h] <= drain_r;
      end
    end
  end

  // Groups
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int H = g / HALF_GROUPS;
    localparam int FIRST = GROUP_ROWS * (g % HALF_GROUPS);

    lm_array_group u_group (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_group      (GROUP_W'(g)),
        .i_filt_valid (filt_half_r[H]),
        .i_filt_dir   (beat_half_r[H].dir),
        .i_filt_half  (beat_half_r[H].half),
        .i_filt_first (beat_half_r[H].first),
        .i_filt_last  (beat_half_r[H].last),
        .i_filt_marker(beat_half_r[H].marker),
        .i_bld_valid  (bld_half_r[H]),
        .i_bld_first  (step_half_r[H].first),
        .i_bld_high   (step_half_r[H].high),
        .i_bld_conj   (step_half_r[H].conj),
        .i_op_data    (op_half_r[H]),
        .i_row        (row_half_r[H][FIRST+:GROUP_ROWS]),
        .i_active     (active_half_r[H]),
        .i_load_valid (load_half_valid_r[H]),
        .i_load_row   (load_half_r[H].row),
        .i_load_reg   (load_half_r[H].reg_sel),
        .i_load_data  (load_data_half_r[H]),
        .i_load_exp   (load_half_r[H].exp),
        .i_drain_valid(drain_half_valid_r[H]),
        .i_drain_mode (drain_half_r[H].mode),
        .i_drain_index(drain_half_r[H].index),
        .o_res        (group_res[g]),
        .o_exp        (group_exp[g]),
        .o_drain_data (group_drain[g])
    );
  end

  // Gather, one register per half
  // The groups leave zeros in the drain lanes they do not own, so two of them merge with an OR.
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HALVES; h++) begin
      for (int j = 0; j < HALF_GROUPS; j++) begin
        gather_res_r[h][GROUP_ROWS*j+:GROUP_ROWS] <= group_res[HALF_GROUPS*h+j];
        gather_exp_r[h][GROUP_ROWS*j+:GROUP_ROWS] <= group_exp[HALF_GROUPS*h+j];
      end
      drain_gather_r[h] <= group_drain[HALF_GROUPS*h] | group_drain[HALF_GROUPS*h+1];
    end
  end

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      row_res[r] = gather_res_r[r/HALF_ROWS][r%HALF_ROWS];
      row_exp[r] = gather_exp_r[r/HALF_ROWS][r%HALF_ROWS];
    end
  end

  // Layer gains
  // The gains are read at the output, long after the cells have taken their weights. A load writes
  // a staging copy by row, which goes into the new active set when the swap reaches the group
  // stages, so the set that earlier beats still use stays intact. The staging runs on its own
  // copy of the fan-out, as deep as the rows' own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_load_r <= '0;
      swap_line_r <= '0;
      swap_done_r <= 1'b0;
    end else begin
      gain_load_r <= {gain_load_r[ARRAY_FAN_LAT-1:1], i_wload_valid};
      swap_line_r <= {swap_line_r[ARRAY_FAN_LAT-1:1], i_filt_valid && i_filt_swap};
      swap_done_r <= swap_line_r[ARRAY_FAN_LAT];
    end
  end

  always_ff @(posedge i_clk) begin
    swap_set_r <= {swap_set_r[ARRAY_FAN_LAT-1:1], !active_r};
    if (i_wload_valid) begin
      gain_index_r[1] <= i_wload_index;
      gain_value_r[1] <= i_wload_gain;
    end
    for (int s = 2; s <= ARRAY_FAN_LAT; s++) begin
      if (gain_load_r[s-1]) begin
        gain_index_r[s] <= gain_index_r[s-1];
        gain_value_r[s] <= gain_value_r[s-1];
      end
    end
    if (gain_load_r[ARRAY_FAN_LAT]) begin
      staged_gain_r[gain_index_r[ARRAY_FAN_LAT][WORD_W-1:1]] <= gain_value_r[ARRAY_FAN_LAT];
    end
    if (swap_line_r[ARRAY_FAN_LAT]) begin
      gain_r[swap_set_r[ARRAY_FAN_LAT]] <= staged_gain_r;
    end
  end

  assign o_swap_done = swap_done_r;

  // Output stage
  // Uplink rows give layers 0 to 15, downlink rows give two antennas each.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= filt_stage_r[STAGES-1] && (beat_r[STAGES-1].dir == DIR_DL
          || beat_r[STAGES-1].last || beat_r[STAGES-1].tag.marker);
    end
  end

  always_ff @(posedge i_clk) begin
    if (filt_stage_r[STAGES-1]) begin
      res_dir_r  <= beat_r[STAGES-1].dir;
      res_half_r <= beat_r[STAGES-1].half;
      res_last_r <= beat_r[STAGES-1].last;
      res_tag_r  <= beat_r[STAGES-1].tag;
      res_gain_r <= gain_r[beat_r[STAGES-1].set];
      for (int n = 0; n < LANES; n++) begin
        if (beat_r[STAGES-1].dir == DIR_DL) begin
          res_data_r[n] <= row_res[n/HALVES][n%HALVES];
          res_exp_r[n]  <= row_exp[n/HALVES][n%HALVES];
        end else if (n < ROWS) begin
          res_data_r[n] <= row_res[n][0];
          res_exp_r[n]  <= row_exp[n][0];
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

  // Drain output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_line_r <= '0;
    end else begin
      drain_line_r <= {drain_line_r[ARRAY_DRAIN_LAT-1:1], i_drain_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    drain_data_r <= drain_gather_r[0] | drain_gather_r[1];
  end

  assign o_drain_valid = drain_line_r[ARRAY_DRAIN_LAT];
  assign o_drain_data  = drain_data_r;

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
          - (SWAP_SEQ_W + 1)'(swap_done_r);
    end
  end

  // Words in the shadow set at the group stages since the last swap. A load starts with word 0, so
  // word 0 begins a new set of words, which also covers a reload of a shadow set before its swap.
  always_comb begin
    shadow_words = shadow_words_r;
    if (gain_load_r[ARRAY_FAN_LAT]) begin
      if (gain_index_r[ARRAY_FAN_LAT] == '0) begin
        shadow_words = '0;
      end
      shadow_words[gain_index_r[ARRAY_FAN_LAT]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_words_r <= '0;
    end else if (swap_line_r[ARRAY_FAN_LAT]) begin
      shadow_words_r <= '0;
    end else begin
      shadow_words_r <= shadow_words;
    end
  end

  // Drain requests as they reach the group stage and the groups' drain registers
  logic [2:1] drain_group_valid_r;
  drain_t drain_group_r[2:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_group_valid_r <= '0;
    end else begin
      drain_group_valid_r <= {drain_group_valid_r[1], drain_half_valid_r[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    drain_group_r[1] <= drain_half_r[0];
    drain_group_r[2] <= drain_group_r[1];
  end

  // The array's latencies are the depths of its stages
  initial begin
    if (ARRAY_FILT_LAT != ARRAY_FAN_LAT + ARRAY_ROW_LAT - 1 + ARRAY_GATHER_LAT
        || ARRAY_DRAIN_LAT != ARRAY_FAN_LAT + ARRAY_GATHER_LAT || ARRAY_FAN_LAT != 3
        || ARRAY_GATHER_LAT != 3 || GROUPS != HALVES * HALF_GROUPS || HALF_GROUPS != 2) begin
      $fatal(1, "lm_array: package latencies do not match the array's stages");
    end
  end

  // A group puts in only the lanes of its own rows, so the gather can merge the groups with an OR.
  // Mode 0 takes all lanes from the group of the row, mode 1 lane n from row n mod 16.
  for (genvar g = 0; g < GROUPS; g++) begin : g_drain_owner
    for (genvar n = 0; n < LANES; n++) begin : g_lane
      localparam int MODE1_GROUP = (n % HALF_LANES) / GROUP_ROWS;

      a_drain_lane_owner :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(drain_group_valid_r[2] && (drain_group_r[2].mode ? MODE1_GROUP == g
          : int'(drain_group_r[2].index) / GROUP_ROWS == g)) |-> group_drain[g][n] == '0)
      else $error("lm_array: drain lane %0d from group %0d, which does not own it", n, g);
    end
  end

  // Filter and build share the operand bus and the multipliers
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_filt_valid && i_bld_valid))
  else $error("lm_array: filter beat and build step in one cycle");

  // No load word may enter between a swap and its o_swap_done, because it could only belong to the
  // set that the swap frees.
  a_load_after_swap_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wload_valid |-> swaps_open_r == '0 && !(i_filt_valid && i_filt_swap))
  else $error("lm_array: load word before the swap that frees its set has passed");

  // A swap must find one whole load in the shadow set, so no word of the next block reached it early
  a_swap_whole_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap_line_r[ARRAY_FAN_LAT] |-> &shadow_words)
  else $error("lm_array: swap to a set without one whole load, words %h", shadow_words);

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
