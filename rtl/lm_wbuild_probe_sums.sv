// Products, sums and output queue of the uplink probe
//
// Every step pairs one row word with the H words of four layers in the same antenna half. We
// multiply them in 128 complex MACs, sum over the lanes and join the two halves, giving T[k][j]
// of four layers. The diagonal is kept apart, the other layers' squared magnitudes are added over
// the groups of the row in three pieces, and each finished row goes into the output FIFO.
module lm_wbuild_probe_sums
  import lm_pkg::*;
#(
    parameter int STEP_LAYERS = 4,
    parameter int SUM_DEPTH   = 16,
    parameter int DIAG_W      = 40,
    parameter int INTF_W      = 82,
    parameter int ROWPOW_W    = 38
) (
    input logic i_clk,
    input logic i_rst_n,

    // Steps at issue
    input logic                   i_step_valid,
    input logic [     KIDX_W-1:0] i_step_layer,
    input logic                   i_step_second_half,
    input logic                   i_step_half_last,
    input logic                   i_step_group_first,
    input logic                   i_step_row_last,
    input logic                   i_step_block_last,
    input logic [STEP_LAYERS-1:0] i_step_live,
    input logic [STEP_LAYERS-1:0] i_step_diag,

    // Operands, one cycle after issue
    input cplx16_t [LANES-1:0] i_row_word,
    input cplx16_t [STEP_LAYERS-1:0][LANES-1:0] i_h_words,

    // Sums out
    output logic                       o_sum_valid,
    input  logic                       i_sum_ready,
    output logic        [  KIDX_W-1:0] o_sum_layer,
    output logic                       o_sum_last,
    output logic signed [  DIAG_W-1:0] o_sum_diag_re,
    output logic signed [  DIAG_W-1:0] o_sum_diag_im,
    output logic        [  INTF_W-1:0] o_sum_intf,
    output logic        [ROWPOW_W-1:0] o_sum_norm
);

  localparam int GROUPS = K_MAX / STEP_LAYERS;
  localparam int GROUP_W = $clog2(GROUPS);

  // Number widths, all exact
  localparam int PRODUCT_W = 2 * SAMPLE_W;
  localparam int PAIR_W = PRODUCT_W + 1;
  localparam int PART_W = PAIR_W + $clog2(LANES);
  localparam int CROSS_W = PART_W + 1;
  localparam int MAG_W = CROSS_W - 1;
  localparam int PIECE_IN_W = MAG_W / 2;
  localparam int PIECE_W = 2 * PIECE_IN_W;
  localparam int COMPONENTS = 2 * STEP_LAYERS;
  localparam int PIECE_SUM_W = PIECE_W + 1 + $clog2(COMPONENTS);
  localparam int PIECE_ACC_W = PIECE_W + $clog2(COMPONENTS) + GROUP_W;
  localparam int MID_SHIFT = PIECE_IN_W + 1;
  localparam int HIGH_SHIFT = 2 * PIECE_IN_W;
  localparam int LOW_W = PIECE_ACC_W + MID_SHIFT + 1;
  localparam int INTF_FULL_W = PIECE_ACC_W + HIGH_SHIFT + 1;
  localparam int ROWPOW_FULL_W = PART_W;

  // Stage of each step after issue
  localparam int ST_PRODUCT = 1;
  localparam int ST_PART = ST_PRODUCT + 2 + $clog2(LANES);
  localparam int ST_MAG = ST_PART + 1;
  localparam int ST_PIECE = ST_MAG + 1;
  localparam int ST_ACC = ST_PIECE + 1 + $clog2(COMPONENTS);
  localparam int ST_LOW = ST_ACC + 1;
  localparam int ST_HIGH = ST_LOW + 1;
  localparam int ST_PUSH = ST_HIGH + 1;

  typedef struct packed {
    logic [KIDX_W-1:0]      layer;
    logic                   second_half;
    logic                   half_last;
    logic                   group_first;
    logic                   row_last;
    logic                   block_last;
    logic [STEP_LAYERS-1:0] live;
    logic [STEP_LAYERS-1:0] diag;
  } step_t;

  typedef struct packed {
    logic [KIDX_W-1:0]         layer;
    logic                      last;
    logic signed [CROSS_W-1:0] diag_re;
    logic signed [CROSS_W-1:0] diag_im;
    logic [INTF_FULL_W-1:0]    intf;
    logic [ROWPOW_FULL_W-1:0]  rowpow;
  } sum_t;

  // Step line
  logic [ST_PUSH:ST_PRODUCT] step_valid_r;
  step_t step_r[ST_PRODUCT:ST_PUSH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= '0;
    end else begin
      step_valid_r <= {step_valid_r[ST_PUSH-1:ST_PRODUCT], i_step_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    step_r[ST_PRODUCT] <= '{
        layer: i_step_layer,
        second_half: i_step_second_half,
        half_last: i_step_half_last,
        group_first: i_step_group_first,
        row_last: i_step_row_last,
        block_last: i_step_block_last,
        live: i_step_live,
        diag: i_step_diag
    };
    for (int s = ST_PRODUCT + 1; s <= ST_PUSH; s++) step_r[s] <= step_r[s-1];
  end

  // Products, then complex pairs
  logic signed [PRODUCT_W-1:0] re_re_r[STEP_LAYERS][LANES];
  logic signed [PRODUCT_W-1:0] im_im_r[STEP_LAYERS][LANES];
  logic signed [PRODUCT_W-1:0] re_im_r[STEP_LAYERS][LANES];
  logic signed [PRODUCT_W-1:0] im_re_r[STEP_LAYERS][LANES];
  logic signed [PRODUCT_W-1:0] row_re_sq_r[LANES];
  logic signed [PRODUCT_W-1:0] row_im_sq_r[LANES];
  logic signed [PAIR_W-1:0] pair_re_r[STEP_LAYERS][LANES];
  logic signed [PAIR_W-1:0] pair_im_r[STEP_LAYERS][LANES];
  logic signed [PAIR_W-1:0] lane_pow_r[LANES];

  for (genvar n = 0; n < LANES; n++) begin : g_lane
    for (genvar b = 0; b < STEP_LAYERS; b++) begin : g_layer
      always_ff @(posedge i_clk) begin
        re_re_r[b][n] <= i_row_word[n].re * i_h_words[b][n].re;
        im_im_r[b][n] <= i_row_word[n].im * i_h_words[b][n].im;
        re_im_r[b][n] <= i_row_word[n].re * i_h_words[b][n].im;
        im_re_r[b][n] <= i_row_word[n].im * i_h_words[b][n].re;
      end

      always_ff @(posedge i_clk) begin
        pair_re_r[b][n] <= PAIR_W'(re_re_r[b][n]) - PAIR_W'(im_im_r[b][n]);
        pair_im_r[b][n] <= PAIR_W'(re_im_r[b][n]) + PAIR_W'(im_re_r[b][n]);
      end
    end

    always_ff @(posedge i_clk) begin
      row_re_sq_r[n] <= i_row_word[n].re * i_row_word[n].re;
      row_im_sq_r[n] <= i_row_word[n].im * i_row_word[n].im;
      lane_pow_r[n]  <= PAIR_W'(row_re_sq_r[n]) + PAIR_W'(row_im_sq_r[n]);
    end
  end

  // Antenna sums
  logic signed [PART_W-1:0] part_re  [STEP_LAYERS];
  logic signed [PART_W-1:0] part_im  [STEP_LAYERS];
  logic signed [PART_W-1:0] part_pow;

  for (genvar b = 0; b < STEP_LAYERS; b++) begin : g_part
    lm_gram_tree #(
        .TERMS(LANES),
        .IN_W (PAIR_W)
    ) u_tree_re (
        .i_clk  (i_clk),
        .i_terms(pair_re_r[b]),
        .o_sum  (part_re[b])
    );

    lm_gram_tree #(
        .TERMS(LANES),
        .IN_W (PAIR_W)
    ) u_tree_im (
        .i_clk  (i_clk),
        .i_terms(pair_im_r[b]),
        .o_sum  (part_im[b])
    );
  end

  lm_gram_tree #(
      .TERMS(LANES),
      .IN_W (PAIR_W)
  ) u_tree_pow (
      .i_clk  (i_clk),
      .i_terms(lane_pow_r),
      .o_sum  (part_pow)
  );

  // Halves added, T of four layers and the row power
  logic part_valid;
  logic part_second;
  logic part_row_pow;
  logic signed [PART_W-1:0] first_re_r[STEP_LAYERS];
  logic signed [PART_W-1:0] first_im_r[STEP_LAYERS];
  logic signed [CROSS_W-1:0] cross_re_r[STEP_LAYERS];
  logic signed [CROSS_W-1:0] cross_im_r[STEP_LAYERS];
  logic signed [PART_W-1:0] first_pow_r;
  logic signed [CROSS_W-1:0] row_pow;
  logic signed [CROSS_W-1:0] row_pow_r;
  logic signed [CROSS_W-1:0] pow_line_r[ST_MAG:ST_PUSH];

  assign part_valid   = step_valid_r[ST_PART];
  assign part_second  = step_r[ST_PART].second_half;
  assign part_row_pow = step_r[ST_PART].group_first && step_r[ST_PART].half_last;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < STEP_LAYERS; b++) begin
      if (part_valid && !step_r[ST_PART].half_last) begin
        first_re_r[b] <= part_re[b];
        first_im_r[b] <= part_im[b];
      end
      cross_re_r[b] <= CROSS_W'(part_re[b]) + (part_second ? CROSS_W'(first_re_r[b]) : '0);
      cross_im_r[b] <= CROSS_W'(part_im[b]) + (part_second ? CROSS_W'(first_im_r[b]) : '0);
    end
  end

  assign row_pow = CROSS_W'(part_pow) + (part_second ? CROSS_W'(first_pow_r) : '0);

  always_ff @(posedge i_clk) begin
    if (part_valid && step_r[ST_PART].group_first) begin
      if (!step_r[ST_PART].half_last) first_pow_r <= part_pow;
      else row_pow_r <= row_pow;
    end
  end

  always_ff @(posedge i_clk) begin
    pow_line_r[ST_MAG] <= part_row_pow ? row_pow : row_pow_r;
    for (int s = ST_MAG + 1; s <= ST_PUSH; s++) pow_line_r[s] <= pow_line_r[s-1];
  end

  // Magnitudes for the interference, the diagonal kept apart
  logic mag_valid;
  logic [MAG_W-1:0] mag_r[COMPONENTS];
  logic signed [CROSS_W-1:0] diag_re;
  logic signed [CROSS_W-1:0] diag_im;
  logic signed [CROSS_W-1:0] diag_re_r;
  logic signed [CROSS_W-1:0] diag_im_r;
  logic signed [CROSS_W-1:0] diag_re_line_r[ST_PIECE:ST_PUSH];
  logic signed [CROSS_W-1:0] diag_im_line_r[ST_PIECE:ST_PUSH];
  logic diag_here;

  assign mag_valid = step_valid_r[ST_MAG];

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [CROSS_W-1:0] x);
    return MAG_W'(x < 0 ? -x : x);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < STEP_LAYERS; b++) begin
      if (step_r[ST_MAG].live[b] && !step_r[ST_MAG].diag[b]) begin
        mag_r[2*b]   <= magnitude(cross_re_r[b]);
        mag_r[2*b+1] <= magnitude(cross_im_r[b]);
      end else begin
        mag_r[2*b]   <= '0;
        mag_r[2*b+1] <= '0;
      end
    end
  end

  always_comb begin
    diag_here = step_r[ST_MAG].half_last && step_r[ST_MAG].diag != '0;
    diag_re   = '0;
    diag_im   = '0;
    for (int b = 0; b < STEP_LAYERS; b++) begin
      if (step_r[ST_MAG].diag[b]) begin
        diag_re = cross_re_r[b];
        diag_im = cross_im_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mag_valid && diag_here) begin
      diag_re_r <= diag_re;
      diag_im_r <= diag_im;
    end
    diag_re_line_r[ST_PIECE] <= diag_here ? diag_re : diag_re_r;
    diag_im_line_r[ST_PIECE] <= diag_here ? diag_im : diag_im_r;
    for (int s = ST_PIECE + 1; s <= ST_PUSH; s++) begin
      diag_re_line_r[s] <= diag_re_line_r[s-1];
      diag_im_line_r[s] <= diag_im_line_r[s-1];
    end
  end

  // Squares in three pieces: |x|^2 = high^2 2^38 + high low 2^20 + low^2
  logic signed [PIECE_W:0] piece_high_r[COMPONENTS];
  logic signed [PIECE_W:0] piece_mid_r [COMPONENTS];
  logic signed [PIECE_W:0] piece_low_r [COMPONENTS];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      logic [PIECE_W-1:0] high;
      logic [PIECE_W-1:0] low;
      high = PIECE_W'(mag_r[c][PIECE_IN_W+:PIECE_IN_W]);
      low  = PIECE_W'(mag_r[c][PIECE_IN_W-1:0]);
      piece_high_r[c] <= (PIECE_W + 1)'(high * high);
      piece_mid_r[c]  <= (PIECE_W + 1)'(high * low);
      piece_low_r[c]  <= (PIECE_W + 1)'(low * low);
    end
  end

  logic signed [PIECE_SUM_W-1:0] sum_high;
  logic signed [PIECE_SUM_W-1:0] sum_mid;
  logic signed [PIECE_SUM_W-1:0] sum_low;

  lm_gram_tree #(
      .TERMS(COMPONENTS),
      .IN_W (PIECE_W + 1)
  ) u_tree_high (
      .i_clk  (i_clk),
      .i_terms(piece_high_r),
      .o_sum  (sum_high)
  );

  lm_gram_tree #(
      .TERMS(COMPONENTS),
      .IN_W (PIECE_W + 1)
  ) u_tree_mid (
      .i_clk  (i_clk),
      .i_terms(piece_mid_r),
      .o_sum  (sum_mid)
  );

  lm_gram_tree #(
      .TERMS(COMPONENTS),
      .IN_W (PIECE_W + 1)
  ) u_tree_low (
      .i_clk  (i_clk),
      .i_terms(piece_low_r),
      .o_sum  (sum_low)
  );

  // Interference over the groups of a row, kept as three pieces
  logic [PIECE_ACC_W-1:0] acc_high_r;
  logic [PIECE_ACC_W-1:0] acc_mid_r;
  logic [PIECE_ACC_W-1:0] acc_low_r;

  always_ff @(posedge i_clk) begin
    if (step_valid_r[ST_ACC] && step_r[ST_ACC].half_last) begin
      acc_high_r <= PIECE_ACC_W'(sum_high) + (step_r[ST_ACC].group_first ? '0 : acc_high_r);
      acc_mid_r  <= PIECE_ACC_W'(sum_mid) + (step_r[ST_ACC].group_first ? '0 : acc_mid_r);
      acc_low_r  <= PIECE_ACC_W'(sum_low) + (step_r[ST_ACC].group_first ? '0 : acc_low_r);
    end
  end

  // Pieces joined over two stages, each add at most 44 bits wide
  logic [LOW_W-1:0] joined_low_r;
  logic [PIECE_ACC_W-1:0] joined_high_r;
  logic [INTF_FULL_W-1:0] intf_r;

  always_ff @(posedge i_clk) begin
    joined_low_r <= {
      (LOW_W - MID_SHIFT)'(acc_low_r[PIECE_ACC_W-1:MID_SHIFT]) + (LOW_W - MID_SHIFT)'(acc_mid_r),
      acc_low_r[MID_SHIFT-1:0]
    };
    joined_high_r <= acc_high_r;
  end

  always_ff @(posedge i_clk) begin
    intf_r <= {
      (INTF_FULL_W - HIGH_SHIFT)'(joined_low_r[LOW_W-1:HIGH_SHIFT])
          + (INTF_FULL_W - HIGH_SHIFT)'(joined_high_r),
      joined_low_r[HIGH_SHIFT-1:0]
    };
  end

  // Output FIFO
  logic sum_push;
  logic sum_push_ready;
  sum_t sum_in;
  sum_t sum_out;
  logic [$clog2(SUM_DEPTH+1)-1:0] unused_sum_count;

  assign sum_push = step_valid_r[ST_PUSH] && step_r[ST_PUSH].row_last;
  assign sum_in = '{
          layer: step_r[ST_PUSH].layer,
          last: step_r[ST_PUSH].block_last,
          diag_re: diag_re_line_r[ST_PUSH],
          diag_im: diag_im_line_r[ST_PUSH],
          intf: intf_r,
          rowpow: ROWPOW_FULL_W'(pow_line_r[ST_PUSH])
      };

  lm_fifo #(
      .WIDTH  ($bits(sum_t)),
      .DEPTH  (SUM_DEPTH),
      .USE_RAM(1'b0)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_push),
      .o_ready(sum_push_ready),
      .i_data (sum_in),
      .o_valid(o_sum_valid),
      .i_ready(i_sum_ready),
      .o_data (sum_out),
      .o_count(unused_sum_count)
  );

  assign o_sum_layer = sum_out.layer;
  assign o_sum_last = sum_out.last;
  assign o_sum_diag_re = DIAG_W'(sum_out.diag_re);
  assign o_sum_diag_im = DIAG_W'(sum_out.diag_im);
  assign o_sum_intf = INTF_W'(sum_out.intf);
  assign o_sum_norm = ROWPOW_W'(sum_out.rowpow);

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_result_widths :
    assert (DIAG_W >= CROSS_W && INTF_W >= INTF_FULL_W && ROWPOW_W >= ROWPOW_FULL_W)
    else $fatal(1, "lm_wbuild_probe_sums: result ports narrower than the exact sums");
  end

  logic [KIDX_W-1:0] out_layer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_layer_r <= '0;
    end else if (o_sum_valid && i_sum_ready) begin
      out_layer_r <= o_sum_last ? '0 : out_layer_r + 1'b1;
    end
  end

  a_sum_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sum_valid && !i_sum_ready |=> o_sum_valid && $stable(
      sum_out
  ))
  else $error("lm_wbuild_probe_sums: sum withdrawn or changed while stalled");

  a_sum_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sum_valid |-> o_sum_layer == out_layer_r)
  else $error("lm_wbuild_probe_sums: sum of layer %0d, expected %0d", o_sum_layer, out_layer_r);

  a_sum_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_push |-> sum_push_ready)
  else $error("lm_wbuild_probe_sums: sum pushed into a full FIFO");

  a_diag_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid |-> $onehot0(i_step_diag))
  else $error("lm_wbuild_probe_sums: step with more than one diagonal layer");
`endif

endmodule
