// Scaling, store words, sideband and record of lm_wbuild
//
// A block first collects its K factors from lm_wbuild_factor. Once the weight store is ready for
// it we walk the 32 word indices in order: a built word is read from the hold RAM and rounded to t
// again. An uplink word keeps t and its layer's 16-bit gain goes to the sideband, while a downlink
// word is multiplied by m_k and rounded into a store word by lm_wbuild_drain. Every other word
// passes the same pipeline as zeros. The sideband word closes the block and the record goes to
// the exit stage. A block whose job is cancelled before it commits to the store leaves without
// writing.
module lm_wbuild_scale
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [JOBS-1:0] i_job_cancel,

    // Block from the measurement stage
    input  logic    i_blk_valid,
    output logic    o_blk_ready,
    input  wb_blk_t i_blk,

    // Factors
    input  logic                     i_fac_valid,
    output logic                     o_fac_ready,
    input  logic                     i_fac_last,
    input  logic        [KIDX_W-1:0] i_fac_layer,
    input  logic        [      23:0] i_fac_mant,
    input  logic signed [FEXP_W-1:0] i_fac_exp,
    input  logic                     i_fac_weak,
    input  logic                     i_fac_dead,
    input  logic        [  FP_W-1:0] i_fac_value,

    // Hold RAM
    output logic                        o_hold_ren,
    output logic      [HOLD_ADDR_W-1:0] o_hold_raddr,
    input  logic                        i_hold_grant,
    input  cplx_acc_t [      LANES-1:0] i_hold_rdata,
    output logic                        o_hold_free_valid,
    output logic                        o_hold_free_slot,

    // Weight store
    output logic                  o_wr_valid,
    output logic [     JOB_W-1:0] o_wr_job,
    output logic [      TB_W-1:0] o_wr_t,
    output logic [      FB_W-1:0] o_wr_f,
    output logic [   WADDR_W-1:0] o_wr_index,
    output logic [ANT_DATA_W-1:0] o_wr_data,
    output logic                  o_wr_tb_last,
    input  logic                  i_wr_ready,

    // Block to the exit stage
    output logic                       o_exit_valid,
    input  logic                       i_exit_ready,
    output blk_info_t                  o_exit_info,
    output logic                       o_exit_record,
    output logic                       o_exit_weak,
    output logic                       o_exit_dead,
    output logic      [AXI_ADDR_W-1:0] o_exit_addr,
    output logic      [  RECORD_W-1:0] o_exit_data
);

  localparam int FEED_LAT = 4;
  localparam int FLIGHT_W = $clog2(WORDS_PER_BLOCK + 16);
  localparam int EXP_OFFSET = 23;
  localparam logic [WORD_W-1:0] LAST_WORD = '1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_START,
    S_FACTOR,
    S_PREP,
    S_COMMIT,
    S_WORDS,
    S_FLUSH,
    S_SIDEBAND,
    S_CLOSE,
    S_EXIT
  } state_e;

  state_e state_r;
  wb_blk_t blk_r;
  wb_ctx_t ctx;
  logic uplink;
  logic two_halves;
  logic zero_block;

  assign o_blk_ready = state_r == S_IDLE;
  assign ctx = blk_r.ctx;
  assign uplink = ctx.dir == DIR_UL;
  assign two_halves = ctx.m > M_W'(LANES);
  assign zero_block = ctx.info.failed || ctx.info.poison;

  always_ff @(posedge i_clk) begin
    if (i_blk_valid && o_blk_ready) begin
      blk_r <= i_blk;
    end
  end

  // Factors of the block; layers without one stay zero
  logic [K_MAX-1:0][FMANT_W-1:0] mant_r;
  logic [K_MAX-1:0][FEXP_W-1:0] exp_r;
  logic [K_MAX-1:0] weak_r;
  logic [K_MAX-1:0] dead_r;
  logic [K_MAX-1:0][FP_W-1:0] value_r;
  logic fac_take;

  assign o_fac_ready = state_r == S_FACTOR;
  assign fac_take = i_fac_valid && o_fac_ready;

  always_ff @(posedge i_clk) begin
    if (state_r == S_START) begin
      mant_r  <= '0;
      exp_r   <= '0;
      weak_r  <= '0;
      dead_r  <= '0;
      value_r <= '0;
    end else if (fac_take) begin
      mant_r[i_fac_layer]  <= i_fac_mant;
      exp_r[i_fac_layer]   <= i_fac_exp;
      weak_r[i_fac_layer]  <= i_fac_weak;
      dead_r[i_fac_layer]  <= i_fac_dead;
      value_r[i_fac_layer] <= i_fac_value;
    end
  end

  // A downlink layer with zero column power is dead rather than weak
  logic [K_MAX-1:0] weak_mask;
  logic [K_MAX-1:0] unpowered_mask;

  assign weak_mask = weak_r;
  assign unpowered_mask = dead_r;

  // Exponents: Xmax over the layers with a factor, each layer's realignment to it, base_exp.
  // A select of a packed array is unsigned even when the array is declared signed, so we read
  // every exponent through $signed. Compared unsigned, an exponent of 0 (a factor of exactly 1.0)
  // loses to any negative one.
  logic signed [FEXP_W-1:0] exp_top;
  logic [K_MAX-1:0][ALIGN_W-1:0] align_r;
  logic [K_MAX-1:0][EXP_W-1:0] base_exp_r;
  logic [K_MAX-1:0][GAIN_W-1:0] gain_r;
  logic [K_MAX-1:0] keep_r;

  always_comb begin
    logic any;
    any = 1'b0;
    exp_top = '0;
    for (int k = 0; k < K_MAX; k++) begin
      if (mant_r[k] != '0 && (!any || $signed(exp_r[k]) > exp_top)) begin
        exp_top = $signed(exp_r[k]);
        any = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_PREP) begin
      for (int k = 0; k < K_MAX; k++) begin
        logic signed [FEXP_W-1:0] gap;
        gap = exp_top - $signed(exp_r[k]);
        align_r[k] <= mant_r[k] == '0 || uplink ? '0
            : gap > FEXP_W'(ALIGN_MAX) ? ALIGN_W'(ALIGN_MAX) : ALIGN_W'(gap);
        if (uplink) begin
          base_exp_r[k] <= gain_base_exp(mant_r[k][FMANT_W-1-:HEAD_W], $signed(exp_r[k]));
        end else begin
          base_exp_r[k] <= k == 0 ? EXP_W'(FEXP_W'(EXP_OFFSET) - exp_top) : '0;
        end
        gain_r[k] <= uplink ? gain_of(mant_r[k][FMANT_W-1-:HEAD_W]) : '0;
        keep_r[k] <= mant_r[k] != '0;
      end
    end
  end

  // Cancel up to the commit. A block that the build skipped for a cancel carries no flag of its
  // own, so we infer it.
  logic cancel_now;
  logic cancelled_r;
  logic word_issue;
  logic word_read;
  logic [WORD_W-1:0] word_r;
  logic [FLIGHT_W-1:0] flight_r;
  logic wr_free;
  logic sideband_sent;

  assign cancel_now = ctx.cancel || i_job_cancel[ctx.info.job] || !blk_r.built && !zero_block;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      cancelled_r <= 1'b0;
      word_r <= '0;
    end else begin
      unique case (state_r)
        S_IDLE: begin
          if (i_blk_valid) state_r <= S_START;
        end
        S_START: begin
          cancelled_r <= 1'b0;
          word_r <= '0;
          state_r <= blk_r.built ? S_FACTOR : S_PREP;
        end
        S_FACTOR: begin
          if (fac_take && i_fac_last) state_r <= S_PREP;
        end
        S_PREP: begin
          state_r <= S_COMMIT;
        end
        S_COMMIT: begin
          if (cancel_now) begin
            cancelled_r <= 1'b1;
            state_r <= S_EXIT;
          end else if (i_wr_ready) begin
            state_r <= S_WORDS;
          end
        end
        S_WORDS: begin
          if (word_issue) begin
            word_r <= word_r + 1'b1;
            if (word_r == LAST_WORD) state_r <= S_FLUSH;
          end
        end
        S_FLUSH: begin
          if (flight_r == '0) state_r <= S_SIDEBAND;
        end
        S_SIDEBAND: begin
          if (wr_free) state_r <= S_CLOSE;
        end
        S_CLOSE: begin
          if (sideband_sent) state_r <= S_EXIT;
        end
        S_EXIT: begin
          if (i_exit_ready) state_r <= S_IDLE;
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Words that come from the hold RAM; the rest go down the pipeline as zeros
  always_comb begin
    if (!blk_r.built) begin
      word_read = 1'b0;
    end else if (uplink) begin
      word_read = K_W'(word_r[WORD_W-1:1]) < ctx.k && (!word_r[0] || two_halves);
    end else begin
      word_read = !word_r[WORD_W-1] || two_halves;
    end
  end

  assign o_hold_ren = state_r == S_WORDS && word_read;
  assign o_hold_raddr = {blk_r.hold_slot, word_r};
  assign word_issue = state_r == S_WORDS && (!word_read || i_hold_grant);

  assign o_hold_free_valid = blk_r.built && (state_r == S_WORDS && word_issue
      && word_r == LAST_WORD || state_r == S_COMMIT && cancel_now);
  assign o_hold_free_slot = blk_r.hold_slot;

  // Feed line: RAM read, rounding to t (two stages), product. An uplink row passes the product at
  // unit scale, or as zeros for a layer without a factor.
  logic [FEED_LAT-1:0] feed_valid_r;
  logic [FEED_LAT-1:0][WORD_W-1:0] feed_word_r;
  logic read_1_r;
  cplx_acc_t [LANES-1:0] held;
  cplx16_t [LANES-1:0] row_t;
  cplx_acc_t [LANES-1:0] product_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_valid_r <= '0;
    end else begin
      feed_valid_r <= {feed_valid_r[FEED_LAT-2:0], word_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    feed_word_r <= {feed_word_r[FEED_LAT-2:0], word_r};
    read_1_r <= word_read;
  end

  assign held = read_1_r ? i_hold_rdata : '0;

  lm_wbuild_row u_row (
      .i_clk  (i_clk),
      .i_dir  (ctx.dir),
      .i_layer(feed_word_r[0][WORD_W-1:1]),
      .i_z    (blk_r.z),
      .i_data (held),
      .o_data (row_t)
  );

  function automatic logic [ACC_W-1:0] scale(input logic signed [SAMPLE_W-1:0] t,
                                             input logic [FMANT_W-1:0] m);
    return ACC_W'(t * $signed({1'b0, m}));
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      logic [FMANT_W-1:0] m;
      m = uplink ? FMANT_W'(keep_r[feed_word_r[2][WORD_W-1:1]]) : mant_r[n%K_MAX];
      product_r[n].re <= scale(row_t[n].re, m);
      product_r[n].im <= scale(row_t[n].im, m);
    end
  end

  // Store word rounding
  logic round_valid;
  logic [WORD_W-1:0] round_word;
  logic [SHIFT_W-1:0] round_shift_low, round_shift_high;
  cplx16_t [LANES-1:0] round_data;

  lm_wbuild_drain u_drain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (feed_valid_r[FEED_LAT-1]),
      .i_dir       (ctx.dir),
      .i_word      (feed_word_r[FEED_LAT-1]),
      .i_keep      ('1),
      .i_align     (align_r),
      .i_data      (product_r),
      .o_valid     (round_valid),
      .o_word      (round_word),
      .o_shift_low (round_shift_low),
      .o_shift_high(round_shift_high),
      .o_data      (round_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + FLIGHT_W'(word_issue) - FLIGHT_W'(round_valid);
    end
  end

  // Antenna shifts for the sideband; uplink words keep shift 0
  logic [M_MAX-1:0][SHIFT_W-1:0] shift_r;

  always_ff @(posedge i_clk) begin
    if (state_r == S_START) begin
      shift_r <= '0;
    end else if (round_valid && !uplink) begin
      shift_r[{round_word, 1'b0}] <= round_shift_low;
      shift_r[{round_word, 1'b1}] <= round_shift_high;
    end
  end

  // Sideband word
  sideband_t sideband;

  always_comb begin
    sideband.reserved = '0;
    sideband.s = ctx.info.poison ? '0 : ctx.info.s;
    sideband.poison = ctx.info.poison;
    sideband.failed = ctx.info.failed && !ctx.info.poison;
    sideband.retries = ctx.info.poison ? '0 : ctx.info.retries;
    sideband.weak_mask = weak_mask;
    sideband.dead_mask = ctx.info.poison ? '0 : ctx.info.dead_mask | unpowered_mask;
    sideband.shift = shift_r;
    sideband.base_exp = base_exp_r;
    sideband.gain = gain_r;
  end

  // Store writes through one output register; a word out of the pipeline must be taken at once
  logic wr_valid_r;
  logic [WADDR_W-1:0] wr_index_r;
  logic [ANT_DATA_W-1:0] wr_data_r;
  logic wr_tb_last_r;
  logic wr_take;
  logic sideband_load;

  assign wr_take = wr_valid_r && i_wr_ready;
  assign wr_free = !wr_valid_r || wr_take;
  assign sideband_load = state_r == S_SIDEBAND && wr_free;
  assign sideband_sent = wr_take && wr_index_r == WADDR_W'(SIDEBAND_WORD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      if (round_valid || sideband_load) begin
        wr_valid_r <= 1'b1;
      end else if (wr_take) begin
        wr_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (round_valid) begin
      wr_index_r <= WADDR_W'(round_word);
      wr_data_r <= round_data;
      wr_tb_last_r <= 1'b0;
    end else if (sideband_load) begin
      wr_index_r <= WADDR_W'(SIDEBAND_WORD);
      wr_data_r <= sideband;
      wr_tb_last_r <= ctx.info.last_in_tb;
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_job = ctx.info.job;
  assign o_wr_t = ctx.info.t;
  assign o_wr_f = ctx.info.f;
  assign o_wr_index = wr_index_r;
  assign o_wr_data = wr_data_r;
  assign o_wr_tb_last = wr_tb_last_r;

  // Record: 128 bytes at rec_base + 128 (t nfb + f)
  record_t record;
  logic [15:0] record_block;

  assign record_block = 16'(ctx.info.t) * 16'(ctx.nfb) + 16'(ctx.info.f);

  always_comb begin
    record = '0;
    if (!ctx.info.poison) begin
      record.value = value_r;
      record.dead_mask = ctx.info.dead_mask | unpowered_mask;
      record.weak_mask = weak_mask;
      record.retries = 8'(ctx.info.retries);
      record.failed = ctx.info.failed;
      record.downlink = ctx.dir == DIR_DL;
      record.s = 8'(ctx.info.s);
    end
    record.dma_error = ctx.info.poison;
    record.jobnum = ctx.jobnum;
    record.t = 16'(ctx.info.t);
    record.f = 16'(ctx.info.f);
  end

  assign o_exit_valid  = state_r == S_EXIT;
  assign o_exit_info   = ctx.info;
  assign o_exit_record = !cancelled_r;
  assign o_exit_weak   = !cancelled_r && weak_mask != '0;
  assign o_exit_dead   = !cancelled_r && unpowered_mask != '0;
  assign o_exit_addr   = ctx.rec_base + (AXI_ADDR_W'(record_block) << 7);
  assign o_exit_data   = record;

  logic unused_blk;
  assign unused_blk = ^{
    ctx.alg, ctx.noise_var, ctx.reg_term, ctx.k, blk_r.live, blk_r.exp_max, blk_r.faint, blk_r.spread,
    blk_r.gdiag
  };

  // Assertions
`ifndef SYNTHESIS
  logic wr_scaled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_scaled_r <= 1'b0;
    end else begin
      wr_scaled_r <= round_valid;
    end
  end

  a_scaled_word_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r && wr_scaled_r |-> i_wr_ready)
  else $error("lm_wbuild_scale: weight store refused a scaled word");

  a_write_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_valid |-> wr_free)
  else $error("lm_wbuild_scale: scaled word overwrote a pending write");

  a_factor_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fac_take |-> i_fac_last == (K_W'(i_fac_layer) == ctx.k - 1'b1))
  else $error("lm_wbuild_scale: last factor is not layer K - 1");

  a_factor_of_excluded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fac_take && (i_fac_weak || i_fac_dead || !blk_r.live[i_fac_layer]) |-> i_fac_mant == '0)
  else $error("lm_wbuild_scale: factor for an excluded layer");

  a_weak_only_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fac_take && (i_fac_weak || i_fac_dead) |-> blk_r.live[i_fac_layer])
  else $error("lm_wbuild_scale: weak or dead bit for a layer that is not live");

  a_dead_downlink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fac_take && i_fac_dead |-> !uplink && !i_fac_weak)
  else $error("lm_wbuild_scale: measured dead layer on the uplink or also weak");

  a_uplink_unit_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      round_valid && uplink |-> round_shift_low == '0 && round_shift_high == '0)
  else $error("lm_wbuild_scale: uplink word was shifted");

  // An uplink layer with a factor has a gain of 2^15 or more, every other layer a zero gain
  logic gain_out_of_range;

  always_comb begin
    gain_out_of_range = 1'b0;
    for (int k = 0; k < K_MAX; k++) begin
      if (uplink && keep_r[k] ? !gain_r[k][GAIN_W-1] : gain_r[k] != '0) begin
        gain_out_of_range = 1'b1;
      end
    end
  end

  a_gain_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_COMMIT |-> !gain_out_of_range)
  else $error("lm_wbuild_scale: gain out of range for its layer");

  a_cancel_leaves_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_COMMIT && cancel_now |-> !wr_valid_r && flight_r == '0)
  else $error("lm_wbuild_scale: cancelled block left with work in flight");
`endif

endmodule
