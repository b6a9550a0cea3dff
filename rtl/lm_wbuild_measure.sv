// Measurement stage of lm_wbuild
//
// A built block's held words are read once more and rounded to the filter rows t. On the uplink
// the rows go to lm_wbuild_probe, row k then its second half, and the probe's per-layer sums pass
// on to the factor stage. On the downlink we square and add t per layer here (Pw_k) and send the
// K sums ourselves once the block is read. A small queue of descriptors keeps the factor feed in
// block order, so the probe and the reads of the next block can run ahead of it.
module lm_wbuild_measure
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Block from the build stage
    input  logic    i_blk_valid,
    output logic    o_blk_ready,
    input  wb_blk_t i_blk,

    // Hold RAM reads
    output logic                        o_hold_ren,
    output logic      [HOLD_ADDR_W-1:0] o_hold_raddr,
    input  logic                        i_hold_grant,
    input  cplx_acc_t [      LANES-1:0] i_hold_rdata,

    // Probe rows and sums
    output logic                     o_row_valid,
    input  logic                     i_row_ready,
    output cplx16_t     [ LANES-1:0] o_row_data,
    input  logic                     i_sum_valid,
    output logic                     o_sum_ready,
    input  logic        [KIDX_W-1:0] i_sum_layer,
    input  logic                     i_sum_last,
    input  logic signed [DIAG_W-1:0] i_sum_diag_re,
    input  logic signed [DIAG_W-1:0] i_sum_diag_im,
    input  logic        [INTF_W-1:0] i_sum_intf,
    input  logic        [ POW_W-1:0] i_sum_norm,

    // Factor stage
    output logic                     o_meas_valid,
    input  logic                     i_meas_ready,
    output logic                     o_meas_last,
    output logic        [KIDX_W-1:0] o_meas_layer,
    output dir_e                     o_meas_dir,
    output logic                     o_meas_live,
    output logic        [      31:0] o_meas_noise_var,
    output logic signed [VEXP_W-1:0] o_meas_value_exp,
    output logic signed [DIAG_W-1:0] o_meas_diag_re,
    output logic signed [DIAG_W-1:0] o_meas_diag_im,
    output logic        [INTF_W-1:0] o_meas_intf,
    output logic        [ POW_W-1:0] o_meas_pow,
    output logic                     o_meas_faint,
    output logic        [  FP_W-1:0] o_meas_spread,
    output logic        [  FP_W-1:0] o_meas_gdiag,

    // H slot release of a measured uplink block
    output logic               o_slot_free_valid,
    output logic [HSLOT_W-1:0] o_slot_free,

    // Block to the scaling stage
    output logic    o_out_valid,
    input  logic    i_out_ready,
    output wb_blk_t o_out_blk
);

  localparam int ROW_DEPTH = 4;
  localparam int ROW_COUNT_W = $clog2(ROW_DEPTH + 1);
  localparam int ROW_LAT = 3;
  localparam int POW_LAT = ROW_LAT + 4;
  localparam int BIAS = 127;
  localparam int BASE_OFFSET = 14;
  localparam int VEXP_FULL_W = VEXP_W + 3;
  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int LANE_POW_W = SQUARE_W + 1;
  localparam int PAIR_POW_W = LANE_POW_W + 1;
  localparam logic signed [VEXP_FULL_W-1:0] VEXP_HIGH = 127;
  localparam logic signed [VEXP_FULL_W-1:0] VEXP_LOW = -128;

  typedef enum logic [2:0] {
    M_IDLE,
    M_START,
    M_READ,
    M_WAIT,
    M_FEED,
    M_PASS
  } state_e;

  state_e state_r;
  wb_blk_t blk_r;
  logic uplink;
  logic two_halves;

  assign o_blk_ready = state_r == M_IDLE;
  assign uplink = blk_r.ctx.dir == DIR_UL;
  assign two_halves = blk_r.ctx.m > M_W'(LANES);

  always_ff @(posedge i_clk) begin
    if (i_blk_valid && o_blk_ready) begin
      blk_r <= i_blk;
    end
  end

  // Value exponent of a downlink layer, 2 (Z_k + E_k - 14 - floor(s/2)), held to 8 bits. The
  // reachable range is about -110 to 46.
  logic [K_MAX-1:0][VEXP_W-1:0] value_exp;

  always_comb begin
    for (int k = 0; k < K_MAX; k++) begin
      logic signed [VEXP_FULL_W-1:0] full;
      full = VEXP_FULL_W'(2) * (VEXP_FULL_W'(blk_r.z[k]) + VEXP_FULL_W'(blk_r.exp_max[k])
          - VEXP_FULL_W'(BIAS + BASE_OFFSET) - VEXP_FULL_W'(blk_r.ctx.info.s[NORM_W-1:1]));
      if (full > VEXP_HIGH) begin
        value_exp[k] = VEXP_W'(VEXP_HIGH);
      end else if (full < VEXP_LOW) begin
        value_exp[k] = VEXP_W'(VEXP_LOW);
      end else begin
        value_exp[k] = VEXP_W'(full);
      end
    end
  end

  // Read order: uplink row k, halves 0 and 1, word {k, h}; downlink every word {h, w} of the
  // halves in use
  logic [WORD_W-1:0] word_r;
  logic [WORD_W-1:0] word_next;
  logic word_last;
  logic read_issue;
  logic row_room;
  logic [ROW_COUNT_W-1:0] row_count;
  logic [ROW_COUNT_W-1:0] row_flight_r;
  logic row_push;
  logic feed_ready;
  logic feed_push;
  logic pipe_empty;

  always_comb begin
    if (uplink) begin
      word_next = two_halves ? word_r + 1'b1 : word_r + WORD_W'(2);
      word_last = K_W'(word_r[WORD_W-1:1]) == blk_r.ctx.k - 1'b1 && (word_r[0] || !two_halves);
    end else begin
      word_next = word_r + 1'b1;
      word_last = word_r[KIDX_W-1:0] == '1 && (word_r[WORD_W-1] || !two_halves);
    end
  end

  assign row_room = ROW_COUNT_W'(row_count + row_flight_r) < ROW_COUNT_W'(ROW_DEPTH);
  assign o_hold_ren = state_r == M_READ && (!uplink || row_room);
  assign o_hold_raddr = {blk_r.hold_slot, word_r};
  assign read_issue = o_hold_ren && i_hold_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= M_IDLE;
      word_r  <= '0;
    end else begin
      unique case (state_r)
        M_IDLE: begin
          word_r <= '0;
          if (i_blk_valid) state_r <= M_START;
        end
        M_START: begin
          if (!blk_r.built) begin
            state_r <= M_PASS;
          end else if (!uplink || feed_ready) begin
            state_r <= M_READ;
          end
        end
        M_READ: begin
          if (read_issue) begin
            word_r <= word_next;
            if (word_last) state_r <= M_WAIT;
          end
        end
        M_WAIT: begin
          if (pipe_empty) state_r <= uplink ? M_PASS : M_FEED;
        end
        M_FEED: begin
          if (feed_ready) state_r <= M_PASS;
        end
        M_PASS: begin
          if (i_out_ready) state_r <= M_IDLE;
        end
        default: state_r <= M_IDLE;
      endcase
    end
  end

  assign o_out_valid = state_r == M_PASS;
  assign o_out_blk   = blk_r;

  // Rounding to t
  logic [ROW_LAT-1:0] row_valid_r;
  logic [KIDX_W-1:0] row_layer_r;
  cplx16_t [LANES-1:0] row_t;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
    end else begin
      row_valid_r <= {row_valid_r[ROW_LAT-2:0], read_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_issue) begin
      row_layer_r <= word_r[WORD_W-1:1];
    end
  end

  lm_wbuild_row u_row (
      .i_clk  (i_clk),
      .i_dir  (blk_r.ctx.dir),
      .i_layer(row_layer_r),
      .i_z    (blk_r.z),
      .i_data (i_hold_rdata),
      .o_data (row_t)
  );

  // Uplink rows to the probe
  logic rows_ready;

  assign row_push = row_valid_r[ROW_LAT-1] && uplink;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_flight_r <= '0;
    end else begin
      row_flight_r <= row_flight_r + ROW_COUNT_W'(read_issue && uplink) - ROW_COUNT_W'(row_push);
    end
  end

  lm_fifo #(
      .WIDTH  (LANES * CPLX_W),
      .DEPTH  (ROW_DEPTH),
      .USE_RAM(1'b0)
  ) u_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_push),
      .o_ready(rows_ready),
      .i_data (row_t),
      .o_valid(o_row_valid),
      .i_ready(i_row_ready),
      .o_data (o_row_data),
      .o_count(row_count)
  );

  // Downlink column powers: squares, lane power, the two antennas of a layer, accumulation
  logic [POW_LAT-ROW_LAT-1:0] pow_valid_r;
  logic [LANES-1:0][SQUARE_W-1:0] square_re_r, square_im_r;
  logic [LANES-1:0][LANE_POW_W-1:0] lane_pow_r;
  logic [K_MAX-1:0][PAIR_POW_W-1:0] pair_pow_r;
  logic [K_MAX-1:0][POW_W-1:0] power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pow_valid_r <= '0;
    end else begin
      pow_valid_r <= {pow_valid_r[POW_LAT-ROW_LAT-2:0], row_valid_r[ROW_LAT-1] && !uplink};
    end
  end

  function automatic logic [SQUARE_W-1:0] square(input logic signed [SAMPLE_W-1:0] x);
    return SQUARE_W'(x * x);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      square_re_r[n] <= square(row_t[n].re);
      square_im_r[n] <= square(row_t[n].im);
      lane_pow_r[n]  <= LANE_POW_W'(square_re_r[n]) + LANE_POW_W'(square_im_r[n]);
    end
    for (int k = 0; k < K_MAX; k++) begin
      pair_pow_r[k] <= PAIR_POW_W'(lane_pow_r[k]) + PAIR_POW_W'(lane_pow_r[k+K_MAX]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == M_START) begin
      power_r <= '0;
    end else if (pow_valid_r[POW_LAT-ROW_LAT-2]) begin
      for (int k = 0; k < K_MAX; k++) begin
        power_r[k] <= power_r[k] + POW_W'(pair_pow_r[k]);
      end
    end
  end

  assign pipe_empty = row_valid_r == '0 && pow_valid_r == '0;

  // Factor feed descriptors, pushed when a measured uplink block starts or a downlink block has
  // been summed
  wb_feed_t feed_in;
  wb_feed_t feed_head;
  logic feed_valid;
  logic feed_pop;
  logic [1:0] feed_count;

  always_comb begin
    feed_in.dir = blk_r.ctx.dir;
    feed_in.k = blk_r.ctx.k;
    feed_in.slot = blk_r.ctx.info.slot;
    feed_in.noise_var = blk_r.ctx.noise_var;
    feed_in.live = blk_r.live;
    feed_in.value_exp = uplink ? '0 : value_exp;
    feed_in.power = uplink ? '0 : power_r;
    feed_in.faint = uplink ? '0 : blk_r.faint;
    feed_in.spread = uplink ? '0 : blk_r.spread;
    feed_in.gdiag = uplink ? '0 : blk_r.gdiag;
  end

  assign feed_push = state_r == M_START && blk_r.built && uplink && feed_ready
      || state_r == M_FEED && feed_ready;

  lm_fifo #(
      .WIDTH  ($bits(wb_feed_t)),
      .DEPTH  (2),
      .USE_RAM(1'b0)
  ) u_feed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(feed_push),
      .o_ready(feed_ready),
      .i_data (feed_in),
      .o_valid(feed_valid),
      .i_ready(feed_pop),
      .o_data (feed_head),
      .o_count(feed_count)
  );

  // Factor feed: the probe's sums on the uplink, the held powers on the downlink
  logic feed_uplink;
  logic [KIDX_W-1:0] feed_layer_r;
  logic [KIDX_W-1:0] layer;
  logic meas_take;

  assign feed_uplink = feed_head.dir == DIR_UL;
  assign layer = feed_uplink ? i_sum_layer : feed_layer_r;
  assign o_meas_valid = feed_valid && (!feed_uplink || i_sum_valid);
  assign o_sum_ready = feed_valid && feed_uplink && i_meas_ready;
  assign o_meas_last = feed_uplink ? i_sum_last : K_W'(feed_layer_r) == feed_head.k - 1'b1;
  assign o_meas_layer = layer;
  assign o_meas_dir = feed_head.dir;
  assign o_meas_live = feed_head.live[layer];
  assign o_meas_noise_var = feed_head.noise_var;
  assign o_meas_value_exp = feed_head.value_exp[layer];
  assign o_meas_diag_re = feed_uplink ? i_sum_diag_re : '0;
  assign o_meas_diag_im = feed_uplink ? i_sum_diag_im : '0;
  assign o_meas_intf = feed_uplink ? i_sum_intf : '0;
  assign o_meas_pow = feed_uplink ? i_sum_norm : feed_head.power[layer];
  assign o_meas_faint = feed_head.faint[layer];
  assign o_meas_spread = feed_head.spread[layer];
  assign o_meas_gdiag = feed_head.gdiag[layer];
  assign meas_take = o_meas_valid && i_meas_ready;
  assign feed_pop = meas_take && o_meas_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_layer_r <= '0;
    end else if (feed_pop) begin
      feed_layer_r <= '0;
    end else if (meas_take) begin
      feed_layer_r <= feed_layer_r + 1'b1;
    end
  end

  // The probe has read every H word of a block once its last sum is out
  logic slot_free_r;
  logic [HSLOT_W-1:0] slot_free_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= 1'b0;
    end else begin
      slot_free_r <= feed_pop && feed_uplink;
    end
  end

  always_ff @(posedge i_clk) begin
    if (feed_pop) slot_free_slot_r <= feed_head.slot;
  end

  assign o_slot_free_valid = slot_free_r;
  assign o_slot_free = slot_free_slot_r;

  logic unused_count;
  assign unused_count = ^feed_count;

  // Assertions
`ifndef SYNTHESIS
  a_row_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_push |-> rows_ready)
  else $error("lm_wbuild_measure: filter row pushed into a full queue");

  a_sum_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meas_valid && feed_uplink |-> i_sum_layer == feed_layer_r)
  else $error("lm_wbuild_measure: probe sum out of layer order");

  a_sums_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid |-> feed_valid)
  else $error("lm_wbuild_measure: probe sum without a measured block");

  a_last_at_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meas_valid && feed_uplink && i_sum_last |-> K_W'(i_sum_layer) == feed_head.k - 1'b1)
  else $error("lm_wbuild_measure: probe's last sum is not layer K - 1");

  a_meas_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meas_valid && !i_meas_ready |=> o_meas_valid)
  else $error("lm_wbuild_measure: factor beat withdrawn");
`endif

endmodule
