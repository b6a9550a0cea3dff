// Stream egress: output rounding, saturation and the two output streams
//
// Each array result is scaled by d = F_r - out_shift with round half up, saturated to int16 and
// written into a result FIFO, one uplink beat per RE or one downlink beat per pass. Uplink layer
// lanes are first multiplied by their layer's 16-bit gain, exactly, while downlink lanes pass
// through. The scaling runs as a single arithmetic right shift of u * 2^16, so a left shift by L
// is a right shift by 16 - L, and the shifted value is clamped to 18 bits before the final
// rounding step. End markers go through the FIFO too and report the job's stream done when they
// reach its head.
module lm_egress
  import lm_pkg::*;
#(
    parameter int FIFO_DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    input job_cfg_t i_job_cfg[JOBS],

    // Array results
    input  logic                              i_res_valid,
    input  dir_e                              i_res_dir,
    input  logic                              i_res_half,
    input  logic                              i_res_last,
    input  re_tag_t                           i_res_tag,
    input  cplx_acc_t [LANES-1:0]             i_res_data,
    input  logic      [LANES-1:0][ EXP_W-1:0] i_res_exp,
    input  logic      [K_MAX-1:0][GAIN_W-1:0] i_res_gain,
    output logic                              o_room,

    // Antenna samples out
    output logic                  o_mant_tvalid,
    input  logic                  i_mant_tready,
    output logic [ANT_DATA_W-1:0] o_mant_tdata,
    output logic                  o_mant_tlast,
    output logic [    USER_W-1:0] o_mant_tuser,

    // Layer symbols out
    output logic                  o_mlyr_tvalid,
    input  logic                  i_mlyr_tready,
    output logic [LYR_DATA_W-1:0] o_mlyr_tdata,
    output logic                  o_mlyr_tlast,
    output logic [    USER_W-1:0] o_mlyr_tuser,

    // Job events and counters
    output logic                    o_stream_done_valid,
    output logic        [JOB_W-1:0] o_stream_done_job,
    output logic                    o_stat_valid,
    output logic        [JOB_W-1:0] o_stat_job,
    output stat_flags_t             o_stat_flags,
    output logic        [K_MAX-1:0] o_cnt_sat,
    output logic        [      5:0] o_cnt_dl_sat,
    output logic                    o_activity_valid,
    output logic        [JOB_W-1:0] o_activity_job
);

  localparam int SHIFT_AMOUNT_W = 7;
  localparam int D_W = EXP_W + 2;
  localparam int PROD_W = ACC_W + GAIN_W;
  localparam int WIDE_W = PROD_W + SAMPLE_W;
  localparam int CLAMP_W = SAMPLE_W + 2;
  localparam int ROUND_MAX = PROD_W;
  localparam int LEFT_MAX = SAMPLE_W;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic                  marker;
    dir_e                  dir;
    logic [JOB_W-1:0]      job;
    logic                  last;
    logic [USER_W-1:0]     user;
    logic [ANT_DATA_W-1:0] data;
  } entry_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } cplx_prod_t;

  typedef struct packed {
    logic    valid;
    dir_e    dir;
    logic    half;
    logic    last;
    re_tag_t tag;
  } ctrl_t;

  // Stage 1: registered inputs
  ctrl_t ctrl1_r;
  cplx_acc_t [LANES-1:0] data1_r;
  logic [LANES-1:0][EXP_W-1:0] exp1_r;
  logic [K_MAX-1:0][GAIN_W-1:0] gain1_r;

  // Stage 2: gains, shift amounts and lane masks
  job_cfg_t cfg1;
  logic [LANES-1:0] live1;
  logic zero_all1;
  logic signed [D_W-1:0] d1[LANES];
  cplx_prod_t [K_MAX-1:0] scaled1;
  ctrl_t ctrl2_r;
  cplx_prod_t [K_MAX-1:0] scaled2_r;
  cplx_acc_t [LANES-1:K_MAX] upper2_r;
  logic [LANES-1:0][SHIFT_AMOUNT_W-1:0] shift2_r;
  logic [LANES-1:0] round2_r;
  logic [LANES-1:0] zero2_r;
  logic [USER_W-1:0] user2_r;
  logic tlast2_r;

  // Stage 3: shifted and clamped
  logic signed [CLAMP_W-1:0] clamp_re3[LANES];
  logic signed [CLAMP_W-1:0] clamp_im3[LANES];
  ctrl_t ctrl3_r;
  logic signed [CLAMP_W-1:0] re3_r[LANES];
  logic signed [CLAMP_W-1:0] im3_r[LANES];
  logic [LANES-1:0] round3_r;
  logic [LANES-1:0] zero3_r;
  logic [USER_W-1:0] user3_r;
  logic tlast3_r;

  // Stage 4: rounded and saturated
  cplx16_t [LANES-1:0] out4;
  logic [LANES-1:0] sat4;
  ctrl_t ctrl4_r;
  cplx16_t [LANES-1:0] out4_r;
  logic [LANES-1:0] sat4_r;
  logic [USER_W-1:0] user4_r;
  logic tlast4_r;

  // FIFO
  entry_t push_entry;
  entry_t head_entry;
  logic fifo_ready;
  logic fifo_valid;
  logic [COUNT_W-1:0] fifo_count;
  logic pop;
  logic beat_ready;
  logic [COUNT_W-1:0] reserved;
  logic room_r;

  // Counters
  logic dl_count_valid_r;
  logic [LANES-1:0] dl_sat_r;

  // Gain of one component, exact
  function automatic logic signed [PROD_W-1:0] scale(input logic signed [ACC_W-1:0] y,
                                                     input logic [GAIN_W-1:0] gain);
    logic signed [  GAIN_W:0] factor;
    logic signed [PROD_W-1:0] product;
    factor  = {1'b0, gain};
    product = y * factor;
    return product;
  endfunction

  // Scaling of one component: u * 2^16 >>> shift, clamped to 18 bits
  function automatic logic signed [CLAMP_W-1:0] shift_clamp(input logic signed [PROD_W-1:0] u,
                                                            input logic [SHIFT_AMOUNT_W-1:0] shift);
    logic signed [WIDE_W-1:0] wide;
    logic signed [WIDE_W-1:0] shifted;
    wide = {u, SAMPLE_W'(0)};
    shifted = wide >>> shift;
    if (shifted > WIDE_W'((1 << (CLAMP_W - 1)) - 1)) begin
      return CLAMP_W'((1 << (CLAMP_W - 1)) - 1);
    end
    if (shifted < -(WIDE_W'(1) <<< (CLAMP_W - 1))) begin
      return CLAMP_W'(1) <<< (CLAMP_W - 1);
    end
    return shifted[CLAMP_W-1:0];
  endfunction

  // Final rounding step and int16 saturation
  function automatic logic [SAMPLE_W:0] round_sat(input logic signed [CLAMP_W-1:0] z,
                                                  input logic round);
    logic signed [CLAMP_W:0] v;
    v = round ? ((CLAMP_W + 1)'(z) + (CLAMP_W + 1)'(1)) >>> 1 : (CLAMP_W + 1)'(z);
    if (v > (CLAMP_W + 1)'(32767)) begin
      return {1'b1, 16'h7fff};
    end
    if (v < -(CLAMP_W + 1)'(32768)) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, v[SAMPLE_W-1:0]};
  endfunction

  // Stage 1
  // Uplink results other than an RE's last beat carry no output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl1_r.valid <= 1'b0;
    end else begin
      ctrl1_r.valid <= i_res_valid && (i_res_dir == DIR_DL || i_res_last || i_res_tag.marker);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res_valid) begin
      ctrl1_r.dir <= i_res_dir;
      ctrl1_r.half <= i_res_half && i_res_dir == DIR_DL;
      ctrl1_r.last <= i_res_last;
      ctrl1_r.tag <= i_res_tag;
      data1_r <= i_res_data;
      exp1_r <= i_res_exp;
      gain1_r <= i_res_gain;
    end
  end

  // Stage 2
  assign cfg1 = i_job_cfg[ctrl1_r.tag.job];
  assign zero_all1 = ctrl1_r.tag.excess || ctrl1_r.tag.zero || ctrl1_r.tag.zero_block;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      if (ctrl1_r.dir == DIR_UL) begin
        live1[n] = K_W'(n) < cfg1.k;
      end else begin
        live1[n] = (ctrl1_r.half ? M_W'(n + LANES) : M_W'(n)) < cfg1.m;
      end
      d1[n] = D_W'($signed(exp1_r[n])) - D_W'(cfg1.out_shift);
    end
  end

  // Downlink lanes below K_MAX bypass the multipliers
  always_comb begin
    for (int k = 0; k < K_MAX; k++) begin
      if (ctrl1_r.dir == DIR_UL) begin
        scaled1[k].re = scale(data1_r[k].re, gain1_r[k]);
        scaled1[k].im = scale(data1_r[k].im, gain1_r[k]);
      end else begin
        scaled1[k].re = PROD_W'(data1_r[k].re);
        scaled1[k].im = PROD_W'(data1_r[k].im);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl2_r.valid <= 1'b0;
    end else begin
      ctrl2_r.valid <= ctrl1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl1_r.valid) begin
      ctrl2_r.dir <= ctrl1_r.dir;
      ctrl2_r.half <= ctrl1_r.half;
      ctrl2_r.last <= ctrl1_r.last;
      ctrl2_r.tag <= ctrl1_r.tag;
      scaled2_r <= scaled1;
      upper2_r <= data1_r[LANES-1:K_MAX];
      for (int n = 0; n < LANES; n++) begin
        zero2_r[n] <= zero_all1 || !live1[n];
        if (d1[n] > 0) begin
          round2_r[n] <= 1'b1;
          shift2_r[n] <= d1[n] > D_W'(ROUND_MAX) ? SHIFT_AMOUNT_W'(SAMPLE_W - 1 + ROUND_MAX)
              : SHIFT_AMOUNT_W'(SAMPLE_W - 1) + SHIFT_AMOUNT_W'(d1[n]);
        end else begin
          round2_r[n] <= 1'b0;
          shift2_r[n] <= -d1[n] > D_W'(LEFT_MAX) ? '0
              : SHIFT_AMOUNT_W'(SAMPLE_W) - SHIFT_AMOUNT_W'(-d1[n]);
        end
      end
      user2_r <= '0;
      user2_r[TUSER_SOJ] <= ctrl1_r.tag.job_first && !ctrl1_r.half;
      user2_r[TUSER_EXCESS] <= ctrl1_r.tag.excess;
      user2_r[TUSER_ZERO_BLOCK] <= ctrl1_r.tag.zero_block;
      user2_r[TUSER_ABORTED] <= ctrl1_r.tag.zero;
      user2_r[TUSER_CLIP] <= ctrl1_r.tag.clip;
      user2_r[TUSER_JOBNUM_LSB+:JOBNUM_W] <= cfg1.jobnum;
      tlast2_r <= ctrl1_r.tag.sym_last && ctrl1_r.last;
    end
  end

  // Stage 3
  always_comb begin
    for (int n = 0; n < K_MAX; n++) begin
      clamp_re3[n] = shift_clamp(scaled2_r[n].re, shift2_r[n]);
      clamp_im3[n] = shift_clamp(scaled2_r[n].im, shift2_r[n]);
    end
    for (int n = K_MAX; n < LANES; n++) begin
      clamp_re3[n] = shift_clamp(PROD_W'(upper2_r[n].re), shift2_r[n]);
      clamp_im3[n] = shift_clamp(PROD_W'(upper2_r[n].im), shift2_r[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl3_r.valid <= 1'b0;
    end else begin
      ctrl3_r.valid <= ctrl2_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl2_r.valid) begin
      ctrl3_r.dir <= ctrl2_r.dir;
      ctrl3_r.half <= ctrl2_r.half;
      ctrl3_r.last <= ctrl2_r.last;
      ctrl3_r.tag <= ctrl2_r.tag;
      re3_r <= clamp_re3;
      im3_r <= clamp_im3;
      round3_r <= round2_r;
      zero3_r <= zero2_r;
      user3_r <= user2_r;
      tlast3_r <= tlast2_r;
    end
  end

  // Stage 4
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      logic [SAMPLE_W:0] re;
      logic [SAMPLE_W:0] im;
      re = round_sat(re3_r[n], round3_r[n]);
      im = round_sat(im3_r[n], round3_r[n]);
      out4[n].re = zero3_r[n] ? '0 : re[SAMPLE_W-1:0];
      out4[n].im = zero3_r[n] ? '0 : im[SAMPLE_W-1:0];
      sat4[n] = !zero3_r[n] && (re[SAMPLE_W] || im[SAMPLE_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl4_r.valid <= 1'b0;
    end else begin
      ctrl4_r.valid <= ctrl3_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl3_r.valid) begin
      ctrl4_r.dir <= ctrl3_r.dir;
      ctrl4_r.half <= ctrl3_r.half;
      ctrl4_r.last <= ctrl3_r.last;
      ctrl4_r.tag <= ctrl3_r.tag;
      out4_r <= out4;
      sat4_r <= sat4 & {LANES{!ctrl3_r.tag.marker}};
      user4_r <= user3_r;
      tlast4_r <= tlast3_r;
    end
  end

  // Result FIFO
  // Room counts the stages in front of the FIFO as taken, and the array and the issue register
  // may hold ARRAY_FILT_LAT + 2 more results when the room flag drops.
  always_comb begin
    push_entry.marker = ctrl4_r.tag.marker;
    push_entry.dir = ctrl4_r.dir;
    push_entry.job = ctrl4_r.tag.job;
    push_entry.last = tlast4_r;
    push_entry.user = user4_r;
    push_entry.data = out4_r;
  end

  lm_fifo #(
      .WIDTH  ($bits(entry_t)),
      .DEPTH  (FIFO_DEPTH),
      .USE_RAM(1'b1)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ctrl4_r.valid),
      .o_ready(fifo_ready),
      .i_data (push_entry),
      .o_valid(fifo_valid),
      .i_ready(beat_ready),
      .o_data (head_entry),
      .o_count(fifo_count)
  );

  assign reserved = fifo_count + COUNT_W'(ctrl1_r.valid) + COUNT_W'(ctrl2_r.valid)
      + COUNT_W'(ctrl3_r.valid) + COUNT_W'(ctrl4_r.valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
    end else begin
      room_r <= reserved + COUNT_W'(EGRESS_ROOM) <= COUNT_W'(FIFO_DEPTH);
    end
  end

  assign o_room = room_r;

  // Output streams
  // A marker leaves the FIFO without a beat.
  assign beat_ready = head_entry.marker
      || (head_entry.dir == DIR_UL ? i_mlyr_tready : i_mant_tready);
  assign pop = fifo_valid && beat_ready;

  assign o_mlyr_tvalid = i_rst_n && fifo_valid && !head_entry.marker && head_entry.dir == DIR_UL;
  assign o_mlyr_tdata = head_entry.data[LYR_DATA_W-1:0];
  assign o_mlyr_tlast = head_entry.last;
  assign o_mlyr_tuser = head_entry.user;

  assign o_mant_tvalid = i_rst_n && fifo_valid && !head_entry.marker && head_entry.dir == DIR_DL;
  assign o_mant_tdata = head_entry.data;
  assign o_mant_tlast = head_entry.last;
  assign o_mant_tuser = head_entry.user;

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stream_done_valid <= 1'b0;
      o_activity_valid <= 1'b0;
      o_stat_valid <= 1'b0;
      o_cnt_sat <= '0;
      dl_count_valid_r <= 1'b0;
      o_cnt_dl_sat <= '0;
    end else begin
      o_stream_done_valid <= pop && head_entry.marker;
      o_activity_valid <= pop && !head_entry.marker;
      o_stat_valid <= ctrl4_r.valid && sat4_r != '0;
      o_cnt_sat <= ctrl4_r.valid && ctrl4_r.dir == DIR_UL ? sat4_r[K_MAX-1:0] : '0;
      dl_count_valid_r <= ctrl4_r.valid && ctrl4_r.dir == DIR_DL;
      o_cnt_dl_sat <= dl_count_valid_r ? 6'($countones(dl_sat_r)) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stream_done_job <= head_entry.job;
    o_activity_job <= head_entry.job;
    o_stat_job <= ctrl4_r.tag.job;
    o_stat_flags <= '0;
    o_stat_flags.out_sat <= 1'b1;
    dl_sat_r <= sat4_r;
  end

  // Unused
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl4_r.half, ctrl4_r.last, ctrl4_r.tag.t, ctrl4_r.tag.f,
      ctrl3_r.half, ctrl3_r.last, ctrl2_r.tag, ctrl3_r.tag, cfg1};

  // Assertions
`ifndef SYNTHESIS
  a_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl4_r.valid |-> fifo_ready)
  else $error("lm_egress: result dropped, FIFO full");

  a_no_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mant_tvalid && !o_mlyr_tvalid);

  a_mant_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mant_tvalid && !i_mant_tready |=> o_mant_tvalid && $stable(
      {o_mant_tdata, o_mant_tlast, o_mant_tuser}
  ));

  a_mlyr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mlyr_tvalid && !i_mlyr_tready |=> o_mlyr_tvalid && $stable(
      {o_mlyr_tdata, o_mlyr_tlast, o_mlyr_tuser}
  ));

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> !$isunknown(
      {i_res_dir, i_res_last, i_res_tag}
  ));
`endif

endmodule
