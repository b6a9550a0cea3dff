// Stream egress: output rounding, saturation and the two output streams
//
// Each array result is scaled by d = F_r - out_shift with round half up, saturated to int16 and
// written into a result FIFO, one uplink beat per RE or one downlink beat per pass. Uplink layer
// lanes are first multiplied by their layer's 16-bit gain, exactly, and the scaling runs as one
// arithmetic right shift of u * 2^16 clamped to 18 bits before the last rounding step. The job's
// out_shift, K and M come back from the job table's read port EGRESS_VIEW_LAT cycles after the first
// stage shows the job, and the result waits that long before the second stage. Every entry that
// leaves the FIFO, end markers included, returns one credit to lm_seq.
module lm_egress
  import lm_pkg::*;
#(
    parameter int FIFO_DEPTH = EGRESS_CREDITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table read port
    output logic      [JOB_W-1:0] o_view_job,
    input  job_view_t             i_view,

    // Array results
    input  logic                              i_res_valid,
    input  dir_e                              i_res_dir,
    input  logic                              i_res_half,
    input  logic                              i_res_last,
    input  re_tag_t                           i_res_tag,
    input  cplx_acc_t [LANES-1:0]             i_res_data,
    input  logic      [LANES-1:0][ EXP_W-1:0] i_res_exp,
    input  logic      [K_MAX-1:0][GAIN_W-1:0] i_res_gain,
    output logic                              o_credit,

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
  localparam int VIEW_WAIT = EGRESS_VIEW_LAT - 1;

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

  // Stage 1: registered inputs, job to the table, then the wait for its view
  ctrl_t ctrl1_r[VIEW_WAIT+1];
  cplx_acc_t [LANES-1:0] data1_r[VIEW_WAIT+1];
  logic [LANES-1:0][EXP_W-1:0] exp1_r[VIEW_WAIT+1];

  // Stage 2: job view back; gains, shift amounts and lane masks
  ctrl_t ctrl2_r;
  cplx_acc_t [LANES-1:0] data2_r;
  logic [LANES-1:0][EXP_W-1:0] exp2_r;
  logic [K_MAX-1:0][GAIN_W-1:0] gain2;
  job_cfg_t cfg2;
  logic [LANES-1:0] live2;
  logic zero_all2;
  logic signed [D_W-1:0] d2[LANES];
  cplx_prod_t [K_MAX-1:0] scaled2;

  // Stage 3
  ctrl_t ctrl3_r;
  cplx_prod_t [K_MAX-1:0] scaled3_r;
  cplx_acc_t [LANES-1:K_MAX] upper3_r;
  logic [LANES-1:0][SHIFT_AMOUNT_W-1:0] shift3_r;
  logic [LANES-1:0] round3_r;
  logic [LANES-1:0] zero3_r;
  logic [USER_W-1:0] user3_r;
  logic tlast3_r;

  // Stage 4: shifted and clamped
  logic signed [CLAMP_W-1:0] clamp_re3[LANES];
  logic signed [CLAMP_W-1:0] clamp_im3[LANES];
  ctrl_t ctrl4_r;
  logic signed [CLAMP_W-1:0] re4_r[LANES];
  logic signed [CLAMP_W-1:0] im4_r[LANES];
  logic [LANES-1:0] round4_r;
  logic [LANES-1:0] zero4_r;
  logic [USER_W-1:0] user4_r;
  logic tlast4_r;

  // Stage 5: rounded and saturated
  cplx16_t [LANES-1:0] out4;
  logic [LANES-1:0] sat4;
  ctrl_t ctrl5_r;
  cplx16_t [LANES-1:0] out5_r;
  logic [LANES-1:0] sat5_r;
  logic [USER_W-1:0] user5_r;
  logic tlast5_r;

  // FIFO and output register
  entry_t push_entry;
  entry_t head_entry;
  logic fifo_ready;
  logic fifo_valid;
  logic [COUNT_W-1:0] fifo_count;
  logic pop;
  logic out_free;
  logic out_load;
  logic mant_valid_r;
  logic mlyr_valid_r;
  logic [ANT_DATA_W-1:0] out_data_r;
  logic out_last_r;
  logic [USER_W-1:0] out_user_r;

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
  // Uplink results other than an RE's last beat carry no output. An uplink result has no live lane
  // at or above K_MAX, so its layer gains ride in the real parts of those lanes from here on. This
  // saves the gain registers of every stage that waits for the view.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl1_r[0].valid <= 1'b0;
    end else begin
      ctrl1_r[0].valid <= i_res_valid && (i_res_dir == DIR_DL || i_res_last || i_res_tag.marker);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res_valid) begin
      ctrl1_r[0].dir <= i_res_dir;
      ctrl1_r[0].half <= i_res_half && i_res_dir == DIR_DL;
      ctrl1_r[0].last <= i_res_last;
      ctrl1_r[0].tag <= i_res_tag;
      data1_r[0] <= i_res_data;
      exp1_r[0] <= i_res_exp;
      if (i_res_dir == DIR_UL) begin
        for (int k = 0; k < K_MAX; k++) begin
          data1_r[0][K_MAX+k].re[GAIN_W-1:0] <= i_res_gain[k];
        end
      end
    end
  end

  assign o_view_job = ctrl1_r[0].tag.job;

  // Wait for the view
  for (genvar w = 1; w <= VIEW_WAIT; w++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctrl1_r[w].valid <= 1'b0;
      end else begin
        ctrl1_r[w].valid <= ctrl1_r[w-1].valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (ctrl1_r[w-1].valid) begin
        ctrl1_r[w].dir <= ctrl1_r[w-1].dir;
        ctrl1_r[w].half <= ctrl1_r[w-1].half;
        ctrl1_r[w].last <= ctrl1_r[w-1].last;
        ctrl1_r[w].tag <= ctrl1_r[w-1].tag;
        data1_r[w] <= data1_r[w-1];
        exp1_r[w] <= exp1_r[w-1];
      end
    end
  end

  // Stage 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl2_r.valid <= 1'b0;
    end else begin
      ctrl2_r.valid <= ctrl1_r[VIEW_WAIT].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl1_r[VIEW_WAIT].valid) begin
      ctrl2_r.dir <= ctrl1_r[VIEW_WAIT].dir;
      ctrl2_r.half <= ctrl1_r[VIEW_WAIT].half;
      ctrl2_r.last <= ctrl1_r[VIEW_WAIT].last;
      ctrl2_r.tag <= ctrl1_r[VIEW_WAIT].tag;
      data2_r <= data1_r[VIEW_WAIT];
      exp2_r <= exp1_r[VIEW_WAIT];
    end
  end

  // The view answers the job that stage 1 showed EGRESS_VIEW_LAT cycles ago, which is the job of
  // this stage.
  assign cfg2 = i_view.cfg;
  assign zero_all2 = ctrl2_r.tag.excess || ctrl2_r.tag.zero || ctrl2_r.tag.zero_block;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      if (ctrl2_r.dir == DIR_UL) begin
        live2[n] = K_W'(n) < cfg2.k;
      end else begin
        live2[n] = (ctrl2_r.half ? M_W'(n + LANES) : M_W'(n)) < cfg2.m;
      end
      d2[n] = D_W'($signed(exp2_r[n])) - D_W'(cfg2.out_shift);
    end
  end

  // Uplink gains back from the upper lanes
  always_comb begin
    for (int k = 0; k < K_MAX; k++) begin
      gain2[k] = data2_r[K_MAX+k].re[GAIN_W-1:0];
    end
  end

  // Downlink lanes below K_MAX bypass the multipliers
  always_comb begin
    for (int k = 0; k < K_MAX; k++) begin
      if (ctrl2_r.dir == DIR_UL) begin
        scaled2[k].re = scale(data2_r[k].re, gain2[k]);
        scaled2[k].im = scale(data2_r[k].im, gain2[k]);
      end else begin
        scaled2[k].re = PROD_W'(data2_r[k].re);
        scaled2[k].im = PROD_W'(data2_r[k].im);
      end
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
      scaled3_r <= scaled2;
      upper3_r <= data2_r[LANES-1:K_MAX];
      for (int n = 0; n < LANES; n++) begin
        zero3_r[n] <= zero_all2 || !live2[n];
        if (d2[n] > 0) begin
          round3_r[n] <= 1'b1;
          shift3_r[n] <= d2[n] > D_W'(ROUND_MAX) ? SHIFT_AMOUNT_W'(SAMPLE_W - 1 + ROUND_MAX)
              : SHIFT_AMOUNT_W'(SAMPLE_W - 1) + SHIFT_AMOUNT_W'(d2[n]);
        end else begin
          round3_r[n] <= 1'b0;
          shift3_r[n] <= -d2[n] > D_W'(LEFT_MAX) ? '0
              : SHIFT_AMOUNT_W'(SAMPLE_W) - SHIFT_AMOUNT_W'(-d2[n]);
        end
      end
      user3_r <= '0;
      user3_r[TUSER_SOJ] <= ctrl2_r.tag.job_first && !ctrl2_r.half;
      user3_r[TUSER_EXCESS] <= ctrl2_r.tag.excess;
      user3_r[TUSER_ZERO_BLOCK] <= ctrl2_r.tag.zero_block;
      user3_r[TUSER_ABORTED] <= ctrl2_r.tag.zero;
      user3_r[TUSER_CLIP] <= ctrl2_r.tag.clip;
      user3_r[TUSER_JOBNUM_LSB+:JOBNUM_W] <= cfg2.jobnum;
      tlast3_r <= ctrl2_r.tag.sym_last && ctrl2_r.last;
    end
  end

  // Stage 3
  always_comb begin
    for (int n = 0; n < K_MAX; n++) begin
      clamp_re3[n] = shift_clamp(scaled3_r[n].re, shift3_r[n]);
      clamp_im3[n] = shift_clamp(scaled3_r[n].im, shift3_r[n]);
    end
    for (int n = K_MAX; n < LANES; n++) begin
      clamp_re3[n] = shift_clamp(PROD_W'(upper3_r[n].re), shift3_r[n]);
      clamp_im3[n] = shift_clamp(PROD_W'(upper3_r[n].im), shift3_r[n]);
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
      re4_r <= clamp_re3;
      im4_r <= clamp_im3;
      round4_r <= round3_r;
      zero4_r <= zero3_r;
      user4_r <= user3_r;
      tlast4_r <= tlast3_r;
    end
  end

  // Stage 4
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      logic [SAMPLE_W:0] re;
      logic [SAMPLE_W:0] im;
      re = round_sat(re4_r[n], round4_r[n]);
      im = round_sat(im4_r[n], round4_r[n]);
      out4[n].re = zero4_r[n] ? '0 : re[SAMPLE_W-1:0];
      out4[n].im = zero4_r[n] ? '0 : im[SAMPLE_W-1:0];
      sat4[n] = !zero4_r[n] && (re[SAMPLE_W] || im[SAMPLE_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl5_r.valid <= 1'b0;
    end else begin
      ctrl5_r.valid <= ctrl4_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl4_r.valid) begin
      ctrl5_r.dir <= ctrl4_r.dir;
      ctrl5_r.half <= ctrl4_r.half;
      ctrl5_r.last <= ctrl4_r.last;
      ctrl5_r.tag <= ctrl4_r.tag;
      out5_r <= out4;
      sat5_r <= sat4 & {LANES{!ctrl4_r.tag.marker}};
      user5_r <= user4_r;
      tlast5_r <= tlast4_r;
    end
  end

  // Result FIFO
  always_comb begin
    push_entry.marker = ctrl5_r.tag.marker;
    push_entry.dir = ctrl5_r.dir;
    push_entry.job = ctrl5_r.tag.job;
    push_entry.last = tlast5_r;
    push_entry.user = user5_r;
    push_entry.data = out5_r;
  end

  lm_fifo #(
      .WIDTH  ($bits(entry_t)),
      .DEPTH  (FIFO_DEPTH),
      .USE_RAM(1'b1)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ctrl5_r.valid),
      .o_ready(fifo_ready),
      .i_data (push_entry),
      .o_valid(fifo_valid),
      .i_ready(out_free),
      .o_data (head_entry),
      .o_count(fifo_count)
  );

  // Output register
  // A marker leaves the FIFO only when the output register is free, so the stream done event
  // never overtakes the job's last beat.
  assign out_free = !(mant_valid_r || mlyr_valid_r) || (mant_valid_r && i_mant_tready)
      || (mlyr_valid_r && i_mlyr_tready);
  assign pop = fifo_valid && out_free;
  assign out_load = pop && !head_entry.marker;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mant_valid_r <= 1'b0;
      mlyr_valid_r <= 1'b0;
    end else if (out_free) begin
      mant_valid_r <= out_load && head_entry.dir == DIR_DL;
      mlyr_valid_r <= out_load && head_entry.dir == DIR_UL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_data_r <= head_entry.data;
      out_last_r <= head_entry.last;
      out_user_r <= head_entry.user;
    end
  end

  assign o_mlyr_tvalid = mlyr_valid_r;
  assign o_mlyr_tdata  = out_data_r[LYR_DATA_W-1:0];
  assign o_mlyr_tlast  = out_last_r;
  assign o_mlyr_tuser  = out_user_r;

  assign o_mant_tvalid = mant_valid_r;
  assign o_mant_tdata  = out_data_r;
  assign o_mant_tlast  = out_last_r;
  assign o_mant_tuser  = out_user_r;

  // Credits and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_credit <= 1'b0;
      o_stream_done_valid <= 1'b0;
      o_activity_valid <= 1'b0;
      o_stat_valid <= 1'b0;
      o_cnt_sat <= '0;
      dl_count_valid_r <= 1'b0;
      o_cnt_dl_sat <= '0;
    end else begin
      o_credit <= pop;
      o_stream_done_valid <= pop && head_entry.marker;
      o_activity_valid <= out_load;
      o_stat_valid <= ctrl5_r.valid && sat5_r != '0;
      o_cnt_sat <= ctrl5_r.valid && ctrl5_r.dir == DIR_UL ? sat5_r[K_MAX-1:0] : '0;
      dl_count_valid_r <= ctrl5_r.valid && ctrl5_r.dir == DIR_DL;
      o_cnt_dl_sat <= dl_count_valid_r ? 6'($countones(dl_sat_r)) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stream_done_job <= head_entry.job;
    o_activity_job <= head_entry.job;
    o_stat_job <= ctrl5_r.tag.job;
    o_stat_flags <= '0;
    o_stat_flags.out_sat <= 1'b1;
    dl_sat_r <= sat5_r;
  end

  // Unused
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl5_r.half, ctrl5_r.last, ctrl5_r.tag.t, ctrl5_r.tag.f, ctrl4_r.half,
      ctrl4_r.last, ctrl3_r.tag, ctrl4_r.tag, ctrl3_r.half, ctrl3_r.last, cfg2, i_view.job,
      i_view.state, fifo_count};

  // Depth check
  if (FIFO_DEPTH < EGRESS_CREDITS) begin : g_depth_check
    $error("lm_egress: FIFO_DEPTH %0d is below EGRESS_CREDITS %0d", FIFO_DEPTH, EGRESS_CREDITS);
  end

  // Assertions
`ifndef SYNTHESIS
  a_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl5_r.valid |-> fifo_ready)
  else $error("lm_egress: result dropped, FIFO full");

  a_view_echo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl2_r.valid |-> i_view.job == ctrl2_r.tag.job)
  else $error("lm_egress: view of job %0d for a result of job %0d", i_view.job, ctrl2_r.tag.job);

  a_layers_below_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl2_r.valid && ctrl2_r.dir == DIR_UL |-> cfg2.k <= K_W'(K_MAX))
  else $error("lm_egress: uplink job %0d with K = %0d, its gains ride in live lanes",
              ctrl2_r.tag.job, cfg2.k);

  a_one_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_mant_tvalid && o_mlyr_tvalid));

  a_no_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_mant_tvalid && !o_mlyr_tvalid && !o_credit);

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
