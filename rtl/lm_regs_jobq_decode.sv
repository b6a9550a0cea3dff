// Descriptor decoder and validator
//
// Beat 0 of a descriptor is held until beat 1 arrives, then the fields are checked against the
// rules of the interface and the loading terms, addresses and cookie are handed out at once. The
// block counts nfb = ceil(nsc / nb) and ntb = ceil(nsym / nt) come from a restoring division that
// is unrolled over two pipeline stages, so one descriptor can enter every cycle and the shape
// leaves three cycles after its second beat.
module lm_regs_jobq_decode
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_beat_valid,
    input logic [     JOB_W-1:0] i_beat_job,
    input logic                  i_beat_index,
    input logic [AXI_DATA_W-1:0] i_beat_data,
    input logic                  i_beat_err,

    // Second beat seen: terms, addresses and cookie of the job
    output logic                  o_fields_valid,
    output logic      [JOB_W-1:0] o_fields_job,
    output job_load_t             o_fields_load,
    output job_addr_t             o_fields_addr,
    output logic      [     31:0] o_fields_cookie,

    // Decoded shape and outcome
    output logic                     o_done_valid,
    output logic         [JOB_W-1:0] o_done_job,
    output job_cfg_t                 o_done_cfg,
    output logic                     o_done_skip,
    output status_code_e             o_done_code
);

  localparam int DWORD_W = 32;
  localparam int DIV_STEPS = NSC_W;
  localparam int DIV_HALF = DIV_STEPS / 2;
  localparam int REM_W = NB_W;
  localparam int TB_REM_W = NT_W;

  typedef struct packed {
    logic [REM_W-1:0] remainder;
    logic [NSC_W-1:0] quotient;
    logic [NSC_W-1:0] dividend;
  } div_state_t;

  typedef struct packed {
    logic             valid;
    logic [JOB_W-1:0] job;
    logic             err;
    logic             malformed;
    job_cfg_t         cfg;
    div_state_t       fb;
  } stage_t;

  // One step of restoring division: shift in the next dividend bit and subtract if it fits
  function automatic div_state_t divide_step(input div_state_t state,
                                             input logic [REM_W-1:0] divisor);
    logic [REM_W:0] partial;
    div_state_t next;
    partial = {state.remainder, state.dividend[NSC_W-1]};
    next.dividend = {state.dividend[NSC_W-2:0], 1'b0};
    if (partial >= {1'b0, divisor}) begin
      next.remainder = REM_W'(partial - {1'b0, divisor});
      next.quotient  = {state.quotient[NSC_W-2:0], 1'b1};
    end else begin
      next.remainder = REM_W'(partial);
      next.quotient  = {state.quotient[NSC_W-2:0], 1'b0};
    end
    return next;
  endfunction

  localparam int BEAT_WORDS = AXI_DATA_W / DWORD_W;

  logic [BEAT_WORDS-1:0][DWORD_W-1:0] words;
  assign words = i_beat_data;

  // First beat
  logic [DWORD_W-1:0] first_cfg_r;
  logic [DWORD_W-1:0] first_shape_r;
  logic [DWORD_W-1:0] first_noise_r;
  logic [DWORD_W-1:0] first_reg_r;
  logic [7:0] first_shift_r;
  logic [AXI_ADDR_W-1:0] first_h_base_r;
  logic first_valid_r;
  logic first_err_r;
  logic [JOB_W-1:0] first_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r <= 1'b0;
    end else if (i_beat_valid) begin
      first_valid_r <= !i_beat_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid && !i_beat_index) begin
      first_job_r <= i_beat_job;
      first_err_r <= i_beat_err;
      first_cfg_r <= words[DESC_WORD_CFG];
      first_shape_r <= words[DESC_WORD_SHAPE];
      first_noise_r <= words[DESC_WORD_NOISE];
      first_reg_r <= words[DESC_WORD_REG];
      first_shift_r <= words[DESC_WORD_SHIFT][7:0];
      first_h_base_r <= {words[DESC_WORD_H_HI][7:0], words[DESC_WORD_H_LO]};
    end
  end

  // Second beat: field extraction
  logic second;
  job_cfg_t cfg;
  logic [1:0] alg_raw;
  logic [STRIDE_W-1:0] stride;
  logic [AXI_ADDR_W-1:0] rec_base;
  logic [M_W+K_W+1:0] stride_min;

  assign second = i_beat_valid && i_beat_index;
  assign alg_raw = first_cfg_r[DESC_ALG_LSB+:2];
  assign stride = words[DESC_WORD_STRIDE-BEAT_WORDS][STRIDE_W-1:0];
  assign rec_base = {words[DESC_WORD_REC_HI-BEAT_WORDS][7:0], words[DESC_WORD_REC_LO-BEAT_WORDS]};
  assign stride_min = {(M_W + K_W)'(cfg.k) * (M_W + K_W)'(cfg.m), 2'b00};

  always_comb begin
    cfg = '0;
    cfg.dir = dir_e'(first_cfg_r[DESC_DIR]);
    cfg.alg = alg_e'(alg_raw);
    cfg.m = first_cfg_r[DESC_M_LSB+:M_W];
    cfg.k = first_cfg_r[DESC_K_LSB+:K_W];
    cfg.nb = first_cfg_r[DESC_NB_LSB+:NB_W];
    cfg.nsc = first_shape_r[DESC_NSC_LSB+:NSC_W];
    cfg.nsym = first_shape_r[DESC_NSYM_LSB+:NSYM_W];
    cfg.nt = first_shape_r[DESC_NT_LSB+:NT_W];
    cfg.out_shift = first_shift_r;
  end

  // Rules other than the frequency block count
  logic bad_alg;
  logic bad_m;
  logic bad_k;
  logic bad_nb;
  logic bad_nt;
  logic bad_nsym;
  logic bad_nsc;
  logic bad_h_base;
  logic bad_stride;
  logic bad_rec_base;

  assign bad_alg = alg_raw == 2'd3;
  assign bad_m = cfg.m[2:0] != '0 || cfg.m == '0 || cfg.m > M_W'(M_MAX);
  assign bad_k = cfg.k == '0 || cfg.k > K_W'(K_MAX) || M_W'(cfg.k) > cfg.m;
  assign bad_nb = cfg.nb == '0 || cfg.nb > NB_W'(NB_MAX);
  assign bad_nt = cfg.nt == '0 || cfg.nt > NT_W'(NT_MAX);
  assign bad_nsym = cfg.nsym == '0 || cfg.nsym > NSYM_W'(NSYM_MAX);
  assign bad_nsc = cfg.nsc == '0;
  assign bad_h_base = first_h_base_r[4:0] != '0;
  assign bad_stride = stride[4:0] != '0 || stride < STRIDE_W'(stride_min);
  assign bad_rec_base = rec_base[6:0] != '0;

  // Stage 1: checked fields and division set-up
  stage_t stage1_r;
  stage_t stage1_nxt;

  always_comb begin
    stage1_nxt = '0;
    stage1_nxt.valid = second && first_valid_r;
    stage1_nxt.job = i_beat_job;
    stage1_nxt.err = i_beat_err || first_err_r;
    stage1_nxt.malformed = bad_alg || bad_m || bad_k || bad_nb || bad_nt || bad_nsym || bad_nsc ||
        bad_h_base || bad_stride || bad_rec_base;
    stage1_nxt.cfg = cfg;
    stage1_nxt.fb.dividend = cfg.nsc - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r.valid <= 1'b0;
    end else begin
      stage1_r.valid <= stage1_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (second) begin
      stage1_r.job <= stage1_nxt.job;
      stage1_r.err <= stage1_nxt.err;
      stage1_r.malformed <= stage1_nxt.malformed;
      stage1_r.cfg <= stage1_nxt.cfg;
      stage1_r.fb <= stage1_nxt.fb;
    end
  end

  // Terms, addresses and cookie go to the job table with stage 1
  always_ff @(posedge i_clk) begin
    if (second) begin
      o_fields_job <= i_beat_job;
      o_fields_load.noise_var <= first_noise_r;
      o_fields_load.reg_term <= first_reg_r;
      o_fields_addr.h_base <= first_h_base_r;
      o_fields_addr.h_stride <= stride;
      o_fields_addr.rec_base <= rec_base;
      o_fields_cookie <= words[DESC_WORD_COOKIE-BEAT_WORDS];
    end
  end

  assign o_fields_valid = stage1_r.valid;

  // Stage 2: upper half of the frequency division and the whole time division
  stage_t stage2_r;
  stage_t stage2_nxt;

  always_comb begin
    logic [  TB_REM_W:0] partial;
    logic [TB_REM_W-1:0] remainder;
    logic [  NSYM_W-1:0] dividend;
    logic [  NSYM_W-1:0] quotient;
    stage2_nxt = stage1_r;
    for (int step = 0; step < DIV_HALF; step++) begin
      stage2_nxt.fb = divide_step(stage2_nxt.fb, stage1_r.cfg.nb);
    end
    remainder = '0;
    quotient  = '0;
    dividend  = stage1_r.cfg.nsym - 1'b1;
    for (int step = 0; step < NSYM_W; step++) begin
      partial  = {remainder, dividend[NSYM_W-1]};
      dividend = {dividend[NSYM_W-2:0], 1'b0};
      if (partial >= {1'b0, stage1_r.cfg.nt}) begin
        remainder = TB_REM_W'(partial - {1'b0, stage1_r.cfg.nt});
        quotient  = {quotient[NSYM_W-2:0], 1'b1};
      end else begin
        remainder = TB_REM_W'(partial);
        quotient  = {quotient[NSYM_W-2:0], 1'b0};
      end
    end
    stage2_nxt.cfg.ntb = TB_W'(quotient + 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_r.valid <= 1'b0;
    end else begin
      stage2_r.valid <= stage1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage1_r.valid) begin
      stage2_r.job <= stage2_nxt.job;
      stage2_r.err <= stage2_nxt.err;
      stage2_r.malformed <= stage2_nxt.malformed;
      stage2_r.cfg <= stage2_nxt.cfg;
      stage2_r.fb <= stage2_nxt.fb;
    end
  end

  // Stage 3: lower half, block count check and outcome
  div_state_t fb_final;
  logic too_many_blocks;
  job_cfg_t done_cfg;

  always_comb begin
    fb_final = stage2_r.fb;
    for (int step = DIV_HALF; step < DIV_STEPS; step++) begin
      fb_final = divide_step(fb_final, stage2_r.cfg.nb);
    end
    done_cfg = stage2_r.cfg;
    done_cfg.nfb = FB_W'(fb_final.quotient + 1'b1);
  end

  // ceil(nsc / nb) = floor((nsc - 1) / nb) + 1 for nsc of at least 1
  assign too_many_blocks = fb_final.quotient >= NSC_W'(NFB_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= stage2_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage2_r.valid) begin
      o_done_job <= stage2_r.job;
      o_done_cfg <= done_cfg;
      o_done_skip <= stage2_r.err || stage2_r.malformed || too_many_blocks;
      o_done_code <= stage2_r.err ? ST_DESC_ERR :
          (stage2_r.malformed || too_many_blocks) ? ST_MALFORMED : ST_OK;
    end
  end

  // Unused descriptor bits
  logic unused_bits;
  assign unused_bits = ^{
    fb_final.remainder,
    fb_final.dividend,
    stage2_nxt.valid,
    first_shape_r[31:28],
    first_shape_r[23:20],
    first_shape_r[15:12]
  };

  // Assertions
`ifndef SYNTHESIS
  a_second_beat_follows_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second |-> first_valid_r);

  a_second_beat_same_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second |-> i_beat_job == first_job_r);

  a_first_beat_not_repeated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !i_beat_index |-> !first_valid_r);
`endif

endmodule
