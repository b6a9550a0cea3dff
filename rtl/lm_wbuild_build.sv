// Array passes and drain of one block for lm_wbuild
//
// For each antenna half we prefetch the first steps' operands, ask lm_seq for the array, drive the
// low and the high pass from BLD_GRANT_LAT cycles after the grant, let the accumulators settle
// and drain the 16 words, masked, into a slot of the hold RAM. While the words go in we keep the
// largest magnitude of every layer, which gives each layer's row shift Z_k once the block is
// drained and, on the downlink, marks a column with fewer than DL_COL_BITS bits as faint. Failed
// and poisoned blocks, and blocks whose job is cancelled when they arrive, skip the array and pass
// on at once. A built uplink block starts the probe on its way in.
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

    // Hold RAM slot and writes
    input  logic                        i_hold_valid,
    input  logic                        i_hold_slot,
    output logic                        o_hold_take,
    output logic                        o_hold_wen,
    output logic      [HOLD_ADDR_W-1:0] o_hold_waddr,
    output cplx_acc_t [      LANES-1:0] o_hold_wdata,

    // H slot release of blocks that are not measured
    output logic               o_slot_free_valid,
    output logic [HSLOT_W-1:0] o_slot_free,

    // Probe start of a built uplink block
    output logic o_probe_start,
    input  logic i_probe_room,

    // Block to the measurement stage
    output logic    o_out_valid,
    input  logic    i_out_ready,
    output wb_blk_t o_out_blk
);

  localparam int PREFETCH_ROW = 2;
  localparam int PREFETCH_COL = HRD_TRIP + 1;
  localparam int PREFETCH_END = PREFETCH_COL + HRD_TRIP - 1;
  localparam int PREFETCH_W = $clog2(PREFETCH_END + 1);
  localparam int STEP_W = K_W + 1;
  // The first drain request leaves SETTLE_LAST + 3 cycles after the last step
  localparam int SETTLE_LAST = ARRAY_DRAIN_OFFSET > 3 ? ARRAY_DRAIN_OFFSET - 3 : 0;
  localparam int SETTLE_W = $clog2(SETTLE_LAST + 2);
  localparam int GRANT_DELAY = BLD_GRANT_LAT - 1;
  localparam int FLIGHT_W = $clog2(K_MAX + ARRAY_DRAIN_LAT + 8);
  localparam int LEN_W = $clog2(ACC_W + 1);
  localparam int FIT_BITS = SAMPLE_W - 1;
  localparam logic [KIDX_W-1:0] LAST_INDEX = '1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_START,
    S_PREFETCH,
    S_REQ,
    S_RUN,
    S_SETTLE,
    S_HOLD,
    S_DRAIN,
    S_FLUSH,
    S_PASS
  } state_e;

  state_e state_r;
  wb_ctx_t ctx_r;
  wb_post_t post_r;
  logic operand_bank_r;
  logic half_r;
  logic last_half;
  logic zero_block;
  logic uplink;
  logic built_r;
  logic hold_slot_r;
  logic [K_MAX-1:0] live;

  assign o_blk_ready = state_r == S_IDLE;
  assign zero_block = ctx_r.info.failed || ctx_r.info.poison;
  assign uplink = ctx_r.dir == DIR_UL;
  assign last_half = half_r || ctx_r.m <= M_W'(LANES);

  always_comb begin
    for (int k = 0; k < K_MAX; k++) begin
      live[k] = K_W'(k) < ctx_r.k && !ctx_r.info.dead_mask[k] && !zero_block;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_blk_valid && o_blk_ready) begin
      ctx_r <= i_blk_ctx;
      post_r <= i_blk_post;
      operand_bank_r <= i_blk_operand_bank;
    end
  end

  // Steps: step i of a pass pair is layer i (low pass) or i - K (high pass)
  logic [STEP_W-1:0] steps;
  logic [STEP_W-1:0] next_step_r;
  logic [PREFETCH_W-1:0] prefetch_r;
  logic [SETTLE_W-1:0] settle_r;
  logic [KIDX_W-1:0] drain_index_r;
  logic [FLIGHT_W-1:0] flight_r;
  logic grant_take;
  logic grant_due;
  logic grant_pending;
  logic settled;

  assign steps = {ctx_r.k, 1'b0};
  assign grant_take = state_r == S_REQ && grant_due;
  assign settled = settle_r == SETTLE_W'(SETTLE_LAST);

  // Step 0 loads into the output registers GRANT_DELAY cycles after the grant
  if (GRANT_DELAY == 0) begin : g_grant_now
    assign grant_due = i_bld_grant;
    assign grant_pending = 1'b0;
  end else begin : g_grant_delay
    logic [GRANT_DELAY-1:0] grant_line_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        grant_line_r <= '0;
      end else begin
        grant_line_r <= (grant_line_r << 1) | GRANT_DELAY'(i_bld_grant);
      end
    end

    assign grant_due = grant_line_r[GRANT_DELAY-1];
    assign grant_pending = |grant_line_r;
  end

  function automatic logic [KIDX_W-1:0] step_layer(input logic [STEP_W-1:0] step,
                                                   input logic [K_W-1:0] k);
    return step >= STEP_W'(k) ? KIDX_W'(step - STEP_W'(k)) : KIDX_W'(step);
  endfunction

  function automatic logic step_high(input logic [STEP_W-1:0] step, input logic [K_W-1:0] k);
    return step >= STEP_W'(k);
  endfunction

  // A job cancelled by the time its block arrives skips the array. Later cancels are left to
  // the scaling stage, which checks them until the block's first store write.
  logic cancel_start;

  assign cancel_start = ctx_r.cancel || i_job_cancel[ctx_r.info.job];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      half_r <= 1'b0;
      prefetch_r <= '0;
      next_step_r <= '0;
      settle_r <= '0;
      drain_index_r <= '0;
      built_r <= 1'b0;
      hold_slot_r <= 1'b0;
    end else begin
      unique case (state_r)
        S_IDLE: begin
          if (i_blk_valid) state_r <= S_START;
        end
        S_START: begin
          half_r <= 1'b0;
          prefetch_r <= '0;
          built_r <= !(cancel_start || zero_block);
          if (cancel_start || zero_block) begin
            state_r <= S_PASS;
          end else if (!uplink || i_probe_room) begin
            state_r <= S_PREFETCH;
          end
        end
        S_PREFETCH: begin
          prefetch_r <= prefetch_r + 1'b1;
          if (prefetch_r == PREFETCH_W'(PREFETCH_END)) state_r <= S_REQ;
        end
        S_REQ: begin
          next_step_r <= STEP_W'(1);
          if (grant_due) state_r <= S_RUN;
        end
        S_RUN: begin
          next_step_r <= next_step_r + 1'b1;
          settle_r <= '0;
          if (next_step_r == steps) state_r <= S_SETTLE;
        end
        S_SETTLE: begin
          settle_r <= settle_r + 1'b1;
          drain_index_r <= '0;
          if (settled) begin
            if (half_r) begin
              state_r <= S_DRAIN;
            end else if (i_hold_valid) begin
              hold_slot_r <= i_hold_slot;
              state_r <= S_DRAIN;
            end else begin
              state_r <= S_HOLD;
            end
          end
        end
        S_HOLD: begin
          if (i_hold_valid) begin
            hold_slot_r <= i_hold_slot;
            state_r <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          drain_index_r <= drain_index_r + 1'b1;
          if (drain_index_r == LAST_INDEX) begin
            if (last_half) begin
              state_r <= S_FLUSH;
            end else begin
              half_r <= 1'b1;
              prefetch_r <= '0;
              state_r <= S_PREFETCH;
            end
          end
        end
        S_FLUSH: begin
          if (flight_r == '0) state_r <= S_PASS;
        end
        S_PASS: begin
          if (i_out_ready) state_r <= S_IDLE;
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // A built uplink block starts the probe as it starts here, so that the probe's H reads are done
  // by the time the block's rows come
  assign o_probe_start = state_r == S_START && !(cancel_start || zero_block) && uplink
      && i_probe_room;

  // The first drain of a block waits for a hold slot; the array keeps its accumulators meanwhile
  assign o_hold_take = !half_r && i_hold_valid
      && (state_r == S_SETTLE && settled || state_r == S_HOLD);

  // Prefetch of the first steps, and reads during the pass: the operand word of step i is read
  // one cycle and its H word HRD_TRIP cycles before it is loaded into the output registers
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
      hrd_step = next_step_r + STEP_W'(HRD_TRIP);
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
        if (prefetch_r == PREFETCH_W'(i + HRD_TRIP)) prefetch_col_r[i] <= i_hrd_data;
      end
    end
  end

  // Build operands, registered
  logic load_step;
  logic [STEP_W-1:0] load_index;
  logic bld_req_r;
  logic [BLD_LEN_W-1:0] bld_len_r;
  logic bld_valid_r, bld_first_r, bld_high_r, bld_conj_r;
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
          || state_r == S_REQ && !i_bld_grant && !grant_pending;
      bld_valid_r <= load_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_step) begin
      bld_first_r <= load_index == '0 || load_index == STEP_W'(ctx_r.k);
      bld_high_r <= step_high(load_index, ctx_r.k);
      bld_conj_r <= uplink;
      bld_row_r <= load_index < STEP_W'(PREFETCH_ROW) ? prefetch_row_r[load_index[0]]
          : i_operand_rdata;
      bld_col_r <= load_index < STEP_W'(PREFETCH_COL) ? prefetch_col_r[load_index[$clog2(
          PREFETCH_COL
      )-1:0]] : i_hrd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_START) begin
      bld_len_r <= BLD_LEN_W'(steps);
    end
  end

  assign o_bld_req   = bld_req_r;
  assign o_bld_len   = bld_len_r;
  assign o_bld_valid = bld_valid_r;
  assign o_bld_first = bld_first_r;
  assign o_bld_high  = bld_high_r;
  assign o_bld_conj  = bld_conj_r;
  assign o_bld_row   = bld_row_r;
  assign o_bld_col   = bld_col_r;

  // Releases. The operand bank goes after the last step of the last half is loaded, at once for
  // a block that is not built. The H slot goes with it, except for a built uplink block, whose
  // slot the measurement releases after the probe's last H read.
  logic skip_now;
  logic last_step;
  logic slot_free_r;
  logic operand_free_r;

  assign skip_now  = state_r == S_START && (cancel_start || zero_block);
  assign last_step = state_r == S_RUN && next_step_r == steps && last_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= 1'b0;
      operand_free_r <= 1'b0;
    end else begin
      slot_free_r <= skip_now || last_step && !uplink;
      operand_free_r <= skip_now || last_step;
    end
  end

  assign o_slot_free_valid = slot_free_r;
  assign o_slot_free = ctx_r.info.slot;
  assign o_operand_free_valid = operand_free_r;
  assign o_operand_free_bank = operand_bank_r;

  // Drain requests and what each returns
  logic drain_valid_r;
  logic drain_mode_r;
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
        drain_keep[n] = live[drain_index_r] && M_W'(LANES * int'(half_r) + n) < ctx_r.m;
      end
    end else begin
      drain_word = {half_r, drain_index_r};
      for (int n = 0; n < LANES; n++) begin
        drain_keep[n] = live[n%K_MAX]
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
      drain_mode_r <= !uplink;
      drain_req_index_r <= drain_index_r;
    end
    meta_word_r <= {meta_word_r[ARRAY_DRAIN_LAT-1:0], drain_word};
    meta_keep_r <= {meta_keep_r[ARRAY_DRAIN_LAT-1:0], drain_keep};
  end

  assign o_drain_valid = drain_valid_r;
  assign o_drain_mode  = drain_mode_r;
  assign o_drain_index = drain_req_index_r;

  // Masking
  logic masked_valid_r;
  logic [WORD_W-1:0] masked_word_r;
  cplx_acc_t [LANES-1:0] masked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      masked_valid_r <= 1'b0;
    end else begin
      masked_valid_r <= i_drain_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    masked_word_r <= meta_word_r[ARRAY_DRAIN_LAT];
    for (int n = 0; n < LANES; n++) begin
      masked_r[n] <= meta_keep_r[ARRAY_DRAIN_LAT][n] ? i_drain_data[n] : '0;
    end
  end

  // Hold write, and the largest magnitude of each layer (v for v >= 0, -v - 1 below)
  logic [LANES-1:0][ACC_W-1:0] lane_magnitude;
  logic [ACC_W-1:0] word_magnitude;
  logic [K_MAX-1:0][ACC_W-1:0] layer_magnitude_r;

  always_comb begin
    word_magnitude = '0;
    for (int n = 0; n < LANES; n++) begin
      lane_magnitude[n] = (masked_r[n].re ^ {ACC_W{masked_r[n].re[ACC_W-1]}})
          | (masked_r[n].im ^ {ACC_W{masked_r[n].im[ACC_W-1]}});
      word_magnitude = word_magnitude | lane_magnitude[n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_START) begin
      layer_magnitude_r <= '0;
    end else if (masked_valid_r) begin
      for (int k = 0; k < K_MAX; k++) begin
        if (uplink) begin
          if (masked_word_r[WORD_W-1:1] == KIDX_W'(k)) begin
            layer_magnitude_r[k] <= layer_magnitude_r[k] | word_magnitude;
          end
        end else begin
          layer_magnitude_r[k] <= layer_magnitude_r[k] | lane_magnitude[k]
              | lane_magnitude[k+K_MAX];
        end
      end
    end
  end

  assign o_hold_wen   = masked_valid_r;
  assign o_hold_waddr = {hold_slot_r, masked_word_r};
  assign o_hold_wdata = masked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + FLIGHT_W'(drain_load) - FLIGHT_W'(masked_valid_r);
    end
  end

  // Row shifts
  function automatic logic [LEN_W-1:0] bit_length(input logic [ACC_W-1:0] x);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int i = 0; i < ACC_W; i++) begin
      if (x[i]) length = LEN_W'(i + 1);
    end
    return length;
  endfunction

  always_comb begin
    o_out_blk.ctx = ctx_r;
    o_out_blk.built = built_r;
    o_out_blk.hold_slot = hold_slot_r;
    o_out_blk.live = built_r ? live : '0;
    o_out_blk.exp_max = post_r.exp_max;
    o_out_blk.spread = post_r.spread;
    o_out_blk.gdiag = post_r.gdiag;
    for (int k = 0; k < K_MAX; k++) begin
      logic [LEN_W-1:0] length;
      length = bit_length(layer_magnitude_r[k]);
      o_out_blk.z[k] = length > LEN_W'(FIT_BITS) ? ZSHIFT_W'(length - LEN_W'(FIT_BITS)) : '0;
      o_out_blk.faint[k] = built_r && !uplink && live[k] && length < LEN_W'(DL_COL_BITS);
    end
  end

  assign o_out_valid = state_r == S_PASS;

  logic unused_post;
  assign unused_post = ^{post_r.nonzero, ctx_r.alg, ctx_r.reg_term};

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

  a_first_step_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bld_grant |-> ##BLD_GRANT_LAT o_bld_valid && o_bld_first && !o_bld_high)
  else $error("lm_wbuild_build: first build step not BLD_GRANT_LAT cycles after the grant");

  a_steps_start_at_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bld_valid && !$past(
      o_bld_valid
  ) |-> $past(
      i_bld_grant, BLD_GRANT_LAT
  ))
  else $error("lm_wbuild_build: build steps without a grant BLD_GRANT_LAT cycles before");

  a_one_grant_per_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bld_grant |-> window_r == '0)
  else $error("lm_wbuild_build: grant while a pass pair is running");

  logic [ARRAY_DRAIN_LAT:0] meta_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= '0;
    end else begin
      meta_valid_r <= {meta_valid_r[ARRAY_DRAIN_LAT-1:0], drain_load};
    end
  end

  a_drain_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_valid == meta_valid_r[ARRAY_DRAIN_LAT])
  else $error("lm_wbuild_build: drain data out of step with its request");

  a_no_drain_during_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_drain_valid && o_bld_valid))
  else $error("lm_wbuild_build: drain while building");

  // The array's last group reads the accumulators ARRAY_DRAIN_OFFSET cycles after the last step at
  // the earliest, and its first group reads them until ARRAY_BUILD_GAP cycles before the next
  // pass pair's first step. The prefetch of the next half keeps that gap by itself.
  localparam int GAP_W = $clog2(ARRAY_BUILD_GAP + 2);
  localparam int SINCE_STEP_W = $clog2(ARRAY_DRAIN_OFFSET + 2);
  logic [GAP_W-1:0] since_drain_r;
  logic [SINCE_STEP_W-1:0] since_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_drain_r <= GAP_W'(ARRAY_BUILD_GAP);
      since_step_r <= SINCE_STEP_W'(ARRAY_DRAIN_OFFSET);
    end else begin
      if (o_drain_valid) begin
        since_drain_r <= GAP_W'(1);
      end else if (since_drain_r < GAP_W'(ARRAY_BUILD_GAP)) begin
        since_drain_r <= since_drain_r + 1'b1;
      end
      if (o_bld_valid) begin
        since_step_r <= SINCE_STEP_W'(1);
      end else if (since_step_r < SINCE_STEP_W'(ARRAY_DRAIN_OFFSET)) begin
        since_step_r <= since_step_r + 1'b1;
      end
    end
  end

  a_build_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bld_valid |-> since_drain_r >= GAP_W'(ARRAY_BUILD_GAP))
  else $error("lm_wbuild_build: build step %0d cycles after a drain", since_drain_r);

  a_drain_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_valid |-> since_step_r >= SINCE_STEP_W'(ARRAY_DRAIN_OFFSET))
  else $error("lm_wbuild_build: drain %0d cycles after a build step", since_step_r);

  a_pass_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> flight_r == '0)
  else $error("lm_wbuild_build: block passed on with drained words in flight");

  // A step's H word is taken exactly HRD_TRIP cycles after the read of its layer and half, into
  // the prefetch or straight into the output registers
  logic col_take;
  logic [STEP_W-1:0] col_step;

  always_comb begin
    col_take = 1'b0;
    col_step = '0;
    if (state_r == S_PREFETCH && prefetch_r >= PREFETCH_W'(HRD_TRIP)) begin
      col_step = STEP_W'(prefetch_r - PREFETCH_W'(HRD_TRIP));
      col_take = col_step < steps;
    end else if (load_step && load_index >= STEP_W'(PREFETCH_COL)) begin
      col_step = load_index;
      col_take = 1'b1;
    end
  end

  // The checks look back HRD_TRIP cycles, so they wait that long after a reset
  localparam int TRIP_AGE_W = $clog2(HRD_TRIP + 1);
  logic [TRIP_AGE_W-1:0] trip_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trip_age_r <= '0;
    else if (trip_age_r != TRIP_AGE_W'(HRD_TRIP)) trip_age_r <= trip_age_r + 1'b1;
  end

  a_hrd_trip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trip_age_r == TRIP_AGE_W'(HRD_TRIP) |->
      col_take == $past(o_hrd_valid, HRD_TRIP))
  else $error("lm_wbuild_build: H word taken without a read HRD_TRIP cycles before");

  a_hrd_trip_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trip_age_r == TRIP_AGE_W'(HRD_TRIP) && col_take |->
      $past(o_hrd_layer, HRD_TRIP) == step_layer(col_step, ctx_r.k)
      && $past(o_hrd_half, HRD_TRIP) == half_r)
  else $error("lm_wbuild_build: H word of step %0d taken from another read", col_step);
`endif

endmodule
