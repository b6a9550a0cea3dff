// Column weights of a downlink block for the spread test of lm_wbuild_post
//
// When a downlink block's first G^-1 beat arrives we read its H words once more, layer by layer
// with both halves, and sum the squared magnitudes of each layer exactly. That is the unloaded
// Gram diagonal G[j][j], which becomes N_j = cvt(G[j][j]) 2^-s and then w_j = N_j rsqrt(N_j)
// through our own SFU and FMA. The K weights wait for post-processing, which takes them when it
// starts the block. Layers that are not live get w_j = 0.
module lm_wbuild_energy
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Block start, at the first G^-1 beat of a downlink block
    input logic      i_start,
    input blk_info_t i_start_info,

    // H store reads, served HRD_TRIP cycles after they are taken
    output logic                  o_hrd_valid,
    input  logic                  i_hrd_ready,
    output logic [   HSLOT_W-1:0] o_hrd_slot,
    output logic [    KIDX_W-1:0] o_hrd_layer,
    output logic                  o_hrd_half,
    input  logic [ANT_DATA_W-1:0] i_hrd_data,

    // Weights to post-processing
    output logic                       o_w_valid,
    input  logic                       i_w_take,
    output logic [K_MAX-1:0][FP_W-1:0] o_w
);

  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int LANE_POW_W = SQUARE_W + 2;
  localparam int TREE_LEVELS = $clog2(LANES);
  localparam int WORD_POW_W = LANE_POW_W + TREE_LEVELS;
  localparam int ENERGY_W = POW_W;
  localparam int SUM_LAT = 2 + TREE_LEVELS;
  localparam int CVT_LAT = 3;
  localparam int FRAC_W = 23;
  localparam int COUNT_W = KIDX_W + 1;
  localparam int TRIP_LAT = HRD_TRIP + 1;

  // Block state
  logic busy_r;
  logic done_r;
  logic reading_r;
  logic [HSLOT_W-1:0] slot_r;
  logic [M_W-1:0] m_r;
  logic [K_W-1:0] k_r;
  logic [NORM_W-1:0] s_r;
  logic [K_MAX-1:0] live_r;
  logic two_halves;
  logic start_take;

  assign two_halves = m_r > M_W'(LANES);
  assign start_take = i_start && (!busy_r || i_w_take);

  always_ff @(posedge i_clk) begin
    if (start_take) begin
      slot_r <= i_start_info.slot;
      m_r    <= i_start_info.cfg.m;
      k_r    <= i_start_info.cfg.k;
      s_r    <= i_start_info.s;
      for (int j = 0; j < K_MAX; j++) begin
        live_r[j] <= K_W'(j) < i_start_info.cfg.k && !i_start_info.dead_mask[j]
            && !i_start_info.failed && !i_start_info.poison;
      end
    end
  end

  // Reads: layer j half 0, then half 1 when M > 32
  logic [KIDX_W-1:0] read_layer_r;
  logic read_half_r;
  logic read_take;
  logic read_last;

  assign o_hrd_valid = reading_r;
  assign o_hrd_slot  = slot_r;
  assign o_hrd_layer = read_layer_r;
  assign o_hrd_half  = read_half_r;
  assign read_take   = reading_r && i_hrd_ready;
  assign read_last   = K_W'(read_layer_r) == k_r - 1'b1 && (read_half_r || !two_halves);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
      read_layer_r <= '0;
      read_half_r <= 1'b0;
    end else if (start_take) begin
      reading_r <= 1'b1;
      read_layer_r <= '0;
      read_half_r <= 1'b0;
    end else if (read_take) begin
      if (read_last) reading_r <= 1'b0;
      if (read_half_r || !two_halves) begin
        read_half_r  <= 1'b0;
        read_layer_r <= read_layer_r + 1'b1;
      end else begin
        read_half_r <= 1'b1;
      end
    end
  end

  // Words in flight to the store and back, and into our own register, because the data comes
  // straight from the H store in lm_gram
  logic [TRIP_LAT-1:0] trip_valid_r;
  logic [TRIP_LAT-1:0] trip_half_r;
  logic [TRIP_LAT-1:0] trip_end_r;
  logic [TRIP_LAT-1:0][KIDX_W-1:0] trip_layer_r;
  logic layer_end;

  assign layer_end = read_half_r || !two_halves;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trip_valid_r <= '0;
    end else begin
      trip_valid_r <= {trip_valid_r[TRIP_LAT-2:0], read_take};
    end
  end

  always_ff @(posedge i_clk) begin
    trip_half_r  <= {trip_half_r[TRIP_LAT-2:0], read_half_r};
    trip_end_r   <= {trip_end_r[TRIP_LAT-2:0], layer_end};
    trip_layer_r <= {trip_layer_r[TRIP_LAT-2:0], read_layer_r};
  end

  // Squares of the lanes below M, lane powers, adder tree
  cplx16_t [LANES-1:0] word_r;
  logic [LANES-1:0][SQUARE_W-1:0] square_re_r, square_im_r;
  logic signed [LANE_POW_W-1:0] lane_pow_r[LANES];
  logic signed [WORD_POW_W-1:0] word_pow;
  logic [SUM_LAT-1:0] sum_valid_r;
  logic [SUM_LAT-1:0] sum_half_r;
  logic [SUM_LAT-1:0] sum_end_r;
  logic [SUM_LAT-1:0][KIDX_W-1:0] sum_layer_r;

  always_ff @(posedge i_clk) begin
    if (trip_valid_r[HRD_TRIP-1]) word_r <= i_hrd_data;
  end

  function automatic logic [SQUARE_W-1:0] square(input logic signed [SAMPLE_W-1:0] x);
    return SQUARE_W'(x * x);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      logic keep;
      keep = M_W'(LANES * int'(trip_half_r[TRIP_LAT-1]) + n) < m_r;
      square_re_r[n] <= keep ? square(word_r[n].re) : '0;
      square_im_r[n] <= keep ? square(word_r[n].im) : '0;
      lane_pow_r[n]  <= LANE_POW_W'(square_re_r[n]) + LANE_POW_W'(square_im_r[n]);
    end
  end

  lm_gram_tree #(
      .TERMS(LANES),
      .IN_W (LANE_POW_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_terms(lane_pow_r),
      .o_sum  (word_pow)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= '0;
    end else begin
      sum_valid_r <= {sum_valid_r[SUM_LAT-2:0], trip_valid_r[TRIP_LAT-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    sum_half_r  <= {sum_half_r[SUM_LAT-2:0], trip_half_r[TRIP_LAT-1]};
    sum_end_r   <= {sum_end_r[SUM_LAT-2:0], trip_end_r[TRIP_LAT-1]};
    sum_layer_r <= {sum_layer_r[SUM_LAT-2:0], trip_layer_r[TRIP_LAT-1]};
  end

  // Layer energy over both halves
  logic [ENERGY_W-1:0] energy_r;
  logic [ENERGY_W-1:0] energy_nxt;
  logic energy_valid_r;
  logic [KIDX_W-1:0] energy_layer_r;
  logic sum_out;

  assign sum_out = sum_valid_r[SUM_LAT-1];
  assign energy_nxt = (sum_half_r[SUM_LAT-1] ? energy_r : '0) + ENERGY_W'(word_pow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_valid_r <= 1'b0;
    end else begin
      energy_valid_r <= sum_out && sum_end_r[SUM_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_out) begin
      energy_r <= energy_nxt;
      energy_layer_r <= sum_layer_r[SUM_LAT-1];
    end
  end

  // N_j = cvt(G[j][j]) 2^-s, exact because G[j][j] >= 1 and s < 64
  logic [FP_W-1:0] energy_fp;
  logic [CVT_LAT-1:0] cvt_valid_r;
  logic [CVT_LAT-1:0][KIDX_W-1:0] cvt_layer_r;
  logic [FP_W-1:0] norm_fp;

  lm_wbuild_factor_cvt #(
      .IN_W(ENERGY_W)
  ) u_cvt (
      .i_clk  (i_clk),
      .i_value(energy_r),
      .o_fp   (energy_fp)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cvt_valid_r <= '0;
    end else begin
      cvt_valid_r <= {cvt_valid_r[CVT_LAT-2:0], energy_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    cvt_layer_r <= {cvt_layer_r[CVT_LAT-2:0], energy_layer_r};
  end

  always_comb begin
    norm_fp = '0;
    if (energy_fp[FP_W-2-:EXP_W] != '0) begin
      norm_fp = {1'b0, energy_fp[FP_W-2-:EXP_W] - EXP_W'(s_r), energy_fp[FRAC_W-1:0]};
    end
  end

  // rsqrt(N_j), then N_j times it
  logic sfu_valid_r;
  logic [FP_W-1:0] sfu_x_r;
  logic [KIDX_W-1:0] sfu_layer_r;
  logic sfu_out_valid;
  logic [FP_W-1:0] sfu_y;
  logic [FP_W+KIDX_W-1:0] sfu_out_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfu_valid_r <= 1'b0;
    end else begin
      sfu_valid_r <= cvt_valid_r[CVT_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    sfu_x_r     <= norm_fp;
    sfu_layer_r <= cvt_layer_r[CVT_LAT-1];
  end

  lm_sfu #(
      .TAG_W(FP_W + KIDX_W)
  ) u_sfu (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sfu_valid_r),
      .i_op   (SFU_RSQRT),
      .i_x    (sfu_x_r),
      .i_tag  ({sfu_x_r, sfu_layer_r}),
      .o_valid(sfu_out_valid),
      .o_y    (sfu_y),
      .o_tag  (sfu_out_tag)
  );

  logic fma_valid_r;
  logic [FP_W-1:0] fma_a_r, fma_b_r;
  logic [KIDX_W-1:0] fma_layer_r;
  logic fma_out_valid;
  logic [FP_W-1:0] fma_result;
  logic [FMA_LAT-1:0][KIDX_W-1:0] fma_layer_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fma_valid_r <= 1'b0;
    end else begin
      fma_valid_r <= sfu_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fma_a_r <= sfu_out_tag[FP_W+KIDX_W-1:KIDX_W];
    fma_b_r <= sfu_y;
    fma_layer_r <= sfu_out_tag[KIDX_W-1:0];
    fma_layer_line_r <= {fma_layer_line_r[FMA_LAT-2:0], fma_layer_r};
  end

  lm_fp32_fma u_fma (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fma_valid_r),
      .i_a     (fma_a_r),
      .i_b     (fma_b_r),
      .i_c     (FP_NEG_ZERO),
      .o_valid (fma_out_valid),
      .o_result(fma_result)
  );

  // Weights of the block; a layer that is not live keeps 0, because rsqrt(0) times 0 is a NaN
  logic [K_MAX-1:0][FP_W-1:0] w_r;
  logic [COUNT_W-1:0] stored_r;
  logic [KIDX_W-1:0] out_layer;

  assign out_layer = fma_layer_line_r[FMA_LAT-1];

  always_ff @(posedge i_clk) begin
    if (start_take) begin
      w_r <= '0;
    end else if (fma_out_valid && live_r[out_layer]) begin
      w_r[out_layer] <= fma_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      done_r   <= 1'b0;
      stored_r <= '0;
    end else begin
      if (start_take) begin
        busy_r   <= 1'b1;
        done_r   <= 1'b0;
        stored_r <= '0;
      end else if (i_w_take) begin
        busy_r <= 1'b0;
        done_r <= 1'b0;
      end else if (fma_out_valid) begin
        stored_r <= stored_r + 1'b1;
        if (K_W'(stored_r) == k_r - 1'b1) done_r <= 1'b1;
      end
    end
  end

  assign o_w_valid = done_r;
  assign o_w = w_r;

  logic unused_info;
  assign unused_info = ^{i_start_info, energy_fp[FP_W-1]};

  // Assertions
`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r || i_w_take)
  else $error("lm_wbuild_energy: block start while the weights of the last one wait");

  a_take_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_take |-> done_r)
  else $error("lm_wbuild_energy: weights taken before they are complete");

  a_start_has_layers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_start_info.cfg.k != '0)
  else $error("lm_wbuild_energy: block without layers");
`endif

endmodule
