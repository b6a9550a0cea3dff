// lm_wbuild_factor against a C++ reference of the factor recipe

module tb_lm_wbuild_factor;
  import lm_pkg::*;

  localparam int DIAG_W = 40;
  localparam int INTF_W = 82;
  localparam int POW_W = 38;
  localparam int RANDOM_BEATS = 20000;
  localparam int STREAM_BLOCKS = 12;
  localparam int THROUGHPUT_LIMIT = 240;
  localparam int MAX_CYCLES = 400000;
  localparam int MAX_REPORTS = 10;

  import "DPI-C" function void tb_wbf_reference(
    input int dir,
    input int live,
    input int unsigned noise_var,
    input int value_exp,
    input longint diag_re,
    input longint diag_im,
    input longint unsigned intf_lo,
    input longint unsigned intf_hi,
    input longint unsigned pow,
    input int faint,
    input int unsigned spread,
    input int unsigned gdiag,
    output int mant,
    output int exp,
    output int weak_layer,
    output int dead_layer,
    output int unsigned value
  );

  import "DPI-C" function int unsigned tb_wbf_spread_limit(
    input longint unsigned pow,
    input int value_exp,
    input int unsigned gdiag
  );

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                     meas_valid = 1'b0;
  logic                     meas_ready;
  logic                     meas_last;
  logic        [KIDX_W-1:0] meas_layer;
  dir_e                     meas_dir;
  logic                     meas_live;
  logic        [      31:0] meas_noise_var;
  logic signed [       7:0] meas_value_exp;
  logic signed [DIAG_W-1:0] meas_diag_re;
  logic signed [DIAG_W-1:0] meas_diag_im;
  logic        [INTF_W-1:0] meas_intf;
  logic        [ POW_W-1:0] meas_pow;
  logic                     meas_faint;
  logic        [  FP_W-1:0] meas_spread;
  logic        [  FP_W-1:0] meas_gdiag;
  logic                     fac_valid;
  logic                     fac_ready;
  logic                     fac_last;
  logic        [KIDX_W-1:0] fac_layer;
  logic        [      23:0] fac_mant;
  logic signed [       9:0] fac_exp;
  logic                     fac_weak;
  logic                     fac_dead;
  logic        [  FP_W-1:0] fac_value;

  lm_wbuild_factor #(
      .DIAG_W(DIAG_W),
      .INTF_W(INTF_W),
      .POW_W (POW_W)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_meas_valid    (meas_valid),
      .o_meas_ready    (meas_ready),
      .i_meas_last     (meas_last),
      .i_meas_layer    (meas_layer),
      .i_meas_dir      (meas_dir),
      .i_meas_live     (meas_live),
      .i_meas_noise_var(meas_noise_var),
      .i_meas_value_exp(meas_value_exp),
      .i_meas_diag_re  (meas_diag_re),
      .i_meas_diag_im  (meas_diag_im),
      .i_meas_intf     (meas_intf),
      .i_meas_pow      (meas_pow),
      .i_meas_faint    (meas_faint),
      .i_meas_spread   (meas_spread),
      .i_meas_gdiag    (meas_gdiag),
      .o_fac_valid     (fac_valid),
      .i_fac_ready     (fac_ready),
      .o_fac_last      (fac_last),
      .o_fac_layer     (fac_layer),
      .o_fac_mant      (fac_mant),
      .o_fac_exp       (fac_exp),
      .o_fac_weak      (fac_weak),
      .o_fac_dead      (fac_dead),
      .o_fac_value     (fac_value)
  );

  // Random numbers
  function automatic logic [127:0] rnd128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Random value of a random bit length up to width. A quarter of the longer ones have their
  // bits below the FP32 significand set to an exact tie, all ones or all zeros.
  function automatic logic [127:0] rnd_wide(input int width);
    int bits;
    int cut;
    int pattern;
    logic [127:0] value;
    bits = $urandom_range(width);
    if (bits == 0) return '0;
    value = rnd128() & ((128'(1) << bits) - 1);
    value[bits-1] = 1'b1;
    pattern = $urandom_range(11);
    if (bits > 25 && pattern < 3) begin
      cut   = bits - 24;
      value = value >> cut << cut;
      if (pattern == 0) value[cut-1] = 1'b1;
      if (pattern == 1) value |= (128'(1) << cut) - 1;
    end
    return value;
  endfunction

  // Expected results, in the order the beats were taken
  typedef struct {
    logic last;
    logic [KIDX_W-1:0] layer;
    int mant;
    int exp;
    int weak_layer;
    int dead_layer;
    int unsigned value;
    int taken;
  } expect_t;

  expect_t expected[$];
  int checked = 0;
  int errors = 0;
  int seen_weak = 0;
  int seen_inf = 0;
  int seen_flush = 0;
  int seen_faint = 0;
  int seen_spread = 0;
  int seen_spread_kept = 0;
  int seen_dead = 0;
  int first_take = -1;
  int first_out = -1;
  int block_done[$];

  always @(posedge clk) begin
    if (rst_n && meas_valid && meas_ready) begin
      expect_t e;
      longint unsigned intf_lo, intf_hi;
      intf_lo = meas_intf[63:0];
      intf_hi = 64'(meas_intf[INTF_W-1:64]);
      tb_wbf_reference(int'(meas_dir), int'(meas_live), meas_noise_var, int'(meas_value_exp),
                       longint'(meas_diag_re), longint'(meas_diag_im), intf_lo, intf_hi,
                       longint'(meas_pow), int'(meas_faint), meas_spread, meas_gdiag, e.mant, e.exp,
                       e.weak_layer, e.dead_layer, e.value);
      if (meas_live && meas_dir == DIR_DL && meas_pow != 0) begin
        int unsigned limit;
        limit = tb_wbf_spread_limit(longint'(meas_pow), int'(meas_value_exp), meas_gdiag);
        if (meas_faint) seen_faint++;
        else if (meas_spread > limit) seen_spread++;
        else if (meas_spread == limit) seen_spread_kept++;
      end
      e.last  = meas_last;
      e.layer = meas_layer;
      e.taken = cycle;
      expected.push_back(e);
      if (first_take < 0) first_take = cycle;
    end
    if (rst_n && fac_valid && fac_ready) begin
      expect_t e;
      if (expected.size() == 0) $fatal(1, "cycle %0d: result without a layer", cycle);
      e = expected.pop_front();
      if (first_out < 0) first_out = cycle;
      if (fac_last !== e.last || fac_layer !== e.layer || fac_mant !== 24'(e.mant)
          || fac_exp !== 10'(e.exp) || fac_weak !== 1'(e.weak_layer)
          || fac_dead !== 1'(e.dead_layer) || fac_value !== e.value) begin
        if (errors < MAX_REPORTS) begin
          $error(
              "cycle %0d: layer %0d last %0d mant %06h exp %0d weak %0d dead %0d value %08h, expected %0d %0d %06h %0d %0d %0d %08h",
              cycle, fac_layer, fac_last, fac_mant, fac_exp, fac_weak, fac_dead, fac_value,
              e.layer, e.last, 24'(e.mant), e.exp, e.weak_layer, e.dead_layer, e.value);
        end
        errors++;
      end
      if (fac_last) block_done.push_back(cycle);
      if (e.weak_layer != 0) seen_weak++;
      if (e.dead_layer != 0) seen_dead++;
      if (e.value == 32'h7f80_0000) seen_inf++;
      if (e.mant != 0 && e.value == 0) seen_flush++;
      checked++;
    end
  end

  // Driver: queued beats, with random gaps and output backpressure in the random part
  typedef struct {
    logic last;
    logic [KIDX_W-1:0] layer;
    dir_e dir;
    logic live;
    logic [31:0] noise_var;
    logic signed [7:0] value_exp;
    logic signed [DIAG_W-1:0] diag_re;
    logic signed [DIAG_W-1:0] diag_im;
    logic [INTF_W-1:0] intf;
    logic [POW_W-1:0] pow;
    logic faint;
    logic [FP_W-1:0] spread;
    logic [FP_W-1:0] gdiag;
  } beat_t;

  beat_t beat_queue[$];
  bit random_part = 1'b1;

  always @(posedge clk) begin
    fac_ready <= !random_part || $urandom_range(3) != 0;
    if (rst_n && !(meas_valid && !meas_ready)) begin
      if (meas_valid) void'(beat_queue.pop_front());
      if (beat_queue.size() != 0 && !(random_part && $urandom_range(3) == 0)) begin
        meas_valid <= 1'b1;
        meas_last <= beat_queue[0].last;
        meas_layer <= beat_queue[0].layer;
        meas_dir <= beat_queue[0].dir;
        meas_live <= beat_queue[0].live;
        meas_noise_var <= beat_queue[0].noise_var;
        meas_value_exp <= beat_queue[0].value_exp;
        meas_diag_re <= beat_queue[0].diag_re;
        meas_diag_im <= beat_queue[0].diag_im;
        meas_intf <= beat_queue[0].intf;
        meas_pow <= beat_queue[0].pow;
        meas_faint <= beat_queue[0].faint;
        meas_spread <= beat_queue[0].spread;
        meas_gdiag <= beat_queue[0].gdiag;
      end else begin
        meas_valid <= 1'b0;
      end
    end
  end

  task automatic send(input int layer, input int layers, input dir_e dir, input logic live);
    beat_t beat;
    int pick;
    beat.last = layer == layers - 1;
    beat.layer = KIDX_W'(layer);
    beat.dir = dir;
    beat.live = live;
    beat.noise_var = $urandom_range(3) == 0 ? '0 : 32'(rnd_wide(32));
    beat.value_exp = $urandom_range(7) == 0 ? 8'($urandom()) : -8'($urandom_range(90));
    beat.diag_im = DIAG_W'(rnd_wide(DIAG_W - 1));
    if ($urandom_range(1) != 0) beat.diag_im = -beat.diag_im;
    beat.diag_re = DIAG_W'(rnd_wide(DIAG_W - 1));
    pick = $urandom_range(11);
    if (pick < 8) beat.diag_im = beat.diag_im >>> $urandom_range(2, 24);
    if (pick == 8) beat.diag_re = -beat.diag_re;
    if (pick == 9) beat.diag_re = $urandom_range(1) != 0 ? '0 : {1'b1, {(DIAG_W - 1) {1'b0}}};

    // A_k = 4 |B_k| is weak, one more is not
    if (pick >= 10) begin
      beat.diag_im = beat.diag_im >>> 3;
      beat.diag_re = 4 * (beat.diag_im < 0 ? -beat.diag_im : beat.diag_im) + DIAG_W'(pick - 10);
    end
    beat.intf = $urandom_range(5) == 0 ? '0 : INTF_W'(rnd_wide(INTF_W));
    beat.pow  = POW_W'(rnd_wide(POW_W));

    // Small powers at the bottom of the exponent range, where the downlink value flushes
    if ($urandom_range(15) == 0) begin
      beat.value_exp = 8'(-128 + $urandom_range(2));
      beat.pow = POW_W'($urandom_range(1, 3));
    end
    if ($urandom_range(15) == 0) beat.pow = '0;

    // Downlink column tests: a faint column now and then, and S_k^2 near its limit, one ulp
    // either side or on it, or anywhere
    beat.faint = $urandom_range(7) == 0;
    beat.gdiag = {1'b0, 8'($urandom_range(90, 160)), 23'($urandom())};
    pick = $urandom_range(4);
    if (pick < 3) begin
      beat.spread = tb_wbf_spread_limit(longint'(beat.pow), int'(beat.value_exp), beat.gdiag);
      if (beat.spread == '0 && pick == 1) begin
        beat.spread = '0;
      end else if (beat.spread[FP_W-2-:8] == '0 || beat.spread[FP_W-2-:8] == '1) begin
        beat.spread = {1'b0, 8'($urandom_range(1, 254)), 23'($urandom())};
      end else begin
        beat.spread = beat.spread + FP_W'(pick) - FP_W'(1);
      end
    end else begin
      beat.spread = {1'b0, 8'($urandom_range(1, 254)), 23'($urandom())};
    end
    beat_queue.push_back(beat);
    wait (beat_queue.size() < 2);
  endtask

  initial begin
    string name;
    int seed;
    int layers;
    int latency;
    int worst_gap;
    if (!$value$plusargs("name=%s", name)) name = "wbfactor_random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random blocks, random gaps and backpressure
    while (checked + expected.size() + beat_queue.size() < RANDOM_BEATS) begin
      dir_e dir;
      logic dead_block;
      layers = $urandom_range(1, K_MAX);
      dir = dir_e'($urandom_range(1));
      dead_block = $urandom_range(15) == 0;
      for (int k = 0; k < layers; k++) begin
        send(k, layers, dir, !dead_block && $urandom_range(7) != 0);
      end
    end
    wait (beat_queue.size() == 0 && expected.size() == 0);
    repeat (10) @(posedge clk);

    // Full blocks back to back, output always ready
    random_part = 1'b0;
    block_done.delete();
    first_take = -1;
    first_out  = -1;
    for (int b = 0; b < STREAM_BLOCKS; b++) begin
      for (int k = 0; k < K_MAX; k++) send(k, K_MAX, dir_e'(b % 2), 1'b1);
    end
    wait (beat_queue.size() == 0 && expected.size() == 0);
    repeat (4) @(posedge clk);

    latency   = first_out - first_take;
    worst_gap = 0;
    for (int b = 1; b < block_done.size(); b++) begin
      if (block_done[b] - block_done[b-1] > worst_gap) worst_gap = block_done[b] - block_done[b-1];
    end
    if (block_done.size() != STREAM_BLOCKS) begin
      $error("%0d of %0d streamed blocks ended", block_done.size(), STREAM_BLOCKS);
      errors++;
    end
    if (worst_gap > THROUGHPUT_LIMIT) begin
      $error("a block took %0d cycles in steady state, limit %0d", worst_gap, THROUGHPUT_LIMIT);
      errors++;
    end
    if (seen_weak == 0 || seen_inf == 0 || seen_flush == 0 || seen_dead == 0 || seen_faint == 0
        || seen_spread == 0 || seen_spread_kept == 0) begin
      $error(
          "special cases not reached: %0d weak, %0d infinite, %0d flushed, %0d dead, %0d faint, %0d over the spread limit, %0d on it",
          seen_weak, seen_inf, seen_flush, seen_dead, seen_faint, seen_spread, seen_spread_kept);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors in %0d layers", errors, checked);
    $display("wbfactor: %0d layers checked, latency %0d cycles, %0d cycles per block streaming",
             checked, latency, worst_gap);
    $display(
        "wbfactor: %0d weak, %0d infinite, %0d flushed, %0d dead, %0d faint, %0d over the spread limit, %0d on it",
        seen_weak, seen_inf, seen_flush, seen_dead, seen_faint, seen_spread, seen_spread_kept);
    $display("TEST PASSED %s", name);
    $finish;
  end

  // Watchdog
  initial begin
    wait (cycle > MAX_CYCLES);
    $fatal(1, "watchdog: %0d cycles", cycle);
  end

endmodule
