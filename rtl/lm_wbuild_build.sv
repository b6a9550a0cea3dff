// Build, drain and store writes of one block for lm_wbuild
//
// For each antenna half we prefetch the first steps' operands, ask lm_seq for the array, drive
// the low and the high pass from the cycle after the grant, let the accumulators settle and drain
// the 16 words through the rounding pipeline into the weight store. Words that are not built are
// written as zeros, then the sideband word closes the block and the record goes to the exit
// stage. Failed and poisoned blocks skip the array. A block whose job is cancelled before its
// first word goes to the store leaves without writing, because lm_seq never opens the bank it
// would wait for.
module lm_wbuild_build
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [JOBS-1:0] i_job_cancel,

    // Block from post-processing
    input  logic     i_blk_valid,
    output logic     o_blk_ready,
    input  wb_ctx_t  i_blk_ctx,
    input  wb_post_t i_blk_post,
    input  logic     i_blk_operand_bank,

    // Operand store
    output logic                      o_operand_ren,
    output logic [OPERAND_ADDR_W-1:0] o_operand_raddr,
    input  logic [     OPERAND_W-1:0] i_operand_rdata,
    output logic                      o_operand_free_valid,
    output logic                      o_operand_free_bank,

    // Array
    output logic                      o_bld_req,
    output logic      [BLD_LEN_W-1:0] o_bld_len,
    input  logic                      i_bld_grant,
    output logic                      o_bld_valid,
    output logic                      o_bld_first,
    output logic                      o_bld_high,
    output logic                      o_bld_conj,
    output cplx16_t   [    K_MAX-1:0] o_bld_row,
    output cplx16_t   [    LANES-1:0] o_bld_col,
    output logic                      o_drain_valid,
    output logic                      o_drain_mode,
    output logic      [   KIDX_W-1:0] o_drain_index,
    input  logic                      i_drain_valid,
    input  cplx_acc_t [    LANES-1:0] i_drain_data,

    // H store
    output logic                  o_hrd_valid,
    output logic [   HSLOT_W-1:0] o_hrd_slot,
    output logic [    KIDX_W-1:0] o_hrd_layer,
    output logic                  o_hrd_half,
    input  logic [ANT_DATA_W-1:0] i_hrd_data,

    // Weight store
    output logic                  o_wr_valid,
    output logic [     JOB_W-1:0] o_wr_job,
    output logic [      TB_W-1:0] o_wr_t,
    output logic [      FB_W-1:0] o_wr_f,
    output logic [   WADDR_W-1:0] o_wr_index,
    output logic [ANT_DATA_W-1:0] o_wr_data,
    output logic                  o_wr_tb_last,
    input  logic                  i_wr_ready,

    // H slot release
    output logic               o_slot_free_valid,
    output logic [HSLOT_W-1:0] o_slot_free,

    // Block to the exit stage
    output logic                       o_exit_valid,
    input  logic                       i_exit_ready,
    output blk_info_t                  o_exit_info,
    output logic                       o_exit_record,
    output logic                       o_exit_weak,
    output logic      [AXI_ADDR_W-1:0] o_exit_addr,
    output logic      [  RECORD_W-1:0] o_exit_data
);

  localparam int PREFETCH_ROW = 2;
  localparam int PREFETCH_COL = HRD_LAT + 1;
  localparam int PREFETCH_END = PREFETCH_COL + HRD_LAT - 1;
  localparam int PREFETCH_W = $clog2(PREFETCH_END + 1);
  localparam int STEP_W = K_W + 1;
  localparam int SETTLE_W = $clog2(ARRAY_BLD_LAT + 1);
  localparam int FLIGHT_W = $clog2(K_MAX + ARRAY_DRAIN_LAT + 8);
  localparam int BIAS = 127;
  localparam int BASE_OFFSET = 14;
  localparam int EXP_S_W = EXP_W + 2;
  localparam logic [KIDX_W-1:0] LAST_INDEX = '1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_START,
    S_WAIT,
    S_PREFETCH,
    S_REQ,
    S_RUN,
    S_SETTLE,
    S_DRAIN,
    S_FLUSH,
    S_ZERO,
    S_SIDEBAND,
    S_CLOSE,
    S_EXIT
  } state_e;

  state_e state_r;
  wb_ctx_t ctx_r;
  wb_post_t post_r;
  logic operand_bank_r;
  logic half_r;
  logic last_half;
  logic zero_block;
  logic uplink;

  assign o_blk_ready = state_r == S_IDLE;
  assign zero_block = ctx_r.info.failed || ctx_r.info.poison;
  assign uplink = ctx_r.dir == DIR_UL;
  assign last_half = half_r || ctx_r.m <= M_W'(LANES);

  logic unused_ctx;
  assign unused_ctx = ^{ctx_r.alg, ctx_r.noise_var, ctx_r.reg_term, ctx_r.info.last_in_job};

  always_ff @(posedge i_clk) begin
    if (i_blk_valid && o_blk_ready) begin
      ctx_r <= i_blk_ctx;
      post_r <= i_blk_post;
      operand_bank_r <= i_blk_operand_bank;
    end
  end

  // Exponents: E_k, the largest live E and each layer's realignment to it
  logic [EXP_W-1:0] exp_top;
  logic exp_any;
  logic signed [EXP_S_W-1:0] emax;
  logic [K_MAX-1:0][ALIGN_W-1:0] align_r;
  logic [K_MAX-1:0][EXP_W-1:0] base_exp_r;

  always_comb begin
    exp_top = '0;
    exp_any = 1'b0;
    for (int k = 0; k < K_MAX; k++) begin
      if (post_r.nonzero[k]) begin
        exp_any = 1'b1;
        if (post_r.exp_max[k] > exp_top) exp_top = post_r.exp_max[k];
      end
    end
    emax = exp_any ? EXP_S_W'(exp_top) - EXP_S_W'(BIAS) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_START) begin
      for (int k = 0; k < K_MAX; k++) begin
        logic [EXP_W-1:0] gap;
        logic signed [EXP_S_W-1:0] exp_k;
        gap   = exp_top - post_r.exp_max[k];
        exp_k = post_r.nonzero[k] ? EXP_S_W'(post_r.exp_max[k]) - EXP_S_W'(BIAS) : '0;
        align_r[k] <= !post_r.nonzero[k] ? '0
            : gap > EXP_W'(ALIGN_MAX) ? ALIGN_W'(ALIGN_MAX) : ALIGN_W'(gap);
        if (uplink) begin
          base_exp_r[k] <= EXP_W'(EXP_S_W'(BASE_OFFSET) - exp_k + EXP_S_W'(ctx_r.info.s));
        end else begin
          base_exp_r[k] <= k == 0 ? EXP_W'(EXP_S_W'(BASE_OFFSET) - emax
              + EXP_S_W'(ctx_r.info.s[NORM_W-1:1])) : '0;
        end
      end
    end
  end

  // Steps: step i of a pass pair is layer i (low pass) or i - K (high pass)
  logic [STEP_W-1:0] steps;
  logic [STEP_W-1:0] next_step_r;
  logic [PREFETCH_W-1:0] prefetch_r;
  logic [SETTLE_W-1:0] settle_r;
  logic [KIDX_W-1:0] drain_index_r;
  logic [WORD_W-1:0] zero_r;
  logic [WORD_W-1:0] zero_last;

  assign steps = {ctx_r.k, 1'b0};

  function automatic logic [KIDX_W-1:0] step_layer(input logic [STEP_W-1:0] step,
                                                   input logic [K_W-1:0] k);
    return step >= STEP_W'(k) ? KIDX_W'(step - STEP_W'(k)) : KIDX_W'(step);
  endfunction

  function automatic logic step_high(input logic [STEP_W-1:0] step, input logic [K_W-1:0] k);
    return step >= STEP_W'(k);
  endfunction

  // Zero words: every word of a block that is not built, else the second half's words
  assign zero_last = zero_block ? WORD_W'(WORDS_PER_BLOCK - 1) : WORD_W'(K_MAX - 1);

  // Control
  logic wr_free;
  logic wr_take;
  logic zero_load;
  logic [FLIGHT_W-1:0] flight_r;
  logic grant_take;
  logic sideband_sent;

  assign grant_take = state_r == S_REQ && i_bld_grant;

  // Cancel before the first word. The flag is read again while the block waits for its bank,
  // because a job can be cancelled after the block's first G^-1 beat and lm_seq then never opens
  // that bank. Once the first word is on its way the block finishes, as its bank fills with it.
  logic cancel_now;
  logic first_zero;
  logic unwritten;
  logic cancel_leave;
  logic cancelled_r;

  assign cancel_now = ctx_r.cancel || i_job_cancel[ctx_r.info.job];
  assign first_zero = zero_block && zero_r == '0;
  assign unwritten = state_r == S_START || state_r == S_WAIT && !half_r
      || state_r == S_ZERO && first_zero;
  assign cancel_leave = unwritten && cancel_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancelled_r <= 1'b0;
    end else if (state_r == S_START) begin
      cancelled_r <= cancel_leave;
    end else if (cancel_leave) begin
      cancelled_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      half_r <= 1'b0;
      prefetch_r <= '0;
      next_step_r <= '0;
      settle_r <= '0;
      drain_index_r <= '0;
      zero_r <= '0;
    end else begin
      unique case (state_r)
        S_IDLE: begin
          if (i_blk_valid) state_r <= S_START;
        end
        S_START: begin
          half_r <= 1'b0;
          zero_r <= '0;
          if (cancel_leave) begin
            state_r <= S_EXIT;
          end else if (zero_block) begin
            state_r <= S_ZERO;
          end else begin
            state_r <= S_WAIT;
          end
        end
        S_WAIT: begin
          prefetch_r <= '0;
          if (cancel_leave) begin
            state_r <= S_EXIT;
          end else if (i_wr_ready) begin
            state_r <= S_PREFETCH;
          end
        end
        S_PREFETCH: begin
          prefetch_r <= prefetch_r + 1'b1;
          if (prefetch_r == PREFETCH_W'(PREFETCH_END)) state_r <= S_REQ;
        end
        S_REQ: begin
          next_step_r <= STEP_W'(1);
          if (i_bld_grant) state_r <= S_RUN;
        end
        S_RUN: begin
          next_step_r <= next_step_r + 1'b1;
          settle_r <= '0;
          if (next_step_r == steps) state_r <= S_SETTLE;
        end
        S_SETTLE: begin
          settle_r <= settle_r + 1'b1;
          drain_index_r <= '0;
          if (settle_r == SETTLE_W'(ARRAY_BLD_LAT - 2)) state_r <= S_DRAIN;
        end
        S_DRAIN: begin
          drain_index_r <= drain_index_r + 1'b1;
          if (drain_index_r == LAST_INDEX) begin
            if (last_half) begin
              state_r <= S_FLUSH;
            end else begin
              half_r  <= 1'b1;
              state_r <= S_WAIT;
            end
          end
        end
        S_FLUSH: begin
          if (flight_r == '0) begin
            state_r <= half_r ? S_SIDEBAND : S_ZERO;
          end
        end
        S_ZERO: begin
          if (cancel_leave) begin
            state_r <= S_EXIT;
          end else if (zero_load) begin
            zero_r <= zero_r + 1'b1;
            if (zero_r == zero_last) state_r <= S_SIDEBAND;
          end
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

  // Prefetch of the first steps, and reads during the pass: the operand word of step i is read
  // one cycle and its H word HRD_LAT cycles before it is loaded into the output registers
  cplx16_t [PREFETCH_ROW-1:0][K_MAX-1:0] prefetch_row_r;
  cplx16_t [PREFETCH_COL-1:0][LANES-1:0] prefetch_col_r;
  logic [STEP_W-1:0] operand_step;
  logic [STEP_W-1:0] hrd_step;
  logic operand_read;
  logic hrd_read;

  always_comb begin
    operand_read = 1'b0;
    hrd_read = 1'b0;
    operand_step = '0;
    hrd_step = '0;
    if (state_r == S_PREFETCH) begin
      operand_step = STEP_W'(prefetch_r);
      hrd_step = STEP_W'(prefetch_r);
      operand_read = prefetch_r < PREFETCH_W'(PREFETCH_ROW) && STEP_W'(prefetch_r) < steps;
      hrd_read = prefetch_r < PREFETCH_W'(PREFETCH_COL) && STEP_W'(prefetch_r) < steps;
    end else if (state_r == S_RUN) begin
      operand_step = next_step_r + 1'b1;
      hrd_step = next_step_r + STEP_W'(HRD_LAT);
      operand_read = operand_step < steps && operand_step >= STEP_W'(PREFETCH_ROW);
      hrd_read = hrd_step < steps && hrd_step >= STEP_W'(PREFETCH_COL);
    end
  end

  assign o_operand_ren = operand_read;
  assign o_operand_raddr = {
    operand_bank_r, step_high(operand_step, ctx_r.k), step_layer(operand_step, ctx_r.k)
  };
  assign o_hrd_valid = hrd_read;
  assign o_hrd_slot = ctx_r.info.slot;
  assign o_hrd_layer = step_layer(hrd_step, ctx_r.k);
  assign o_hrd_half = half_r;

  always_ff @(posedge i_clk) begin
    if (state_r == S_PREFETCH) begin
      for (int i = 0; i < PREFETCH_ROW; i++) begin
        if (prefetch_r == PREFETCH_W'(i + 1)) prefetch_row_r[i] <= i_operand_rdata;
      end
      for (int i = 0; i < PREFETCH_COL; i++) begin
        if (prefetch_r == PREFETCH_W'(i + HRD_LAT)) prefetch_col_r[i] <= i_hrd_data;
      end
    end
  end

  // Build operands, registered; step 0 loads in the grant cycle
  logic load_step;
  logic [STEP_W-1:0] load_index;
  logic bld_req_r;
  logic bld_valid_r, bld_first_r, bld_high_r;
  cplx16_t [K_MAX-1:0] bld_row_r;
  cplx16_t [LANES-1:0] bld_col_r;

  assign load_index = grant_take ? '0 : next_step_r;
  assign load_step  = grant_take || (state_r == S_RUN && next_step_r < steps);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bld_req_r   <= 1'b0;
      bld_valid_r <= 1'b0;
    end else begin
      bld_req_r <= state_r == S_PREFETCH && prefetch_r == PREFETCH_W'(PREFETCH_END)
          || state_r == S_REQ && !i_bld_grant;
      bld_valid_r <= load_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_step) begin
      bld_first_r <= load_index == '0 || load_index == STEP_W'(ctx_r.k);
      bld_high_r <= step_high(load_index, ctx_r.k);
      bld_row_r <= load_index < STEP_W'(PREFETCH_ROW) ? prefetch_row_r[load_index[0]]
          : i_operand_rdata;
      bld_col_r <= load_index < STEP_W'(PREFETCH_COL) ? prefetch_col_r[load_index[$clog2(
          PREFETCH_COL
      )-1:0]] : i_hrd_data;
    end
  end

  assign o_bld_req   = bld_req_r;
  assign o_bld_len   = BLD_LEN_W'(steps);
  assign o_bld_valid = bld_valid_r;
  assign o_bld_first = bld_first_r;
  assign o_bld_high  = bld_high_r;
  assign o_bld_conj  = uplink;
  assign o_bld_row   = bld_row_r;
  assign o_bld_col   = bld_col_r;

  // Releases: the H slot and the operand bank after the last step of the last half is loaded,
  // at once for blocks that are not built. A zero block has released both in S_START.
  logic release_now;
  logic slot_free_r;
  logic operand_free_r;

  assign release_now = state_r == S_START && zero_block
      || cancel_leave && state_r != S_ZERO
      || state_r == S_RUN && next_step_r == steps && last_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= 1'b0;
      operand_free_r <= 1'b0;
    end else begin
      slot_free_r <= release_now;
      operand_free_r <= release_now;
    end
  end

  assign o_slot_free_valid = slot_free_r;
  assign o_slot_free = ctx_r.info.slot;
  assign o_operand_free_valid = operand_free_r;
  assign o_operand_free_bank = operand_bank_r;

  // Drain requests and what each returns
  logic drain_valid_r;
  logic [KIDX_W-1:0] drain_req_index_r;
  logic drain_load;
  logic [WORD_W-1:0] drain_word;
  logic [LANES-1:0] drain_keep;
  logic [ARRAY_DRAIN_LAT:0][WORD_W-1:0] meta_word_r;
  logic [ARRAY_DRAIN_LAT:0][LANES-1:0] meta_keep_r;

  assign drain_load = state_r == S_DRAIN;

  always_comb begin
    if (uplink) begin
      drain_word = {drain_index_r, half_r};
      for (int n = 0; n < LANES; n++) begin
        drain_keep[n] = K_W'(drain_index_r) < ctx_r.k && M_W'(LANES * int'(half_r) + n) < ctx_r.m;
      end
    end else begin
      drain_word = {half_r, drain_index_r};
      for (int n = 0; n < LANES; n++) begin
        drain_keep[n] = K_W'(n % K_MAX) < ctx_r.k
            && M_W'(LANES * int'(half_r) + 2 * int'(drain_index_r) + n / K_MAX) < ctx_r.m;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_valid_r <= 1'b0;
    end else begin
      drain_valid_r <= drain_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_load) begin
      drain_req_index_r <= drain_index_r;
    end
    meta_word_r <= {meta_word_r[ARRAY_DRAIN_LAT-1:0], drain_word};
    meta_keep_r <= {meta_keep_r[ARRAY_DRAIN_LAT-1:0], drain_keep};
  end

  assign o_drain_valid = drain_valid_r;
  assign o_drain_mode  = !uplink;
  assign o_drain_index = drain_req_index_r;

  // Rounding
  logic round_valid;
  logic [WORD_W-1:0] round_word;
  logic [SHIFT_W-1:0] round_shift_low, round_shift_high;
  cplx16_t [LANES-1:0] round_data;

  lm_wbuild_drain u_drain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_drain_valid),
      .i_dir       (ctx_r.dir),
      .i_word      (meta_word_r[ARRAY_DRAIN_LAT]),
      .i_keep      (meta_keep_r[ARRAY_DRAIN_LAT]),
      .i_align     (align_r),
      .i_data      (i_drain_data),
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
      flight_r <= flight_r + FLIGHT_W'(drain_load) - FLIGHT_W'(round_valid);
    end
  end

  // Word shifts for the sideband
  logic [M_MAX-1:0][SHIFT_W-1:0] shift_r;

  always_ff @(posedge i_clk) begin
    if (state_r == S_START) begin
      shift_r <= '0;
    end else if (round_valid) begin
      if (uplink) begin
        shift_r[round_word] <= round_shift_low;
      end else begin
        shift_r[{round_word, 1'b0}] <= round_shift_low;
        shift_r[{round_word, 1'b1}] <= round_shift_high;
      end
    end
  end

  // Sideband word
  sideband_t sideband;

  always_comb begin
    sideband.reserved = '0;
    sideband.s = ctx_r.info.poison ? '0 : ctx_r.info.s;
    sideband.poison = ctx_r.info.poison;
    sideband.failed = ctx_r.info.failed && !ctx_r.info.poison;
    sideband.retries = ctx_r.info.poison ? '0 : ctx_r.info.retries;
    sideband.weak_mask = post_r.weak_mask;
    sideband.dead_mask = ctx_r.info.poison ? '0 : ctx_r.info.dead_mask;
    sideband.shift = shift_r;
    sideband.base_exp = base_exp_r;
    sideband.value = post_r.value;
  end

  // Store writes through one output register; a drained word must be taken at once
  logic wr_valid_r;
  logic [WADDR_W-1:0] wr_index_r;
  logic [ANT_DATA_W-1:0] wr_data_r;
  logic wr_tb_last_r;
  logic [WORD_W-1:0] zero_word;
  logic sideband_load;

  assign wr_take = wr_valid_r && i_wr_ready;
  assign wr_free = !wr_valid_r || wr_take;
  assign zero_word = zero_block ? zero_r : uplink ? {zero_r[KIDX_W-1:0], 1'b1}
      : {1'b1, zero_r[KIDX_W-1:0]};
  assign sideband_load = state_r == S_SIDEBAND && wr_free;
  assign sideband_sent = wr_take && wr_index_r == WADDR_W'(SIDEBAND_WORD);

  // The first word of a zero block waits for the bank in S_ZERO, so a cancel can still drop it.
  // A bank that is ready for the block stays ready until the block writes.
  assign zero_load = state_r == S_ZERO && wr_free && !cancel_leave && (!first_zero || i_wr_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      if (round_valid || zero_load || sideband_load) begin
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
    end else if (zero_load) begin
      wr_index_r <= WADDR_W'(zero_word);
      wr_data_r <= '0;
      wr_tb_last_r <= 1'b0;
    end else if (sideband_load) begin
      wr_index_r <= WADDR_W'(SIDEBAND_WORD);
      wr_data_r <= sideband;
      wr_tb_last_r <= ctx_r.info.last_in_tb;
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_job = ctx_r.info.job;
  assign o_wr_t = ctx_r.info.t;
  assign o_wr_f = ctx_r.info.f;
  assign o_wr_index = wr_index_r;
  assign o_wr_data = wr_data_r;
  assign o_wr_tb_last = wr_tb_last_r;

  // Record: 128 bytes at rec_base + 128 (t nfb + f)
  record_t record;
  logic [15:0] record_block;

  assign record_block = 16'(ctx_r.info.t) * 16'(ctx_r.nfb) + 16'(ctx_r.info.f);

  always_comb begin
    record = '0;
    if (!ctx_r.info.poison) begin
      record.value = post_r.value;
      record.dead_mask = ctx_r.info.dead_mask;
      record.weak_mask = post_r.weak_mask;
      record.retries = 8'(ctx_r.info.retries);
      record.failed = ctx_r.info.failed;
      record.downlink = ctx_r.dir == DIR_DL;
      record.s = 8'(ctx_r.info.s);
    end
    record.dma_error = ctx_r.info.poison;
    record.jobnum = ctx_r.jobnum;
    record.t = 16'(ctx_r.info.t);
    record.f = 16'(ctx_r.info.f);
  end

  assign o_exit_valid  = state_r == S_EXIT;
  assign o_exit_info   = ctx_r.info;
  assign o_exit_record = !cancelled_r;
  assign o_exit_weak   = !cancelled_r && post_r.weak_mask != '0;
  assign o_exit_addr   = ctx_r.rec_base + (AXI_ADDR_W'(record_block) << 7);
  assign o_exit_data   = record;

  // Assertions
`ifndef SYNTHESIS
  a_grant_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bld_grant |-> o_bld_req)
  else $error("lm_wbuild_build: grant without a request");

  a_request_waits_for_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bld_req && !i_bld_grant |=> o_bld_req)
  else $error("lm_wbuild_build: request withdrawn before its grant");

  // Steps are driven in exactly the 2K cycles after the grant
  logic [STEP_W-1:0] window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
    end else if (grant_take) begin
      window_r <= steps;
    end else if (window_r != '0) begin
      window_r <= window_r - 1'b1;
    end
  end

  a_steps_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bld_valid == (window_r != '0))
  else $error("lm_wbuild_build: build steps outside the granted window");

  a_one_grant_per_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bld_grant |-> window_r == '0)
  else $error("lm_wbuild_build: grant while a pass pair is running");

  // Drain requests in flight, and whether the pending write is a drained word
  logic [ARRAY_DRAIN_LAT:0] meta_valid_r;
  logic wr_drained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= '0;
      wr_drained_r <= 1'b0;
    end else begin
      meta_valid_r <= {meta_valid_r[ARRAY_DRAIN_LAT-1:0], drain_load};
      wr_drained_r <= round_valid;
    end
  end

  a_drained_word_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r && wr_drained_r |-> i_wr_ready)
  else $error("lm_wbuild_build: weight store refused a drained word");

  a_write_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_valid |-> !wr_valid_r || wr_take)
  else $error("lm_wbuild_build: drained word overwrote a pending write");

  a_drain_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_valid == meta_valid_r[ARRAY_DRAIN_LAT])
  else $error("lm_wbuild_build: drain data out of step with its request");

  a_no_drain_during_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_drain_valid && o_bld_valid))
  else $error("lm_wbuild_build: drain while building");

  a_cancel_leaves_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cancel_leave |-> !wr_valid_r && flight_r == '0 && !o_bld_req)
  else $error("lm_wbuild_build: cancelled block left with work in flight");
`endif

endmodule
