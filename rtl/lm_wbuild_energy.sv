// Column weights of a downlink block for the spread test of lm_wbuild_post
//
// lm_gram sends the K_MAX values N_j of every block it hands to lm_chol, in block order, and we
// queue them until the block's first G^-1 beat arrives. Then we pop exactly K_MAX of them, the
// last one marked. For a downlink block they become w_j = N_j rsqrt(N_j) through our own SFU and
// FMA and wait for post-processing, which takes them when it starts the block. Layers that are
// not live get w_j = 0, and an uplink block's values are dropped.
module lm_wbuild_energy
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Unloaded diagonal from lm_gram
    input logic       i_diag_valid,
    input diag_beat_t i_diag_beat,

    // Block start, at the first G^-1 beat of every block
    input logic      i_start,
    input blk_info_t i_start_info,

    // Weights to post-processing
    output logic                       o_w_valid,
    input  logic                       i_w_take,
    output logic [K_MAX-1:0][FP_W-1:0] o_w
);

  localparam int COUNT_W = KIDX_W + 1;
  localparam logic [KIDX_W-1:0] LAST_INDEX = KIDX_W'(K_MAX - 1);

  // Input register and queue
  logic diag_valid_r;
  diag_beat_t diag_beat_r;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  diag_beat_t queue_head;
  logic [$clog2(DIAG_QUEUE_DEPTH+1)-1:0] queue_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diag_valid_r <= 1'b0;
    end else begin
      diag_valid_r <= i_diag_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_diag_valid) diag_beat_r <= i_diag_beat;
  end

  lm_fifo #(
      .WIDTH  ($bits(diag_beat_t)),
      .DEPTH  (DIAG_QUEUE_DEPTH),
      .USE_RAM(1'b1)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(diag_valid_r),
      .o_ready(queue_ready),
      .i_data (diag_beat_r),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  // Block state
  logic busy_r;
  logic done_r;
  logic [K_MAX-1:0] live_r;
  logic downlink;
  logic start_take;

  assign downlink   = i_start_info.cfg.dir == DIR_DL;
  assign start_take = i_start && downlink && (!busy_r || i_w_take);

  always_ff @(posedge i_clk) begin
    if (start_take) begin
      for (int j = 0; j < K_MAX; j++) begin
        live_r[j] <= K_W'(j) < i_start_info.cfg.k && !i_start_info.dead_mask[j]
            && !i_start_info.failed && !i_start_info.poison;
      end
    end
  end

  // Pops: K_MAX values of every block, flushed, poisoned and failed ones included
  logic popping_r;
  logic pop_downlink_r;
  logic [KIDX_W-1:0] pop_index_r;

  assign queue_pop = popping_r && queue_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popping_r <= 1'b0;
      pop_downlink_r <= 1'b0;
      pop_index_r <= '0;
    end else if (i_start) begin
      popping_r <= 1'b1;
      pop_downlink_r <= downlink;
      pop_index_r <= '0;
    end else if (queue_pop) begin
      if (pop_index_r == LAST_INDEX) popping_r <= 1'b0;
      pop_index_r <= pop_index_r + 1'b1;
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
      sfu_valid_r <= queue_pop && pop_downlink_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sfu_x_r     <= queue_head.norm;
    sfu_layer_r <= pop_index_r;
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
        if (stored_r == COUNT_W'(K_MAX - 1)) done_r <= 1'b1;
      end
    end
  end

  assign o_w_valid = done_r;
  assign o_w = w_r;

  logic unused_info;
  assign unused_info = ^{i_start_info, queue_count};

  // Assertions
`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && downlink |-> !busy_r || i_w_take)
  else $error("lm_wbuild_energy: block start while the weights of the last one wait");

  a_start_when_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !popping_r)
  else $error("lm_wbuild_energy: block start before the last block's diagonal was popped");

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) diag_valid_r |-> queue_ready)
  else $error("lm_wbuild_energy: diagonal queue overflow, %0d queued", queue_count);

  a_pop_last_of_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_pop |-> queue_head.last == (pop_index_r == LAST_INDEX))
  else $error("lm_wbuild_energy: diagonal %0d marked last %b", pop_index_r, queue_head.last);

  a_take_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_take |-> done_r)
  else $error("lm_wbuild_energy: weights taken before they are complete");

  a_start_has_layers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_start_info.cfg.k != '0)
  else $error("lm_wbuild_energy: block without layers");
`endif

endmodule
