// Random result test of lm_egress against the reference model's rounding and saturation
module tb_lm_egress;
  import lm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int RESET_CYCLES = 5;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int TEST_JOBS = 8;
  localparam int WARMUP = 40;
  localparam int SIZES[TEST_JOBS] = '{64, 64, 40, 56, 8, 48, 24, 40};
  // Result at the input to its credit: five registers, the waits for the view, three cycles
  // through the empty FIFO and the credit register
  localparam int CREDIT_LAT = 5 + (EGRESS_VIEW_LAT - 1) + 3 + 1;
  localparam int EDGE_D[16] = '{-17, -16, -15, -1, 0, 1, 2, 16, 40, 41, 53, 54, 55, 56, 57, 60};

  import "DPI-C" function shortint lm_model_egress(
    input longint y,
    input int f_r,
    input int out_shift,
    output int saturated
  );

  typedef struct {
    logic                         valid;
    dir_e                         dir;
    logic                         half;
    logic                         last;
    re_tag_t                      tag;
    cplx_acc_t [LANES-1:0]        data;
    logic [LANES-1:0][EXP_W-1:0]  exp;
    logic [K_MAX-1:0][GAIN_W-1:0] gain;
  } result_t;

  typedef struct {
    bit                    marker;
    dir_e                  dir;
    int                    job;
    logic [ANT_DATA_W-1:0] data;
    logic                  last;
    logic [USER_W-1:0]     user;
  } beat_t;

  // DUT
  logic clk;
  logic rst_n;
  job_cfg_t job_cfg[JOBS];
  logic [JOB_W-1:0] view_job;
  job_view_t view;
  result_t res;
  logic credit;
  logic mant_tvalid;
  logic mant_tready;
  logic [ANT_DATA_W-1:0] mant_tdata;
  logic mant_tlast;
  logic [USER_W-1:0] mant_tuser;
  logic mlyr_tvalid;
  logic mlyr_tready;
  logic [LYR_DATA_W-1:0] mlyr_tdata;
  logic mlyr_tlast;
  logic [USER_W-1:0] mlyr_tuser;
  logic stream_done_valid;
  logic [JOB_W-1:0] stream_done_job;
  logic stat_valid;
  logic [JOB_W-1:0] stat_job;
  stat_flags_t stat_flags;
  logic [K_MAX-1:0] cnt_sat;
  logic [5:0] cnt_dl_sat;
  logic activity_valid;
  logic [JOB_W-1:0] activity_job;

  lm_egress u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .o_view_job         (view_job),
      .i_view             (view),
      .i_res_valid        (res.valid),
      .i_res_dir          (res.dir),
      .i_res_half         (res.half),
      .i_res_last         (res.last),
      .i_res_tag          (res.tag),
      .i_res_data         (res.data),
      .i_res_exp          (res.exp),
      .i_res_gain         (res.gain),
      .o_credit           (credit),
      .o_mant_tvalid      (mant_tvalid),
      .i_mant_tready      (mant_tready),
      .o_mant_tdata       (mant_tdata),
      .o_mant_tlast       (mant_tlast),
      .o_mant_tuser       (mant_tuser),
      .o_mlyr_tvalid      (mlyr_tvalid),
      .i_mlyr_tready      (mlyr_tready),
      .o_mlyr_tdata       (mlyr_tdata),
      .o_mlyr_tlast       (mlyr_tlast),
      .o_mlyr_tuser       (mlyr_tuser),
      .o_stream_done_valid(stream_done_valid),
      .o_stream_done_job  (stream_done_job),
      .o_stat_valid       (stat_valid),
      .o_stat_job         (stat_job),
      .o_stat_flags       (stat_flags),
      .o_cnt_sat          (cnt_sat),
      .o_cnt_dl_sat       (cnt_dl_sat),
      .o_activity_valid   (activity_valid),
      .o_activity_job     (activity_job)
  );

  initial clk = 1'b0;
  always #CLK_HALF clk = ~clk;

  // Job table read port behind the stages of the top: the entry of the job shown EGRESS_VIEW_LAT
  // cycles earlier. The table does not change while the test runs, so the read can come last.
  logic [EGRESS_VIEW_LAT-1:0][JOB_W-1:0] view_job_line;

  always @(posedge clk) begin
    view_job_line <= (EGRESS_VIEW_LAT * JOB_W)'({view_job_line, view_job});
  end

  always_comb begin
    view.job   = view_job_line[EGRESS_VIEW_LAT-1];
    view.state = JOB_READY;
    view.cfg   = job_cfg[view_job_line[EGRESS_VIEW_LAT-1]];
  end

  // Random source
  logic [31:0] state = 32'h1f12_3bb5;

  function automatic int draw(input int range);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return int'(state % 32'(range));
  endfunction

  function automatic longint draw_acc();
    longint value;
    int bits;
    value = (longint'(draw(1 << 20)) << 20) | longint'(draw(1 << 20));
    bits  = draw(41);
    if (bits < 40) begin
      value = value & ((longint'(1) << bits) - 1);
    end
    if (draw(2) == 0) begin
      value = -value;
    end
    if (value >= (longint'(1) << (ACC_W - 1))) value = (longint'(1) << (ACC_W - 1)) - 1;
    if (value < -(longint'(1) << (ACC_W - 1))) value = -(longint'(1) << (ACC_W - 1));
    return value;
  endfunction

  // Values at the edges of the rounding and saturation ranges
  function automatic longint draw_edge_acc();
    longint value;
    case (draw(
        6
    ))
      0: value = longint'(1) << (ACC_W - 2);
      1: value = (longint'(1) << (ACC_W - 1)) - 1;
      2: value = (longint'(32767) + longint'(draw(3))) << draw(24);
      3: value = longint'(draw(3));
      default: value = (longint'(1) << draw(ACC_W - 1)) + longint'(draw(3)) - 1;
    endcase
    return draw(2) == 0 ? value : -value - longint'(draw(2));
  endfunction

  function automatic int draw_exp(input int out_shift);
    int value;
    case (draw(
        10
    ))
      0: value = draw(2) == 0 ? -128 : 127;
      1: value = draw(256) - 128;
      2, 3, 4: value = out_shift + EDGE_D[draw(16)];
      default: value = draw(50) - 10;
    endcase
    return value < -128 ? -128 : value > 127 ? 127 : value;
  endfunction

  // Gains, with the ends of the 16-bit range and the [2^15, 2^16) range of a live layer
  function automatic logic [GAIN_W-1:0] draw_gain();
    case (draw(
        8
    ))
      0: return '0;
      1: return GAIN_W'(1 << (GAIN_W - 1));
      2: return '1;
      3: return GAIN_W'(1 + draw(4));
      4, 5: return GAIN_W'((1 << (GAIN_W - 1)) + draw(1 << (GAIN_W - 1)));
      default: return GAIN_W'(draw(1 << GAIN_W));
    endcase
  endfunction

  // Jobs
  job_cfg_t cfg[TEST_JOBS];

  // Coverage of the uplink gain path and of the output rails
  typedef enum int {
    COVER_UL_RIGHT,
    COVER_UL_LEFT,
    COVER_UL_SAT_HIGH,
    COVER_UL_SAT_LOW,
    COVER_UL_GAIN_ZERO,
    COVER_UL_GAIN_HALF,
    COVER_UL_GAIN_FULL,
    COVER_DL_SAT_HIGH,
    COVER_DL_SAT_LOW,
    COVER_COUNT
  } cover_e;
  longint covered[COVER_COUNT];

  // Expected beats in FIFO order
  beat_t exp_q[$];
  longint exp_sat[K_MAX];
  longint exp_dl_sat;
  bit exp_out_sat[TEST_JOBS];
  longint got_sat[K_MAX];
  longint got_dl_sat;
  bit got_out_sat[TEST_JOBS];
  int beats_out;
  int markers_out;
  int activity_count;

  function automatic void expect_result(input result_t r);
    beat_t b;
    job_cfg_t c;
    int job;
    bit zero_all;
    int sat_lanes;
    job = int'(r.tag.job);
    c = cfg[job];
    b.marker = r.tag.marker;
    b.dir = r.dir;
    b.job = job;
    b.data = '0;
    b.last = r.tag.sym_last && r.last;
    b.user = '0;
    b.user[TUSER_SOJ] = r.tag.job_first && (r.dir == DIR_UL || !r.half);
    b.user[TUSER_EXCESS] = r.tag.excess;
    b.user[TUSER_ZERO_BLOCK] = r.tag.zero_block;
    b.user[TUSER_ABORTED] = r.tag.zero;
    b.user[TUSER_CLIP] = r.tag.clip;
    b.user[TUSER_JOBNUM_LSB+:JOBNUM_W] = c.jobnum;
    zero_all = r.tag.excess || r.tag.zero || r.tag.zero_block;
    sat_lanes = 0;
    if (!r.tag.marker) begin
      for (int n = 0; n < LANES; n++) begin
        bit live;
        int sat_re;
        int sat_im;
        shortint re;
        shortint im;
        longint u_re;
        longint u_im;
        int f_r;
        cover_e sat_high;
        cover_e sat_low;
        if (r.dir == DIR_UL) begin
          live = n < int'(c.k);
        end else begin
          live = (r.half ? n + LANES : n) < int'(c.m);
        end
        if (!live || zero_all) begin
          continue;
        end
        u_re = longint'(r.data[n].re);
        u_im = longint'(r.data[n].im);
        if (r.dir == DIR_UL && n < K_MAX) begin
          u_re = u_re * longint'(r.gain[n]);
          u_im = u_im * longint'(r.gain[n]);
        end
        f_r = int'($signed(r.exp[n]));
        re = lm_model_egress(u_re, f_r, int'(c.out_shift), sat_re);
        im = lm_model_egress(u_im, f_r, int'(c.out_shift), sat_im);
        b.data[n*CPLX_W+:CPLX_W] = {im, re};
        if (r.dir == DIR_UL) begin
          if (f_r > int'(c.out_shift)) covered[COVER_UL_RIGHT]++;
          else covered[COVER_UL_LEFT]++;
          if (r.gain[n] == '0) covered[COVER_UL_GAIN_ZERO]++;
          if (r.gain[n] == GAIN_W'(1 << (GAIN_W - 1))) covered[COVER_UL_GAIN_HALF]++;
          if (r.gain[n] == '1) covered[COVER_UL_GAIN_FULL]++;
        end
        sat_high = r.dir == DIR_UL ? COVER_UL_SAT_HIGH : COVER_DL_SAT_HIGH;
        sat_low  = r.dir == DIR_UL ? COVER_UL_SAT_LOW : COVER_DL_SAT_LOW;
        if (sat_re != 0 && re == 16'sh7fff || sat_im != 0 && im == 16'sh7fff) covered[sat_high]++;
        if (sat_re != 0 && re == 16'sh8000 || sat_im != 0 && im == 16'sh8000) covered[sat_low]++;
        if (sat_re != 0 || sat_im != 0) begin
          sat_lanes++;
          exp_out_sat[job] = 1'b1;
          if (r.dir == DIR_UL) begin
            exp_sat[n]++;
          end
        end
      end
      if (r.dir == DIR_DL) begin
        exp_dl_sat += longint'(sat_lanes);
      end
    end
    exp_q.push_back(b);
  endfunction

  // Array stand-in: results leave ARRAY_FILT_LAT cycles after their issue
  result_t issue_q[$];
  result_t line[ARRAY_FILT_LAT];
  int issue_percent;
  int ready_percent;
  bit full_rate;

  // Credits as lm_seq keeps them: one per result that makes a FIFO entry
  int credits;
  int credit_returns;
  int entries_issued;
  int starved_cycles;
  int held_empty_cycles;

  function automatic bit makes_entry(input result_t r);
    return r.dir == DIR_DL || r.last || r.tag.marker;
  endfunction

  function automatic void take_credit();
    credits++;
    credit_returns++;
    if (credits > EGRESS_CREDITS) begin
      $fatal(1, "tb_lm_egress: credit returned with none outstanding");
    end
  endfunction

  function automatic result_t make_result(input int job, input dir_e dir, input bit half,
                                          input bit last, input re_tag_t tag);
    result_t r;
    r.valid = 1'b1;
    r.dir   = dir;
    r.half  = half;
    r.last  = last;
    r.tag   = tag;
    for (int n = 0; n < LANES; n++) begin
      bit at_edge;
      at_edge = draw(4) == 0;
      r.data[n].re = ACC_W'(at_edge ? draw_edge_acc() : draw_acc());
      r.data[n].im = ACC_W'(at_edge ? draw_edge_acc() : draw_acc());
      r.exp[n] = EXP_W'(draw_exp(int'(cfg[job].out_shift)));
    end
    // Downlink results carry gains too, which must be ignored
    for (int k = 0; k < K_MAX; k++) begin
      r.gain[k] = draw_gain();
    end
    // Uplink results carry nothing above lane 15, but the lanes must be ignored anyway
    return r;
  endfunction

  task automatic issue_re();
    int job;
    re_tag_t tag;
    job_cfg_t c;
    job = draw(TEST_JOBS);
    c = cfg[job];
    tag = '0;
    tag.job = JOB_W'(job);
    tag.t = TB_W'(draw(4));
    tag.f = FB_W'(draw(200));
    tag.marker = draw(20) == 0;
    tag.job_first = draw(6) == 0;
    tag.sym_last = draw(4) == 0;
    tag.tb_last = draw(8) == 0;
    tag.excess = draw(12) == 0;
    tag.clip = draw(8) == 0;
    tag.zero = draw(12) == 0;
    tag.zero_block = draw(12) == 0;
    if (tag.marker) begin
      issue_q.push_back(make_result(job, c.dir, 1'b0, 1'b1, tag));
    end else if (c.dir == DIR_DL && c.m > M_W'(LANES)) begin
      issue_q.push_back(make_result(job, c.dir, 1'b0, 1'b0, tag));
      issue_q.push_back(make_result(job, c.dir, 1'b1, 1'b1, tag));
    end else begin
      issue_q.push_back(make_result(job, c.dir, c.dir == DIR_UL && c.m > M_W'(LANES), 1'b1, tag));
    end
  endtask

  function automatic void check_beat(input dir_e dir, input logic [ANT_DATA_W-1:0] data,
                                     input logic last, input logic [USER_W-1:0] user);
    beat_t b;
    if (exp_q.size() == 0) begin
      $fatal(1, "tb_lm_egress: beat with no beat expected");
    end
    b = exp_q.pop_front();
    if (b.marker || b.dir != dir || b.data !== data || b.last !== last || b.user !== user) begin
      $display("expected marker %0b dir %0d last %0b user %h", b.marker, b.dir, b.last, b.user);
      $display("got dir %0d last %0b user %h, data %0s", dir, last, user,
               b.data === data ? "equal" : "different");
      for (int n = 0; n < LANES; n++) begin
        if (b.data[n*CPLX_W+:CPLX_W] !== data[n*CPLX_W+:CPLX_W]) begin
          $display("lane %0d: expected %h, got %h", n, b.data[n*CPLX_W+:CPLX_W],
                   data[n*CPLX_W+:CPLX_W]);
          break;
        end
      end
      $fatal(1, "tb_lm_egress: output beat %0d differs", beats_out);
    end
    beats_out++;
  endfunction

  int cycle;
  int first_entry_cycle = -1;
  int first_credit_cycle = -1;
  int issued;
  int target;

  initial begin
    int seed;
    string name;
    if ($value$plusargs("seed=%d", seed)) begin
      state = state ^ (32'(seed) * 32'h9e37_79b9);
    end
    if (!$value$plusargs("name=%s", name)) begin
      name = "egress";
    end
    if (!$value$plusargs("results=%d", target)) begin
      target = 6000;
    end

    // Jobs of both directions and every size, one of each shift range
    for (int j = 0; j < JOBS; j++) begin
      job_cfg[j] = '0;
    end
    for (int j = 0; j < TEST_JOBS; j++) begin
      job_cfg_t c;
      c = '0;
      c.dir = dir_e'(j % 2);
      c.m = M_W'(SIZES[j]);
      c.k = K_W'(1 + draw(int'(c.m) < K_MAX ? int'(c.m) : K_MAX));
      c.jobnum = JOBNUM_W'(draw(256));
      case (j / 2)
        0: c.out_shift = 8'(draw(30));
        1: c.out_shift = 8'(-draw(30));
        2: c.out_shift = draw(2) == 0 ? 8'sd127 : -8'sd128;
        default: c.out_shift = 8'(draw(256));
      endcase
      cfg[j] = c;
      job_cfg[j] = c;
    end
    for (int k = 0; k < K_MAX; k++) begin
      exp_sat[k] = 0;
      got_sat[k] = 0;
    end
    exp_dl_sat = 0;
    got_dl_sat = 0;
    for (int c = 0; c < int'(COVER_COUNT); c++) begin
      covered[c] = 0;
    end
    for (int j = 0; j < TEST_JOBS; j++) begin
      exp_out_sat[j] = 1'b0;
      got_out_sat[j] = 1'b0;
    end
    for (int s = 0; s < ARRAY_FILT_LAT; s++) begin
      line[s] = '{valid: 1'b0, dir: DIR_UL, default: '0};
    end
    beats_out = 0;
    markers_out = 0;
    activity_count = 0;
    issued = 0;
    credits = EGRESS_CREDITS;
    credit_returns = 0;
    entries_issued = 0;
    starved_cycles = 0;
    held_empty_cycles = 0;

    rst_n = 1'b0;
    res = '{valid: 1'b0, dir: DIR_UL, default: '0};
    mant_tready = 1'b0;
    mlyr_tready = 1'b0;
    for (int c = 0; c < RESET_CYCLES; c++) begin
      @(posedge clk);
      if (c > 0 && (mant_tvalid || mlyr_tvalid)) begin
        $fatal(1, "tb_lm_egress: tvalid high in reset");
      end
      if (c > 0 && (stat_valid || stream_done_valid || activity_valid || credit)) begin
        $fatal(1, "tb_lm_egress: job event in reset");
      end
    end
    rst_n <= 1'b1;

    for (cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      // Phases: full rate, outputs held off at full rate, output stalls, random
      full_rate = (cycle / 1000) % 5 == 0 && issued < target;
      case ((cycle / 1000) % 5)
        0: begin
          issue_percent = 100;
          ready_percent = 100;
        end
        1: begin
          issue_percent = 100;
          ready_percent = 0;
        end
        2: begin
          issue_percent = 90;
          ready_percent = 10;
        end
        3: begin
          issue_percent = 60;
          ready_percent = 70;
        end
        default: begin
          issue_percent = 30;
          ready_percent = 100;
        end
      endcase

      @(posedge clk);

      // Outputs at this edge. The stream done event is registered, so it reports a marker that
      // left the FIFO one edge earlier, ahead of the beat that may leave at this edge.
      if (stream_done_valid) begin
        beat_t b;
        if (exp_q.size() == 0 || !exp_q[0].marker || exp_q[0].job != int'(stream_done_job)) begin
          $fatal(1, "tb_lm_egress: stream done of job %0d out of order", stream_done_job);
        end
        b = exp_q.pop_front();
        markers_out++;
      end
      if (mlyr_tvalid && mlyr_tready) begin
        check_beat(DIR_UL, {(ANT_DATA_W - LYR_DATA_W)'(0), mlyr_tdata}, mlyr_tlast, mlyr_tuser);
      end
      if (mant_tvalid && mant_tready) begin
        check_beat(DIR_DL, mant_tdata, mant_tlast, mant_tuser);
      end
      for (int k = 0; k < K_MAX; k++) begin
        got_sat[k] += longint'(cnt_sat[k]);
      end
      got_dl_sat += longint'(cnt_dl_sat);
      if (stat_valid) begin
        stat_flags_t others;
        others = stat_flags;
        others.out_sat = 1'b0;
        if (!stat_flags.out_sat || others != '0) begin
          $fatal(1, "tb_lm_egress: status flags %b", stat_flags);
        end
        got_out_sat[int'(stat_job)] = 1'b1;
      end
      activity_count += int'(activity_valid);
      if (credit) take_credit();

      // Latency of the first entry, which finds the FIFO empty and the output ready
      if (res.valid && makes_entry(res) && first_entry_cycle < 0) begin
        first_entry_cycle = cycle;
      end
      if (credit && first_credit_cycle < 0) begin
        first_credit_cycle = cycle;
        if (first_credit_cycle - first_entry_cycle != CREDIT_LAT) begin
          $fatal(1, "tb_lm_egress: first credit %0d cycles after its result, expected %0d",
                 first_credit_cycle - first_entry_cycle, CREDIT_LAT);
        end
      end

      // Array stand-in: a result that makes an entry issues only with a credit
      res <= line[ARRAY_FILT_LAT-1];
      if (line[ARRAY_FILT_LAT-1].valid) begin
        expect_result(line[ARRAY_FILT_LAT-1]);
      end
      for (int s = ARRAY_FILT_LAT - 1; s > 0; s--) begin
        line[s] = line[s-1];
      end
      line[0] = '{valid: 1'b0, dir: DIR_UL, default: '0};
      if (issue_q.size() == 0 && issued < target && draw(100) < issue_percent) begin
        issue_re();
        issued++;
      end
      if (issue_q.size() != 0) begin
        if (!makes_entry(issue_q[0])) begin
          line[0] = issue_q.pop_front();
        end else if (credits > 0) begin
          credits--;
          entries_issued++;
          line[0] = issue_q.pop_front();
        end else if (full_rate && cycle % 1000 >= WARMUP) begin
          starved_cycles++;
        end
      end
      if (credits == 0 && ready_percent == 0) begin
        held_empty_cycles++;
      end
      mant_tready <= draw(100) < ready_percent;
      mlyr_tready <= draw(100) < ready_percent;

      if (issued >= target && exp_q.size() == 0 && issue_q.size() == 0) begin
        bit idle;
        idle = 1'b1;
        for (int s = 0; s < ARRAY_FILT_LAT; s++) begin
          if (line[s].valid) idle = 1'b0;
        end
        if (idle) break;
      end
    end
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "tb_lm_egress: watchdog, %0d beats left", exp_q.size());
    end

    repeat (8) begin
      @(posedge clk);
      for (int k = 0; k < K_MAX; k++) begin
        got_sat[k] += longint'(cnt_sat[k]);
      end
      got_dl_sat += longint'(cnt_dl_sat);
      activity_count += int'(activity_valid);
      if (credit) take_credit();
      if (stat_valid) got_out_sat[int'(stat_job)] = 1'b1;
      if (mant_tvalid || mlyr_tvalid) begin
        $fatal(1, "tb_lm_egress: beat after the last result");
      end
    end

    for (int k = 0; k < K_MAX; k++) begin
      if (got_sat[k] != exp_sat[k]) begin
        $fatal(1, "tb_lm_egress: layer %0d saturations %0d, expected %0d", k, got_sat[k],
               exp_sat[k]);
      end
    end
    if (got_dl_sat != exp_dl_sat) begin
      $fatal(1, "tb_lm_egress: downlink saturations %0d, expected %0d", got_dl_sat, exp_dl_sat);
    end
    for (int j = 0; j < TEST_JOBS; j++) begin
      if (got_out_sat[j] != exp_out_sat[j]) begin
        $fatal(1, "tb_lm_egress: job %0d out_sat %0b, expected %0b", j, got_out_sat[j],
               exp_out_sat[j]);
      end
    end
    if (activity_count != beats_out) begin
      $fatal(1, "tb_lm_egress: %0d activity events for %0d beats", activity_count, beats_out);
    end
    if (credit_returns != beats_out + markers_out || credit_returns != entries_issued
        || credits != EGRESS_CREDITS) begin
      $fatal(1, "tb_lm_egress: %0d credits back for %0d entries issued, %0d beats and %0d markers",
             credit_returns, entries_issued, beats_out, markers_out);
    end
    if (starved_cycles != 0) begin
      $fatal(1, "tb_lm_egress: out of credits in %0d cycles at full rate", starved_cycles);
    end
    if (held_empty_cycles == 0) begin
      $fatal(1, "tb_lm_egress: the held-off outputs never used up the credits");
    end
    for (int c = 0; c < int'(COVER_COUNT); c++) begin
      cover_e item;
      item = cover_e'(c);
      if (covered[c] == 0) begin
        $fatal(1, "tb_lm_egress: case %0s never reached", item.name());
      end
    end
    $display(
        "tb_lm_egress: uplink lanes %0d right shift, %0d left shift, saturation %0d high %0d low",
        covered[COVER_UL_RIGHT], covered[COVER_UL_LEFT], covered[COVER_UL_SAT_HIGH],
        covered[COVER_UL_SAT_LOW]);
    $display("tb_lm_egress: uplink gains %0d zero, %0d 2^15, %0d 2^16-1",
             covered[COVER_UL_GAIN_ZERO], covered[COVER_UL_GAIN_HALF], covered[COVER_UL_GAIN_FULL]);
    $display("tb_lm_egress: %0d REs, %0d beats, %0d markers, %0d downlink saturations", issued,
             beats_out, markers_out, got_dl_sat);
    $display("tb_lm_egress: %0d credits returned, %0d cycles held off with every credit spent",
             credit_returns, held_empty_cycles);
    $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
