// Per-layer factors and record values of lm_wbuild
//
// The exact measurement sums of a layer are converted to FP32 and pass a fixed pipeline that
// shares one FMA and one SFU: on the uplink they form the SINR denominator, its reciprocal, the
// factor recip(A_k) and the SINR, on the downlink the factor rsqrt(Pw_k), the scaled power and,
// for the spread test, g_k times that power. A layer is taken every other cycle, so the two issues
// of each shared unit never meet, and results wait in a FIFO whose free space gates the input. The
// latency is 49 cycles into an empty FIFO.
module lm_wbuild_factor
  import lm_pkg::*;
#(
    parameter int DIAG_W = 40,
    parameter int INTF_W = 82,
    parameter int POW_W = 38,
    // Downlink spread limit 2^SPREAD_EXP
    parameter int SPREAD_EXP = 36
) (
    input logic i_clk,
    input logic i_rst_n,

    // Measurement sums, one beat per layer
    input  logic                     i_meas_valid,
    output logic                     o_meas_ready,
    input  logic                     i_meas_last,
    input  logic        [KIDX_W-1:0] i_meas_layer,
    input  dir_e                     i_meas_dir,
    input  logic                     i_meas_live,
    input  logic        [      31:0] i_meas_noise_var,
    input  logic signed [       7:0] i_meas_value_exp,
    input  logic signed [DIAG_W-1:0] i_meas_diag_re,
    input  logic signed [DIAG_W-1:0] i_meas_diag_im,
    input  logic        [INTF_W-1:0] i_meas_intf,
    input  logic        [ POW_W-1:0] i_meas_pow,
    input  logic                     i_meas_faint,
    input  logic        [  FP_W-1:0] i_meas_spread,
    input  logic        [  FP_W-1:0] i_meas_gdiag,

    // Factors and record values, one beat per layer
    output logic                     o_fac_valid,
    input  logic                     i_fac_ready,
    output logic                     o_fac_last,
    output logic        [KIDX_W-1:0] o_fac_layer,
    output logic        [      23:0] o_fac_mant,
    // x_k lies in -38 to 0 on the uplink (1 <= A_k < 2^38) and in -19 to 0 on the downlink
    // (1 <= Pw_k <= 2^37). Even a full-scale DIAG_W or POW_W input only reaches -39, so ten bits
    // are plenty.
    output logic signed [       9:0] o_fac_exp,
    output logic                     o_fac_weak,
    output logic                     o_fac_dead,
    output logic        [  FP_W-1:0] o_fac_value
);

  localparam int FRAC_W = 23;
  localparam int MAN_W = FRAC_W + 1;
  localparam int FAC_EXP_W = 10;
  localparam int BIAS = 127;
  localparam int MAG_W = DIAG_W;
  localparam int LO_W = (MAG_W + 1) / 2;
  localparam int HI_W = MAG_W - LO_W;
  localparam int SQ_W = 2 * MAG_W;
  localparam int SUM_W = SQ_W + 1;
  localparam int VEXP_W = EXP_W + 3;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [FP_W-1:0] FP_INF = 32'h7f80_0000;

  // Pipeline cycles after the input handshake
  localparam int C_IN = 1;
  localparam int C_CVT = C_IN + 3;
  localparam int C_DEN = C_CVT;
  localparam int C_RDEN = C_DEN + FMA_LAT + 1;
  localparam int C_FACTOR = C_RDEN + 1;
  localparam int C_SINR = C_RDEN + SFU_LAT + 1;
  localparam int C_OUT = C_SINR + FMA_LAT;
  localparam int C_SIGNAL = C_IN + 6;
  localparam int C_RHS = C_DEN + FMA_LAT;
  localparam int FIFO_DEPTH = 16;
  localparam int PENDING_W = $clog2(FIFO_DEPTH + 1);

  function automatic logic fp_positive(input logic [FP_W-1:0] value);
    return !value[FP_W-1] && value[FP_W-2-:EXP_W] != '0
        && !(value[FP_W-2-:EXP_W] == EXP_MAX && value[FRAC_W-1:0] != '0);
  endfunction

  // Downlink record value, cvt(Pw) scaled exactly by 2^value_exp, flushed below 2^-126
  function automatic logic [FP_W-1:0] scaled_power(input logic [FP_W-2:0] power,
                                                   input logic signed [7:0] value_exp);
    logic signed [VEXP_W-1:0] biased;
    biased = VEXP_W'(power[FP_W-2-:EXP_W]) + VEXP_W'(value_exp);
    if (power[FP_W-2-:EXP_W] == '0 || biased <= 0) return '0;
    if (biased >= VEXP_W'(EXP_MAX)) return FP_INF;
    return {1'b0, biased[EXP_W-1:0], power[FRAC_W-1:0]};
  endfunction

  // mul(x, 2^SPREAD_EXP) of a non-negative x, exact up to the overflow to infinity
  function automatic logic [FP_W-1:0] spread_limit(input logic [FP_W-1:0] value);
    logic [EXP_W:0] biased;
    biased = {1'b0, value[FP_W-2-:EXP_W]} + (EXP_W + 1)'(SPREAD_EXP);
    if (value[FP_W-2-:EXP_W] == '0) return '0;
    if (value[FP_W-2-:EXP_W] == EXP_MAX) return value;
    if (biased >= (EXP_W + 1)'(EXP_MAX)) return FP_INF;
    return {1'b0, biased[EXP_W-1:0], value[FRAC_W-1:0]};
  endfunction

  // Beat context carried to the output
  typedef struct packed {
    logic              last;
    logic [KIDX_W-1:0] layer;
    dir_e              dir;
    logic              live;
    logic              weak_layer;
    logic              dead_layer;
    logic signed [7:0] value_exp;
  } meta_t;

  typedef struct packed {
    logic                        last;
    logic [KIDX_W-1:0]           layer;
    logic [MAN_W-1:0]            mant;
    logic signed [FAC_EXP_W-1:0] exp;
    logic                        weak_layer;
    logic                        dead_layer;
    logic [FP_W-1:0]             value;
  } fac_t;

  // Input handshake, every other cycle
  logic phase_r;
  logic [PENDING_W-1:0] pending_r;
  logic in_take;
  logic out_pop;

  assign o_meas_ready = !phase_r && pending_r != PENDING_W'(FIFO_DEPTH);
  assign in_take = i_meas_valid && o_meas_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= 1'b0;
      pending_r <= '0;
    end else begin
      phase_r <= !phase_r;
      if (in_take && !out_pop) begin
        pending_r <= pending_r + 1'b1;
      end else if (out_pop && !in_take) begin
        pending_r <= pending_r - 1'b1;
      end
    end
  end

  // Beat position in the pipeline
  logic [C_OUT:1] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[C_OUT-1:1], in_take};
    end
  end

  // Input registers
  meta_t meta_nxt;
  meta_t meta_in_r;
  meta_t meta_in;
  logic  diag_positive;
  logic  diag_positive_r;
  logic  diag_dominant;
  logic [MAG_W-1:0] re_mag_r, im_mag_r;
  logic [DIAG_W-2:0] diag_pos_r;
  logic [INTF_W-1:0] intf_r;
  logic [POW_W-1:0] pow_r;
  logic [31:0] noise_var_r;
  logic faint_r;
  logic [FP_W-1:0] spread_r, gdiag_r;

  assign diag_positive = !i_meas_diag_re[DIAG_W-1] && i_meas_diag_re != '0;

  always_comb begin
    meta_nxt.last = i_meas_last;
    meta_nxt.layer = i_meas_layer;
    meta_nxt.dir = i_meas_dir;
    meta_nxt.live = i_meas_live;
    meta_nxt.weak_layer = 1'b0;
    meta_nxt.dead_layer = 1'b0;
    meta_nxt.value_exp = i_meas_value_exp;
  end

  always_ff @(posedge i_clk) begin
    if (in_take) begin
      meta_in_r <= meta_nxt;
      diag_positive_r <= diag_positive;
      re_mag_r <= i_meas_diag_re[DIAG_W-1] ? MAG_W'(-i_meas_diag_re) : MAG_W'(i_meas_diag_re);
      im_mag_r <= i_meas_diag_im[DIAG_W-1] ? MAG_W'(-i_meas_diag_im) : MAG_W'(i_meas_diag_im);
      diag_pos_r <= diag_positive ? i_meas_diag_re[DIAG_W-2:0] : '0;
      intf_r <= i_meas_intf;
      pow_r <= i_meas_pow;
      noise_var_r <= i_meas_noise_var;
      faint_r <= i_meas_faint;
      spread_r <= i_meas_spread;
      gdiag_r <= i_meas_gdiag;
    end
  end

  // Weak test. The factor is real, so an uplink layer is kept only while A_k > 4 |B_k| holds
  // the turn of its gain (W H)kk = 1 + j B_k / A_k to about 14 degrees.
  assign diag_dominant = diag_positive_r && {2'b00, re_mag_r} > {im_mag_r, 2'b00};

  // A downlink column with no power is dead. One with power is weak when it is faint, and the
  // spread test below can still make it weak.
  always_comb begin
    meta_in = meta_in_r;
    meta_in.weak_layer = meta_in_r.live
        && (meta_in_r.dir == DIR_UL ? !diag_dominant : pow_r != '0 && faint_r);
    meta_in.dead_layer = meta_in_r.live && meta_in_r.dir == DIR_DL && pow_r == '0;
  end

  // Conversions
  logic [FP_W-1:0] diag_fp, pow_fp, intf_fp, signal_fp;
  logic [FP_W-1:0] noise_fp, noise_fp_r;

  lm_wbuild_factor_cvt #(
      .IN_W(DIAG_W - 1)
  ) u_cvt_diag (
      .i_clk  (i_clk),
      .i_value(diag_pos_r),
      .o_fp   (diag_fp)
  );

  lm_wbuild_factor_cvt #(
      .IN_W(POW_W)
  ) u_cvt_pow (
      .i_clk  (i_clk),
      .i_value(pow_r),
      .o_fp   (pow_fp)
  );

  lm_wbuild_factor_cvt #(
      .IN_W(INTF_W)
  ) u_cvt_intf (
      .i_clk  (i_clk),
      .i_value(intf_r),
      .o_fp   (intf_fp)
  );

  lm_wbuild_cvt u_cvt_noise (
      .i_clk  (i_clk),
      .i_value(noise_var_r),
      .i_shift('0),
      .o_fp   (noise_fp)
  );

  always_ff @(posedge i_clk) begin
    noise_fp_r <= noise_fp;
  end

  // Signal power |T[k][k]|^2, squares from half-width products
  logic [2*HI_W-1:0] re_hh_r, im_hh_r;
  logic [HI_W+LO_W-1:0] re_hl_r, im_hl_r;
  logic [2*LO_W-1:0] re_ll_r, im_ll_r;
  logic [SQ_W-1:0] re_sq_r, im_sq_r;
  logic [SUM_W-1:0] signal_r;

  always_ff @(posedge i_clk) begin
    re_hh_r <= re_mag_r[MAG_W-1-:HI_W] * re_mag_r[MAG_W-1-:HI_W];
    re_hl_r <= re_mag_r[MAG_W-1-:HI_W] * re_mag_r[LO_W-1:0];
    re_ll_r <= re_mag_r[LO_W-1:0] * re_mag_r[LO_W-1:0];
    im_hh_r <= im_mag_r[MAG_W-1-:HI_W] * im_mag_r[MAG_W-1-:HI_W];
    im_hl_r <= im_mag_r[MAG_W-1-:HI_W] * im_mag_r[LO_W-1:0];
    im_ll_r <= im_mag_r[LO_W-1:0] * im_mag_r[LO_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    re_sq_r  <= (SQ_W'(re_hh_r) << (2 * LO_W)) + (SQ_W'(re_hl_r) << (LO_W + 1)) + SQ_W'(re_ll_r);
    im_sq_r  <= (SQ_W'(im_hh_r) << (2 * LO_W)) + (SQ_W'(im_hl_r) << (LO_W + 1)) + SQ_W'(im_ll_r);
    signal_r <= SUM_W'(re_sq_r) + SUM_W'(im_sq_r);
  end

  lm_wbuild_factor_cvt #(
      .IN_W(SUM_W)
  ) u_cvt_signal (
      .i_clk  (i_clk),
      .i_value(signal_r),
      .o_fp   (signal_fp)
  );

  // Context line; the spread test joins the weak bit after C_RHS
  meta_t meta_line_r [C_IN+1:C_OUT];
  logic  spread_weak;

  always_ff @(posedge i_clk) begin
    meta_line_r[C_IN+1] <= meta_in;
    for (int c = C_IN + 2; c <= C_OUT; c++) begin
      meta_line_r[c] <= meta_line_r[c-1];
      if (c == C_RHS + 1) meta_line_r[c].weak_layer <= meta_line_r[c-1].weak_layer || spread_weak;
    end
  end

  // Spread test operands held to their cycles: g_k to C_DEN, S_k^2 to C_RHS
  logic [FP_W-1:0] gdiag_line_r [C_IN+1:C_DEN];
  logic [FP_W-1:0] spread_line_r[C_IN+1:C_RHS];

  always_ff @(posedge i_clk) begin
    gdiag_line_r[C_IN+1]  <= gdiag_r;
    spread_line_r[C_IN+1] <= spread_r;
    for (int c = C_IN + 2; c <= C_DEN; c++) gdiag_line_r[c] <= gdiag_line_r[c-1];
    for (int c = C_IN + 2; c <= C_RHS; c++) spread_line_r[c] <= spread_line_r[c-1];
  end

  // Shared FMA: the denominator (uplink) or g_k times the column power (downlink) at C_DEN, the
  // SINR at C_SINR
  logic fma_den;
  logic fma_rhs;
  logic fma_sinr;
  logic fma_valid;
  logic [FP_W-1:0] fma_a, fma_b, fma_c;
  logic fma_out_valid;
  logic [FP_W-1:0] fma_result;

  assign fma_den   = stage_r[C_DEN] && meta_line_r[C_DEN].dir == DIR_UL;
  assign fma_rhs   = stage_r[C_DEN] && meta_line_r[C_DEN].dir == DIR_DL;
  assign fma_sinr  = stage_r[C_SINR] && meta_line_r[C_SINR].dir == DIR_UL;
  assign fma_valid = fma_den || fma_rhs || fma_sinr;

  // Shared SFU: recip of the denominator at C_RDEN, the factor at C_FACTOR
  logic sfu_rden;
  logic sfu_factor;
  logic sfu_valid;
  sfu_op_e sfu_op;
  logic [FP_W-1:0] sfu_x;
  logic sfu_out_valid;
  logic [FP_W-1:0] sfu_y;
  logic [FP_W-1:0] sfu_tag;
  logic [FP_W-1:0] sfu_out_tag;

  // Uplink operands held to their issue cycle
  logic [FP_W-1:0] den_r;
  logic [FP_W-1:0] factor_x_line_r[C_CVT+1:C_FACTOR];
  logic [FP_W-1:0] signal_line_r[C_SIGNAL+1:C_RDEN];
  logic den_positive_r;
  logic [C_OUT:C_RDEN+1] den_positive_line_r;

  always_ff @(posedge i_clk) begin
    den_r <= fma_result;
    factor_x_line_r[C_CVT+1] <= meta_line_r[C_CVT].dir == DIR_UL ? diag_fp : pow_fp;
    for (int c = C_CVT + 2; c <= C_FACTOR; c++) begin
      factor_x_line_r[c] <= factor_x_line_r[c-1];
    end
    signal_line_r[C_SIGNAL+1] <= signal_fp;
    for (int c = C_SIGNAL + 2; c <= C_RDEN; c++) begin
      signal_line_r[c] <= signal_line_r[c-1];
    end
    den_positive_line_r <= {den_positive_line_r[C_OUT-1:C_RDEN+1], fp_positive(den_r)};
  end

  assign den_positive_r = den_positive_line_r[C_OUT];

  always_comb begin
    sfu_rden   = stage_r[C_RDEN] && meta_line_r[C_RDEN].dir == DIR_UL;
    sfu_factor = stage_r[C_FACTOR];
    sfu_valid  = sfu_rden || sfu_factor;
    if (sfu_rden) begin
      sfu_op  = SFU_RECIP;
      sfu_x   = den_r;
      sfu_tag = signal_line_r[C_RDEN];
    end else begin
      sfu_op  = meta_line_r[C_FACTOR].dir == DIR_UL ? SFU_RECIP : SFU_RSQRT;
      sfu_x   = factor_x_line_r[C_FACTOR];
      sfu_tag = factor_x_line_r[C_FACTOR];
    end
  end

  lm_sfu #(
      .TAG_W(FP_W)
  ) u_sfu (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sfu_valid),
      .i_op   (sfu_op),
      .i_x    (sfu_x),
      .i_tag  (sfu_tag),
      .o_valid(sfu_out_valid),
      .o_y    (sfu_y),
      .o_tag  (sfu_out_tag)
  );

  // SINR operands, registered off the SFU
  logic [FP_W-1:0] rden_r, signal_sinr_r;

  always_ff @(posedge i_clk) begin
    rden_r <= sfu_y;
    signal_sinr_r <= sfu_out_tag;
  end

  always_comb begin
    if (fma_den) begin
      fma_a = noise_fp_r;
      fma_b = pow_fp;
      fma_c = intf_fp;
    end else if (fma_rhs) begin
      fma_a = gdiag_line_r[C_DEN];
      fma_b = scaled_power(pow_fp[FP_W-2:0], meta_line_r[C_DEN].value_exp);
      fma_c = FP_NEG_ZERO;
    end else begin
      fma_a = signal_sinr_r;
      fma_b = rden_r;
      fma_c = FP_NEG_ZERO;
    end
  end

  lm_fp32_fma u_fma (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fma_valid),
      .i_a     (fma_a),
      .i_b     (fma_b),
      .i_c     (fma_c),
      .o_valid (fma_out_valid),
      .o_result(fma_result)
  );

  // Spread test: weak when S_k^2 > mul(mul(g_k, value_k), 2^SPREAD_EXP), both sides non-negative
  logic rhs_valid_r;
  logic [FP_W-1:0] rhs_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rhs_valid_r <= 1'b0;
    end else begin
      rhs_valid_r <= stage_r[C_RHS-1] && meta_line_r[C_RHS-1].dir == DIR_DL;
    end
  end

  assign rhs_limit = spread_limit(fma_result);
  assign spread_weak = rhs_valid_r && meta_line_r[C_RHS].live && !meta_line_r[C_RHS].dead_layer
      && spread_line_r[C_RHS] > rhs_limit;

  // Factor split into significand and exponent, held until the SINR is out
  localparam int C_SPLIT = C_FACTOR + SFU_LAT;
  logic [MAN_W-1:0] mant_line_r[C_SPLIT+1:C_OUT];
  logic signed [FAC_EXP_W-1:0] exp_line_r[C_SPLIT+1:C_OUT];
  logic [FP_W-1:0] power_line_r[C_SPLIT+1:C_OUT];
  logic factor_zero;

  assign factor_zero = sfu_y[FP_W-2-:EXP_W] == '0;

  always_ff @(posedge i_clk) begin
    mant_line_r[C_SPLIT+1] <= factor_zero ? '0 : {1'b1, sfu_y[FRAC_W-1:0]};
    exp_line_r[C_SPLIT+1] <= factor_zero ? '0 : FAC_EXP_W'(sfu_y[FP_W-2-:EXP_W]) - FAC_EXP_W'(BIAS);
    power_line_r[C_SPLIT+1] <= sfu_out_tag;
    for (int c = C_SPLIT + 2; c <= C_OUT; c++) begin
      mant_line_r[c]  <= mant_line_r[c-1];
      exp_line_r[c]   <= exp_line_r[c-1];
      power_line_r[c] <= power_line_r[c-1];
    end
  end

  // Downlink record value
  meta_t meta_out;
  logic [FP_W-1:0] value_dl;

  assign meta_out = meta_line_r[C_OUT];
  assign value_dl = scaled_power(power_line_r[C_OUT][FP_W-2:0], meta_out.value_exp);

  // Output
  fac_t fac_in;
  fac_t fac_out;
  logic keep;
  logic fifo_ready;
  logic [PENDING_W-1:0] fifo_count;

  assign keep = meta_out.live && !meta_out.weak_layer && !meta_out.dead_layer;

  always_comb begin
    fac_in.last = meta_out.last;
    fac_in.layer = meta_out.layer;
    fac_in.weak_layer = meta_out.weak_layer;
    fac_in.dead_layer = meta_out.dead_layer;
    fac_in.mant = keep ? mant_line_r[C_OUT] : '0;
    fac_in.exp = keep ? exp_line_r[C_OUT] : '0;
    if (!keep) begin
      fac_in.value = '0;
    end else if (meta_out.dir == DIR_UL) begin
      fac_in.value = den_positive_r ? fma_result : FP_INF;
    end else begin
      fac_in.value = value_dl;
    end
  end

  lm_fifo #(
      .WIDTH($bits(fac_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage_r[C_OUT]),
      .o_ready(fifo_ready),
      .i_data (fac_in),
      .o_valid(o_fac_valid),
      .i_ready(i_fac_ready),
      .o_data (fac_out),
      .o_count(fifo_count)
  );

  assign out_pop = o_fac_valid && i_fac_ready;
  assign o_fac_last = fac_out.last;
  assign o_fac_layer = fac_out.layer;
  assign o_fac_mant = fac_out.mant;
  assign o_fac_exp = fac_out.exp;
  assign o_fac_weak = fac_out.weak_layer;
  assign o_fac_dead = fac_out.dead_layer;
  assign o_fac_value = fac_out.value;

  // Assertions
  if ((C_SINR - C_DEN) % 2 == 0 || (C_FACTOR - C_RDEN) % 2 == 0) begin : g_bad_schedule
    $error("lm_wbuild_factor: shared FMA or SFU issues of two layers can meet");
  end

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r[C_OUT] |-> fifo_ready)
  else $error("lm_wbuild_factor: result arrived at a full FIFO");

  a_pending_covers_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= pending_r)
  else $error("lm_wbuild_factor: FIFO holds a layer that was never taken");

  a_meas_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_valid && !o_meas_ready |=> i_meas_valid)
  else $error("lm_wbuild_factor: measurement beat withdrawn");

  a_fma_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fma_out_valid |-> stage_r[C_DEN+FMA_LAT] || stage_r[C_OUT])
  else $error("lm_wbuild_factor: FMA result out of its slot");

  a_sfu_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sfu_out_valid |-> stage_r[C_RDEN+SFU_LAT] || stage_r[C_SPLIT])
  else $error("lm_wbuild_factor: SFU result out of its slot");

  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fma_den && fma_sinr) && !(fma_rhs && fma_sinr) && !(sfu_rden && sfu_factor))
  else $error("lm_wbuild_factor: two issues in one FMA or SFU slot");
`endif

endmodule
