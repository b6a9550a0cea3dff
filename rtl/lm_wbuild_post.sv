// Post-processing of G^-1 for lm_wbuild
//
// A block passes two stages here, each holding one block: input (lm_wbuild_input writes the
// 136 beats into the lanes' column stores) and post, a fixed program in which sixteen lanes run
// the same operation each cycle, lane k working on output layer k. The uplink row is G^-1 as it
// is, the downlink column is first scaled by rsqrt of its diagonal through the SFU. Two passes
// follow over each row or column, the first for its largest exponent and the second for the hi
// and lo operand words. A downlink block also runs the spread chain of its columns on a second
// FMA per lane, which reads one column entry every CHAIN_STEP cycles and holds the passes up for
// a cycle where a read meets them.
module lm_wbuild_post
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [JOBS-1:0] i_job_cancel,

    // G^-1 from lm_chol
    input  logic      i_inv_valid,
    output logic      o_inv_ready,
    input  logic      i_inv_first,
    input  logic      i_inv_last,
    input  blk_info_t i_inv_info,
    input  cplx_fp_t  i_inv_data,

    // Column weights w_j of a downlink block
    input  logic                       i_w_valid,
    output logic                       o_w_take,
    input  logic [K_MAX-1:0][FP_W-1:0] i_w,

    // Operand store writes and bank release
    output logic                      o_operand_wen,
    output logic [OPERAND_ADDR_W-1:0] o_operand_waddr,
    output logic [     OPERAND_W-1:0] o_operand_wdata,
    input  logic                      i_operand_free_valid,
    input  logic                      i_operand_free_bank,

    // Block to the build stage
    output logic     o_blk_valid,
    input  logic     i_blk_ready,
    output wb_ctx_t  o_blk_ctx,
    output wb_post_t o_blk_post,
    output logic     o_blk_operand_bank
);

  localparam int R_COUNT_W = $clog2(2 * R_OPS + 1);

  // Input stage
  logic [K_MAX-1:0] col_wen;
  logic [K_MAX-1:0][COL_ADDR_W-1:0] col_waddr;
  cplx_fp_t [K_MAX-1:0] col_wdata;
  logic in_full;
  wb_ctx_t in_ctx;
  logic [COL_BANK_W-1:0] in_bank;
  logic post_busy_r;
  logic [COL_BANK_W-1:0] post_bank_r;
  logic post_start;
  logic post_to_build;
  logic [OPERAND_BANKS-1:0] operand_busy_r;
  logic post_operand_next_r;

  assign post_start = in_full && !post_busy_r && !operand_busy_r[post_operand_next_r]
      && (in_ctx.dir == DIR_UL || i_w_valid);
  assign o_w_take = post_start && in_ctx.dir == DIR_DL;

  lm_wbuild_input u_input (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_cancel     (i_job_cancel),
      .i_inv_valid      (i_inv_valid),
      .o_inv_ready      (o_inv_ready),
      .i_inv_first      (i_inv_first),
      .i_inv_last       (i_inv_last),
      .i_inv_info       (i_inv_info),
      .i_inv_data       (i_inv_data),
      .o_col_wen        (col_wen),
      .o_col_waddr      (col_waddr),
      .o_col_wdata      (col_wdata),
      .o_blk_valid      (in_full),
      .i_blk_take       (post_start),
      .o_blk_ctx        (in_ctx),
      .o_blk_bank       (in_bank),
      .i_bank_free_valid(post_to_build),
      .i_bank_free      (post_bank_r)
  );

  // Post stage
  wb_ctx_t post_ctx_r;
  logic [POST_T_W-1:0] post_t_r;
  logic [POST_T_W-1:0] load_t;
  logic [POST_T_W-1:0] scan_t;
  logic [POST_T_W-1:0] end_t;
  logic [R_COUNT_W-1:0] r_count_r;
  logic post_operand_r;
  logic post_done;
  logic uplink;
  logic [KIDX_W:0] gaps_r;

  assign uplink = post_ctx_r.dir == DIR_UL;
  assign scan_t = POST_T_W'(uplink ? T_SCAN_UL : T_SCAN_DL);
  assign end_t = uplink ? POST_T_W'(T_POST_END_UL) : POST_T_W'(T_POST_END_DL) + POST_T_W'(gaps_r);
  assign post_done = post_busy_r && post_t_r >= end_t
      && (uplink || post_t_r >= POST_T_W'(T_BOUND_END));
  assign post_to_build = post_done && i_blk_ready;
  assign load_t = post_t_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_busy_r <= 1'b0;
      post_t_r <= '0;
      operand_busy_r <= '0;
      post_operand_next_r <= 1'b0;
    end else begin
      if (post_start) begin
        post_busy_r <= 1'b1;
        post_t_r <= '0;
        post_operand_next_r <= !post_operand_next_r;
      end else if (post_to_build) begin
        post_busy_r <= 1'b0;
      end else if (post_busy_r && !post_done) begin
        post_t_r <= load_t;
      end
      for (int b = 0; b < OPERAND_BANKS; b++) begin
        if (post_start && post_operand_next_r == 1'(b)) begin
          operand_busy_r[b] <= 1'b1;
        end else if (i_operand_free_valid && i_operand_free_bank == 1'(b)) begin
          operand_busy_r[b] <= 1'b0;
        end
      end
    end
  end

  logic [K_MAX-1:0][FP_W-1:0] w_r;

  always_ff @(posedge i_clk) begin
    if (post_start) begin
      post_ctx_r <= in_ctx;
      post_bank_r <= in_bank;
      post_operand_r <= post_operand_next_r;
      w_r <= i_w;
    end
  end

  // Spread chain of the downlink: column entry j is read at T_CHAIN + j CHAIN_STEP, its re step
  // issues two cycles later and its im step FMA_LAT after that. S_k^2 follows the last step.
  localparam int CHAIN_PHASE_W = $clog2(CHAIN_STEP);
  localparam int CHAIN_IM = 2 + FMA_LAT;

  logic chain_run;
  logic [CHAIN_PHASE_W-1:0] chain_phase_r;
  logic [KIDX_W:0] chain_index_r;
  logic chain_read;
  logic chain_load_r;
  logic chain_steps;
  logic chain_op;
  logic chain_first;
  logic chain_im;
  logic spread_op;
  logic spread_wen;
  logic [FP_W-1:0] chain_w_r;

  assign chain_run = post_busy_r && !uplink && post_t_r >= POST_T_W'(T_CHAIN);
  assign chain_steps = chain_index_r < (KIDX_W + 1)'(K_MAX);
  assign chain_read = chain_run && chain_steps && chain_phase_r == '0;
  assign chain_op = chain_run && chain_steps
      && (chain_phase_r == CHAIN_PHASE_W'(2) || chain_phase_r == CHAIN_PHASE_W'(CHAIN_IM));
  assign chain_first = chain_index_r == '0 && chain_phase_r == CHAIN_PHASE_W'(2);
  assign chain_im = chain_phase_r == CHAIN_PHASE_W'(CHAIN_IM);
  assign spread_op = chain_run && !chain_steps && chain_phase_r == CHAIN_PHASE_W'(2);
  assign spread_wen = chain_run && !chain_steps && chain_phase_r == CHAIN_PHASE_W'(CHAIN_IM);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_phase_r <= '0;
      chain_index_r <= '0;
      chain_load_r  <= 1'b0;
    end else begin
      chain_load_r <= chain_read;
      if (post_start) begin
        chain_phase_r <= '0;
        chain_index_r <= '0;
      end else if (chain_run && (chain_steps || chain_phase_r != CHAIN_PHASE_W'(CHAIN_STEP - 1))) begin
        if (chain_phase_r == CHAIN_PHASE_W'(CHAIN_STEP - 1)) begin
          chain_phase_r <= '0;
          chain_index_r <= chain_index_r + 1'b1;
        end else begin
          chain_phase_r <= chain_phase_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (chain_read) chain_w_r <= w_r[chain_index_r[KIDX_W-1:0]];
  end

  // Program decode, one cycle ahead of the load. A chain read takes the column stores, so a pass
  // op that meets it waits a cycle and the end of the program moves by one.
  logic diag_issue;
  logic r_issue;
  logic r_want;
  logic r_scan;

  assign diag_issue = post_busy_r && !uplink && load_t == POST_T_W'(T_DIAG);
  assign r_scan = r_count_r < R_COUNT_W'(R_OPS);
  assign r_want = post_busy_r && load_t >= scan_t && r_count_r != R_COUNT_W'(2 * R_OPS);
  assign r_issue = r_want && !chain_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_count_r <= '0;
      gaps_r <= '0;
    end else if (post_start) begin
      r_count_r <= '0;
      gaps_r <= '0;
    end else begin
      if (r_issue) r_count_r <= r_count_r + 1'b1;
      if (r_want && chain_read) gaps_r <= gaps_r + 1'b1;
    end
  end

  // Operation and column read for the next cycle
  lane_op_e op_r;
  logic part_r;
  logic [KIDX_W-1:0] index_r;
  logic [KIDX_W-1:0] r_index;
  logic [KIDX_W-1:0] read_index;

  assign r_index = r_count_r[KIDX_W:1];
  assign read_index = chain_read ? chain_index_r[KIDX_W-1:0] : r_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r <= OP_NONE;
    end else if (r_issue) begin
      op_r <= r_scan ? OP_SCAN : OP_SCALE;
    end else if (diag_issue) begin
      op_r <= OP_DIAG;
    end else begin
      op_r <= OP_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    part_r  <= r_count_r[0];
    index_r <= r_index;
  end

  // Writeback line, from the load to the FMA result
  lane_op_e [WRITEBACK_LAT-1:0] writeback_op_r;
  logic [WRITEBACK_LAT-1:0] writeback_part_r;
  logic [WRITEBACK_LAT-1:0][KIDX_W-1:0] writeback_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writeback_op_r <= {WRITEBACK_LAT{OP_NONE}};
    end else begin
      writeback_op_r <= {writeback_op_r[WRITEBACK_LAT-2:0], op_r};
    end
  end

  always_ff @(posedge i_clk) begin
    writeback_part_r  <= {writeback_part_r[WRITEBACK_LAT-2:0], part_r};
    writeback_index_r <= {writeback_index_r[WRITEBACK_LAT-2:0], index_r};
  end

  // Column scales of the downlink, rsqrt of one lane per cycle
  logic sfu_issue;
  logic [KIDX_W-1:0] sfu_lane;
  logic [K_MAX-1:0][FP_W-1:0] lane_diag;
  logic sfu_valid_r;
  logic [FP_W-1:0] sfu_x_r;
  logic [KIDX_W-1:0] sfu_lane_r;
  logic sfu_out_valid;
  logic [FP_W-1:0] sfu_y;
  logic [KIDX_W-1:0] sfu_out_lane;

  assign sfu_issue = post_busy_r && !uplink && post_t_r >= POST_T_W'(T_SFU)
      && post_t_r < POST_T_W'(T_SFU + K_MAX);
  assign sfu_lane = KIDX_W'(post_t_r - POST_T_W'(T_SFU));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfu_valid_r <= 1'b0;
    end else begin
      sfu_valid_r <= sfu_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sfu_issue) begin
      sfu_x_r    <= lane_diag[sfu_lane];
      sfu_lane_r <= sfu_lane;
    end
  end

  lm_sfu #(
      .TAG_W(KIDX_W)
  ) u_sfu (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sfu_valid_r),
      .i_op   (SFU_RSQRT),
      .i_x    (sfu_x_r),
      .i_tag  (sfu_lane_r),
      .o_valid(sfu_out_valid),
      .o_y    (sfu_y),
      .o_tag  (sfu_out_lane)
  );

  // Lanes
  logic zero_block;
  logic [K_MAX-1:0] lane_live;
  logic [K_MAX-1:0] lane_nonzero;
  logic [K_MAX-1:0][EXP_W-1:0] lane_exp_max;
  logic [K_MAX-1:0][SAMPLE_W-1:0] lane_hi, lane_lo;
  logic [K_MAX-1:0][FP_W-1:0] lane_gdiag;
  logic [K_MAX-1:0][FP_W-1:0] lane_spread;

  assign zero_block = post_ctx_r.info.failed || post_ctx_r.info.poison;

  for (genvar n = 0; n < K_MAX; n++) begin : g_lane
    assign lane_live[n] = K_W'(n) < post_ctx_r.k && !post_ctx_r.info.dead_mask[n] && !zero_block;

    lm_wbuild_lane #(
        .LANE(n)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_col_wen     (col_wen[n]),
        .i_col_waddr   (col_waddr[n]),
        .i_col_wdata   (col_wdata[n]),
        .i_col_ren     (r_issue || diag_issue || chain_read),
        .i_col_rbank   (post_bank_r),
        .i_col_rindex  (read_index),
        .i_col_rdiag   (diag_issue),
        .i_op          (op_r),
        .i_part        (part_r),
        .i_dir         (post_ctx_r.dir),
        .i_live        (lane_live[n]),
        .i_s_odd       (post_ctx_r.info.s[0]),
        .i_writeback_op(writeback_op_r[WRITEBACK_LAT-1]),
        .i_post_start  (post_start),
        .i_sfu_wen     (sfu_out_valid && sfu_out_lane == KIDX_W'(n)),
        .i_sfu_y       (sfu_y),
        .i_chain_load  (chain_load_r),
        .i_chain_op    (chain_op),
        .i_chain_first (chain_first),
        .i_chain_im    (chain_im),
        .i_chain_w     (chain_w_r),
        .i_spread_op   (spread_op),
        .i_spread_wen  (spread_wen),
        .o_diag        (lane_diag[n]),
        .o_gdiag       (lane_gdiag[n]),
        .o_spread      (lane_spread[n]),
        .o_nonzero     (lane_nonzero[n]),
        .o_exp_max     (lane_exp_max[n]),
        .o_hi          (lane_hi[n]),
        .o_lo          (lane_lo[n])
    );
  end

  // Operand words: the real part of each step waits for its imaginary part, then the lo word
  // and the hi word are written in two cycles
  logic [CONV_LAT-1:0] conv_valid_r;
  logic [CONV_LAT-1:0] conv_part_r;
  logic [CONV_LAT-1:0][KIDX_W-1:0] conv_index_r;
  logic [K_MAX-1:0][SAMPLE_W-1:0] re_hi_r, re_lo_r;
  logic conv_out;
  logic conv_out_im;
  logic [KIDX_W-1:0] conv_out_index;
  cplx16_t [K_MAX-1:0] lo_word, hi_word;
  cplx16_t [K_MAX-1:0] hi_word_r;
  logic hi_pending_r;
  logic [KIDX_W-1:0] hi_index_r;
  logic operand_wen_r;
  logic [OPERAND_ADDR_W-1:0] operand_waddr_r;
  logic [OPERAND_W-1:0] operand_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conv_valid_r <= '0;
    end else begin
      conv_valid_r <= {conv_valid_r[CONV_LAT-2:0], writeback_op_r[WRITEBACK_LAT-1] == OP_SCALE};
    end
  end

  always_ff @(posedge i_clk) begin
    conv_part_r  <= {conv_part_r[CONV_LAT-2:0], writeback_part_r[WRITEBACK_LAT-1]};
    conv_index_r <= {conv_index_r[CONV_LAT-2:0], writeback_index_r[WRITEBACK_LAT-1]};
  end

  assign conv_out = conv_valid_r[CONV_LAT-1];
  assign conv_out_im = conv_part_r[CONV_LAT-1];
  assign conv_out_index = conv_index_r[CONV_LAT-1];

  always_comb begin
    for (int n = 0; n < K_MAX; n++) begin
      lo_word[n].re = re_lo_r[n];
      lo_word[n].im = lane_lo[n];
      hi_word[n].re = re_hi_r[n];
      hi_word[n].im = lane_hi[n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (conv_out && !conv_out_im) begin
      re_hi_r <= lane_hi;
      re_lo_r <= lane_lo;
    end
    if (conv_out && conv_out_im) begin
      hi_word_r  <= hi_word;
      hi_index_r <= conv_out_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hi_pending_r  <= 1'b0;
      operand_wen_r <= 1'b0;
    end else begin
      hi_pending_r  <= conv_out && conv_out_im;
      operand_wen_r <= (conv_out && conv_out_im) || hi_pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (conv_out && conv_out_im) begin
      operand_waddr_r <= {post_operand_r, 1'b0, conv_out_index};
      operand_wdata_r <= lo_word;
    end else if (hi_pending_r) begin
      operand_waddr_r <= {post_operand_r, 1'b1, hi_index_r};
      operand_wdata_r <= hi_word_r;
    end
  end

  assign o_operand_wen = operand_wen_r;
  assign o_operand_waddr = operand_waddr_r;
  assign o_operand_wdata = operand_wdata_r;

  // Hand-over to the build stage
  assign o_blk_valid = post_done;
  assign o_blk_ctx = post_ctx_r;
  assign o_blk_operand_bank = post_operand_r;
  assign o_blk_post.nonzero = lane_nonzero;
  assign o_blk_post.exp_max = lane_exp_max;
  assign o_blk_post.spread = lane_spread;
  assign o_blk_post.gdiag = lane_gdiag;

  // Assertions
  if (T_DIAG >= T_SCAN_DL || T_SFU + K_MAX - 1 + SFU_USE > T_SCAN_DL) begin : g_bad_schedule
    $error("lm_wbuild_post: downlink scan starts before its column scales");
  end

`ifndef SYNTHESIS
  a_chain_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_done && !uplink |-> !chain_steps && chain_phase_r > CHAIN_PHASE_W'(CHAIN_IM))
  else $error("lm_wbuild_post: downlink block left before its spread chain");

  a_chain_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_read |-> !diag_issue && !r_issue)
  else $error("lm_wbuild_post: chain read meets another column read");

  a_scan_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_done |-> r_count_r == R_COUNT_W'(2 * R_OPS))
  else $error("lm_wbuild_post: post program ended before its scans");

  a_scale_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sfu_out_valid |-> !(op_r == OP_SCAN || op_r == OP_SCALE))
  else $error("lm_wbuild_post: column scale written during a pass");

  a_block_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk_valid && !i_blk_ready |=> o_blk_valid && $stable(
      o_blk_ctx
  ) && $stable(
      o_blk_post
  ))
  else $error("lm_wbuild_post: block withdrawn or changed before the build stage took it");

  a_operand_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_free_valid |-> operand_busy_r[i_operand_free_bank])
  else $error("lm_wbuild_post: free of an operand bank not in use");
`endif

endmodule
