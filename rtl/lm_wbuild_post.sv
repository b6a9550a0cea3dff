// Post-processing of G^-1 for lm_wbuild
//
// A block passes three stages here, each holding one block: input (lm_wbuild_input writes the
// 136 beats into the lanes' column stores), chain (q, the sum of squares of each column, one FMA
// step per frame in slot 0) and post (a fixed program in the other frame slots: loading, gains or
// column scales through the shared SFU, then two passes over the scaled row or column, the first
// for its largest exponent and the second for the hi and lo operand words). Sixteen lanes run the
// same operation each cycle, lane k working on output layer k.
module lm_wbuild_post
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input job_cfg_t             i_job_cfg   [JOBS],
    input job_load_t            i_job_load  [JOBS],
    input job_addr_t            i_job_addr  [JOBS],
    input logic      [JOBS-1:0] i_job_cancel,

    // G^-1 from lm_chol
    input  logic      i_inv_valid,
    output logic      o_inv_ready,
    input  logic      i_inv_first,
    input  logic      i_inv_last,
    input  blk_info_t i_inv_info,
    input  cplx_fp_t  i_inv_data,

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

  localparam int SFU_TAG_W = 2 + KIDX_W;
  localparam int R_COUNT_W = $clog2(2 * R_OPS + 1);
  localparam int CHAIN_COUNT_W = $clog2(CHAIN_OPS + 1);
  localparam logic [FRAME_W-1:0] LAST_PHASE = FRAME_W'(FRAME - 1);

  // Frame phase
  logic [FRAME_W-1:0] phase_r;
  logic decode_chain_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r == LAST_PHASE ? '0 : phase_r + 1'b1;
    end
  end

  // Decisions made in the last slot of a frame load in slot 0 of the next one
  assign decode_chain_slot = phase_r == LAST_PHASE;

  // Input stage
  logic [K_MAX-1:0] col_wen;
  logic [K_MAX-1:0][COL_ADDR_W-1:0] col_waddr;
  cplx_fp_t [K_MAX-1:0] col_wdata;
  logic in_full;
  wb_ctx_t in_ctx;
  logic [COL_BANK_W-1:0] in_bank;
  logic in_to_chain;
  logic chain_busy_r;
  logic post_busy_r;
  logic [COL_BANK_W-1:0] post_bank_r;
  logic post_to_build;

  assign in_to_chain = in_full && !chain_busy_r;

  lm_wbuild_input u_input (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_cfg        (i_job_cfg),
      .i_job_load       (i_job_load),
      .i_job_addr       (i_job_addr),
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
      .i_blk_take       (in_to_chain),
      .o_blk_ctx        (in_ctx),
      .o_blk_bank       (in_bank),
      .i_bank_free_valid(post_to_build),
      .i_bank_free      (post_bank_r)
  );

  // Chain stage
  wb_ctx_t chain_ctx_r;
  logic [COL_BANK_W-1:0] chain_bank_r;
  logic [CHAIN_COUNT_W-1:0] chain_count_r;
  logic chain_done_r;
  logic chain_issue;
  logic chain_last_writeback;
  logic chain_to_post;
  logic [OPERAND_BANKS-1:0] operand_busy_r;
  logic post_operand_next_r;

  assign chain_issue = chain_busy_r && decode_chain_slot
      && chain_count_r != CHAIN_COUNT_W'(CHAIN_OPS);
  assign chain_to_post = chain_done_r && !post_busy_r && !operand_busy_r[post_operand_next_r]
      && decode_chain_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_busy_r  <= 1'b0;
      chain_done_r  <= 1'b0;
      chain_count_r <= '0;
    end else begin
      if (in_to_chain) begin
        chain_busy_r  <= 1'b1;
        chain_count_r <= '0;
      end else if (chain_to_post) begin
        chain_busy_r <= 1'b0;
        chain_done_r <= 1'b0;
      end else begin
        if (chain_issue) begin
          chain_count_r <= chain_count_r + 1'b1;
        end
        if (chain_last_writeback) begin
          chain_done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_to_chain) begin
      chain_ctx_r  <= in_ctx;
      chain_bank_r <= in_bank;
    end
  end

  // Loading and noise in the normalized scale, converted while the chain runs
  logic [31:0] loading_raw;
  logic [FP_W-1:0] chain_lamb, chain_sig;

  always_comb begin
    unique case (chain_ctx_r.alg)
      ALG_MMSE: loading_raw = chain_ctx_r.noise_var;
      ALG_RZF:  loading_raw = chain_ctx_r.reg_term;
      default:  loading_raw = '0;
    endcase
  end

  lm_wbuild_cvt u_cvt_loading (
      .i_clk  (i_clk),
      .i_value(loading_raw),
      .i_shift(chain_ctx_r.info.s),
      .o_fp   (chain_lamb)
  );

  lm_wbuild_cvt u_cvt_noise (
      .i_clk  (i_clk),
      .i_value(chain_ctx_r.noise_var),
      .i_shift(chain_ctx_r.info.s),
      .o_fp   (chain_sig)
  );

  // Post stage
  wb_ctx_t post_ctx_r;
  logic [POST_T_W-1:0] post_t_r;
  logic [POST_T_W-1:0] load_t;
  logic [R_COUNT_W-1:0] r_count_r;
  logic post_operand_r;
  logic [FP_W-1:0] lamb_r, sig_r, lam_r, dn_r;
  logic post_start;
  logic post_done;
  logic weak_latch;

  assign post_start = chain_to_post;
  assign post_done = post_busy_r && post_t_r >= POST_T_W'(T_POST_END);
  assign post_to_build = post_done && i_blk_ready;
  assign load_t = post_t_r + 1'b1;
  assign weak_latch = post_busy_r && post_t_r == POST_T_W'(T_WEAK);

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

  always_ff @(posedge i_clk) begin
    if (post_start) begin
      post_ctx_r <= chain_ctx_r;
      post_bank_r <= chain_bank_r;
      post_operand_r <= post_operand_next_r;
      lamb_r <= chain_lamb;
      sig_r <= chain_sig;
    end
  end

  // Program decode, one cycle ahead of the load
  lane_op_e fixed_op;
  logic post_slot;
  logic r_issue;
  logic r_scan;
  logic uplink;

  assign uplink = post_ctx_r.dir == DIR_UL;
  assign post_slot = post_busy_r && !decode_chain_slot;

  always_comb begin
    fixed_op = OP_NONE;
    if (post_busy_r) begin
      if (load_t == POST_T_W'(T_LAM)) fixed_op = OP_LAM;
      if (load_t == POST_T_W'(T_MU)) fixed_op = OP_MU;
      if (load_t == POST_T_W'(T_P)) fixed_op = OP_P;
      if (load_t == POST_T_W'(T_DN)) fixed_op = OP_DN;
      if (uplink) begin
        if (load_t == POST_T_W'(T_M2)) fixed_op = OP_M2;
        if (load_t == POST_T_W'(T_MM)) fixed_op = OP_MM;
        if (load_t == POST_T_W'(T_DEN)) fixed_op = OP_DEN;
        if (load_t == POST_T_W'(T_SINR)) fixed_op = OP_SINR;
      end else begin
        if (load_t == POST_T_W'(T_PP)) fixed_op = OP_PP;
      end
    end
  end

  assign r_scan = r_count_r < R_COUNT_W'(R_OPS);
  assign r_issue = post_slot && fixed_op == OP_NONE
      && (r_scan ? load_t >= POST_T_W'(T_SCAN)
                 : load_t >= POST_T_W'(T_SCALE) && r_count_r < R_COUNT_W'(2 * R_OPS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_count_r <= '0;
    end else if (post_start) begin
      r_count_r <= '0;
    end else if (r_issue) begin
      r_count_r <= r_count_r + 1'b1;
    end
  end

  // Operation and column read for the next cycle
  lane_op_e op_r;
  logic part_r;
  logic chain_first_r;
  logic chain_last_r;
  logic [KIDX_W-1:0] index_r;
  logic col_ren;
  logic [COL_BANK_W-1:0] col_rbank;
  logic [KIDX_W-1:0] col_rindex;
  logic col_rdiag;
  logic [KIDX_W-1:0] r_index;

  assign r_index = r_count_r[KIDX_W:1];

  always_comb begin
    col_ren = 1'b0;
    col_rbank = post_bank_r;
    col_rindex = r_index;
    col_rdiag = 1'b0;
    if (chain_issue) begin
      col_ren = 1'b1;
      col_rbank = chain_bank_r;
      col_rindex = chain_count_r[KIDX_W:1];
    end else if (r_issue) begin
      col_ren = 1'b1;
    end else if (fixed_op == OP_MU) begin
      col_ren   = 1'b1;
      col_rdiag = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r <= OP_NONE;
    end else if (chain_issue) begin
      op_r <= OP_CHAIN;
    end else if (r_issue) begin
      op_r <= r_scan ? OP_SCAN : OP_SCALE;
    end else begin
      op_r <= fixed_op;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chain_issue) begin
      part_r <= chain_count_r[0];
      chain_first_r <= chain_count_r == '0;
      chain_last_r <= chain_count_r == CHAIN_COUNT_W'(CHAIN_OPS - 1);
      index_r <= chain_count_r[KIDX_W:1];
    end else begin
      part_r <= r_count_r[0];
      chain_first_r <= 1'b0;
      chain_last_r <= 1'b0;
      index_r <= r_index;
    end
  end

  // Writeback line, FRAME cycles from the load to the FMA result
  lane_op_e [FRAME-1:0] writeback_op_r;
  logic [FRAME-1:0] writeback_last_r;
  logic [FRAME-1:0] writeback_part_r;
  logic [FRAME-1:0][KIDX_W-1:0] writeback_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writeback_op_r <= {FRAME{OP_NONE}};
    end else begin
      writeback_op_r <= {writeback_op_r[FRAME-2:0], op_r};
    end
  end

  always_ff @(posedge i_clk) begin
    writeback_last_r  <= {writeback_last_r[FRAME-2:0], chain_last_r};
    writeback_part_r  <= {writeback_part_r[FRAME-2:0], part_r};
    writeback_index_r <= {writeback_index_r[FRAME-2:0], index_r};
  end

  assign chain_last_writeback = writeback_op_r[FRAME-1] == OP_CHAIN && writeback_last_r[FRAME-1];

  // Special function unit, one lane per cycle
  logic sfu_issue;
  logic [KIDX_W-1:0] sfu_lane;
  sfu_op_e sfu_op;
  sfu_dst_e sfu_dst;
  logic [K_MAX-1:0][FP_W-1:0] lane_mu, lane_pp, lane_den, lane_value;
  logic [FP_W-1:0] sfu_x;
  logic sfu_valid_r;
  sfu_op_e sfu_op_r;
  logic [FP_W-1:0] sfu_x_r;
  logic [SFU_TAG_W-1:0] sfu_tag_r;
  logic sfu_out_valid;
  logic [FP_W-1:0] sfu_y;
  logic [SFU_TAG_W-1:0] sfu_out_tag;

  always_comb begin
    sfu_issue = 1'b0;
    sfu_lane = '0;
    sfu_op = SFU_RECIP;
    sfu_dst = SFU_DST_SCALE;
    sfu_x = lane_mu[0];
    if (post_busy_r) begin
      if (uplink && post_t_r >= POST_T_W'(T_SFU_UL1)
          && post_t_r < POST_T_W'(T_SFU_UL1 + K_MAX)) begin
        sfu_issue = 1'b1;
        sfu_lane = KIDX_W'(post_t_r - POST_T_W'(T_SFU_UL1));
        sfu_x = lane_mu[sfu_lane];
      end
      if (uplink && post_t_r >= POST_T_W'(T_SFU_UL2)
          && post_t_r < POST_T_W'(T_SFU_UL2 + K_MAX)) begin
        sfu_issue = 1'b1;
        sfu_lane = KIDX_W'(post_t_r - POST_T_W'(T_SFU_UL2));
        sfu_dst = SFU_DST_RDEN;
        sfu_x = lane_den[sfu_lane];
      end
      if (!uplink && post_t_r >= POST_T_W'(T_SFU_DL)
          && post_t_r < POST_T_W'(T_SFU_DL + K_MAX)) begin
        sfu_issue = 1'b1;
        sfu_lane = KIDX_W'(post_t_r - POST_T_W'(T_SFU_DL));
        sfu_op = SFU_RSQRT;
        sfu_x = lane_pp[sfu_lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfu_valid_r <= 1'b0;
    end else begin
      sfu_valid_r <= sfu_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sfu_issue) begin
      sfu_op_r  <= sfu_op;
      sfu_x_r   <= sfu_x;
      sfu_tag_r <= {sfu_dst, sfu_lane};
    end
  end

  lm_sfu #(
      .TAG_W(SFU_TAG_W)
  ) u_sfu (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sfu_valid_r),
      .i_op   (sfu_op_r),
      .i_x    (sfu_x_r),
      .i_tag  (sfu_tag_r),
      .o_valid(sfu_out_valid),
      .o_y    (sfu_y),
      .o_tag  (sfu_out_tag)
  );

  // Loading and noise terms of the attempt that succeeded
  logic [K_MAX-1:0][FP_W-1:0] lane_result;
  logic [FP_W-1:0] delta;

  always_comb begin
    unique case (post_ctx_r.info.retries)
      2'd1: delta = RETRY1_LOADING;
      2'd2: delta = RETRY2_LOADING;
      default: delta = FP_NEG_ZERO;
    endcase
  end

  logic unused_lane_result;
  assign unused_lane_result = ^lane_result[K_MAX-1:1];

  always_ff @(posedge i_clk) begin
    if (writeback_op_r[FRAME-1] == OP_LAM) begin
      lam_r <= lane_result[0];
    end
    if (writeback_op_r[FRAME-1] == OP_DN) begin
      dn_r <= lane_result[0];
    end
  end

  // Lanes
  logic zero_block;
  logic [K_MAX-1:0] lane_live;
  logic [K_MAX-1:0] lane_weak;
  logic [K_MAX-1:0] lane_nonzero;
  logic [K_MAX-1:0][EXP_W-1:0] lane_exp_max;
  logic [K_MAX-1:0][SAMPLE_W-1:0] lane_hi, lane_lo;

  assign zero_block = post_ctx_r.info.failed || post_ctx_r.info.poison;

  for (genvar n = 0; n < K_MAX; n++) begin : g_lane
    assign lane_live[n] = K_W'(n) < post_ctx_r.k && !post_ctx_r.info.dead_mask[n] && !zero_block;

    lm_wbuild_lane #(
        .LANE(n)
    ) u_lane (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_col_wen             (col_wen[n]),
        .i_col_waddr           (col_waddr[n]),
        .i_col_wdata           (col_wdata[n]),
        .i_col_ren             (col_ren),
        .i_col_rbank           (col_rbank),
        .i_col_rindex          (col_rindex),
        .i_col_rdiag           (col_rdiag),
        .i_op                  (op_r),
        .i_part                (part_r),
        .i_chain_first         (chain_first_r),
        .i_dir                 (post_ctx_r.dir),
        .i_live                (lane_live[n]),
        .i_s_odd               (post_ctx_r.info.s[0]),
        .i_lamb                (lamb_r),
        .i_sig                 (sig_r),
        .i_delta               (delta),
        .i_lam                 (lam_r),
        .i_dn                  (dn_r),
        .i_writeback_op        (writeback_op_r[FRAME-1]),
        .i_writeback_chain_last(writeback_last_r[FRAME-1]),
        .i_post_start          (post_start),
        .i_weak_latch          (weak_latch),
        .i_sfu_wen             (sfu_out_valid && sfu_out_tag[KIDX_W-1:0] == KIDX_W'(n)),
        .i_sfu_dst             (sfu_dst_e'(sfu_out_tag[SFU_TAG_W-1-:2])),
        .i_sfu_y               (sfu_y),
        .o_mu                  (lane_mu[n]),
        .o_pp                  (lane_pp[n]),
        .o_den                 (lane_den[n]),
        .o_result              (lane_result[n]),
        .o_value               (lane_value[n]),
        .o_weak                (lane_weak[n]),
        .o_nonzero             (lane_nonzero[n]),
        .o_exp_max             (lane_exp_max[n]),
        .o_hi                  (lane_hi[n]),
        .o_lo                  (lane_lo[n])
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
      conv_valid_r <= {conv_valid_r[CONV_LAT-2:0], writeback_op_r[FRAME-1] == OP_SCALE};
    end
  end

  always_ff @(posedge i_clk) begin
    conv_part_r  <= {conv_part_r[CONV_LAT-2:0], writeback_part_r[FRAME-1]};
    conv_index_r <= {conv_index_r[CONV_LAT-2:0], writeback_index_r[FRAME-1]};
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
  assign o_blk_post.value = lane_value;
  assign o_blk_post.weak_mask = lane_weak;
  assign o_blk_post.nonzero = lane_nonzero;
  assign o_blk_post.exp_max = lane_exp_max;

  // Assertions
  if (T_LAM % FRAME == 0 || T_MU % FRAME == 0 || T_P % FRAME == 0 || T_DN % FRAME == 0
      || T_M2 % FRAME == 0 || T_MM % FRAME == 0 || T_PP % FRAME == 0 || T_DEN % FRAME == 0
      || T_SINR % FRAME == 0) begin : g_bad_schedule
    $error("lm_wbuild_post: a fixed operation falls in the chain slot");
  end

`ifndef SYNTHESIS
  a_fixed_and_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fixed_op != OP_NONE && post_slot && r_count_r != '0 && r_count_r != R_COUNT_W'(2 * R_OPS)
        && (r_scan ? load_t >= POST_T_W'(T_SCAN) : load_t >= POST_T_W'(T_SCALE))))
  else $error("lm_wbuild_post: fixed operation inside a scan pass");

  a_scan_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      post_done |-> r_count_r == R_COUNT_W'(2 * R_OPS))
  else $error("lm_wbuild_post: post program ended before its scans");

  a_chain_clear_of_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_last_writeback |-> !(post_busy_r && post_t_r <= POST_T_W'(T_P)))
  else $error("lm_wbuild_post: chain result overwrote q in use");

  a_operand_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_free_valid |-> operand_busy_r[i_operand_free_bank])
  else $error("lm_wbuild_post: free of an operand bank not in use");
`endif

endmodule
