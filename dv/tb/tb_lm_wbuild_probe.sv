// lm_wbuild_probe against sums formed here from the filter rows and H, with an H store stand-in

module tb_lm_wbuild_probe
  import lm_pkg::*;
#(
    parameter int READ_LAT = HRD_LAT
);

  localparam int MAX_BLOCKS = 240;
  localparam int RANDOM_BLOCKS = 200;
  localparam int THROUGHPUT_BLOCKS = 12;
  localparam int THROUGHPUT_LIMIT = 160;
  localparam int MAX_CYCLES = 200000;
  localparam int DIAG_W = 40;
  localparam int INTF_W = 82;
  localparam int ROWPOW_W = 38;
  localparam int WIDE_W = 128;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Random numbers, xorshift with a fixed seed
  int unsigned rng = 32'h2468_ace1;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int rnd_range(input int low, input int high);
    return low + int'(rnd() % $unsigned(high - low + 1));
  endfunction

  // DUT
  logic blk_valid = 1'b0;
  logic blk_ready;
  logic [M_W-1:0] blk_m = '0;
  logic [K_W-1:0] blk_k = '0;
  logic [HSLOT_W-1:0] blk_slot = '0;
  logic row_valid = 1'b0;
  logic row_ready;
  cplx16_t [LANES-1:0] row_data = '0;
  logic hrd_valid;
  logic hrd_ready = 1'b0;
  logic [HSLOT_W-1:0] hrd_slot;
  logic [KIDX_W-1:0] hrd_layer;
  logic hrd_half;
  logic [ANT_DATA_W-1:0] hrd_data = '0;
  logic sum_valid;
  logic sum_ready = 1'b0;
  logic [KIDX_W-1:0] sum_layer;
  logic sum_last;
  logic signed [DIAG_W-1:0] sum_diag_re;
  logic signed [DIAG_W-1:0] sum_diag_im;
  logic [INTF_W-1:0] sum_intf;
  logic [ROWPOW_W-1:0] sum_norm;

  lm_wbuild_probe #(
      .DIAG_W  (DIAG_W),
      .INTF_W  (INTF_W),
      .ROWPOW_W(ROWPOW_W),
      .READ_LAT(READ_LAT)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_blk_valid  (blk_valid),
      .o_blk_ready  (blk_ready),
      .i_blk_m      (blk_m),
      .i_blk_k      (blk_k),
      .i_blk_slot   (blk_slot),
      .i_row_valid  (row_valid),
      .o_row_ready  (row_ready),
      .i_row_data   (row_data),
      .o_hrd_valid  (hrd_valid),
      .i_hrd_ready  (hrd_ready),
      .o_hrd_slot   (hrd_slot),
      .o_hrd_layer  (hrd_layer),
      .o_hrd_half   (hrd_half),
      .i_hrd_data   (hrd_data),
      .o_sum_valid  (sum_valid),
      .i_sum_ready  (sum_ready),
      .o_sum_layer  (sum_layer),
      .o_sum_last   (sum_last),
      .o_sum_diag_re(sum_diag_re),
      .o_sum_diag_im(sum_diag_im),
      .o_sum_intf   (sum_intf),
      .o_sum_norm   (sum_norm)
  );

  // Blocks: filter rows t and H for all 64 antennas and 16 layers, garbage outside M and K
  int nblocks = 0;
  int blk_m_of[MAX_BLOCKS];
  int blk_k_of[MAX_BLOCKS];
  int blk_kind[MAX_BLOCKS];
  shortint t_re[MAX_BLOCKS][K_MAX][M_MAX];
  shortint t_im[MAX_BLOCKS][K_MAX][M_MAX];
  shortint h_re[MAX_BLOCKS][M_MAX][K_MAX];
  shortint h_im[MAX_BLOCKS][M_MAX][K_MAX];

  // Expected sums per block and layer
  longint exp_diag_re[MAX_BLOCKS][K_MAX];
  longint exp_diag_im[MAX_BLOCKS][K_MAX];
  wide_t exp_intf[MAX_BLOCKS][K_MAX];
  longint exp_norm[MAX_BLOCKS][K_MAX];

  // Test mode
  bit throughput_mode = 1'b0;

  function automatic shortint sample (input int kind, input bit outside);
    if (outside) return shortint'(rnd() | 32'h1);
    case (kind)
      0: return shortint'(rnd());
      1: return rnd_range(0, 1) == 1 ? shortint'(-32768) : shortint'(32767);
      2: return shortint'(rnd_range(-300, 300));
      3: return rnd_range(0, 7) == 0 ? shortint'(rnd()) : shortint'(0);
      default: return shortint'(-32768);
    endcase
  endfunction

  // Recipe sums from the definition, antennas a < M and layers j < K only
  task automatic expect_block(input int b);
    int m, k;
    longint cross_re[K_MAX];
    longint cross_im[K_MAX];
    m = blk_m_of[b];
    k = blk_k_of[b];
    for (int row = 0; row < k; row++) begin
      wide_t  intf;
      longint norm;
      for (int j = 0; j < k; j++) begin
        cross_re[j] = 0;
        cross_im[j] = 0;
        for (int a = 0; a < m; a++) begin
          longint tr, ti, hr, hi;
          tr = longint'(t_re[b][row][a]);
          ti = longint'(t_im[b][row][a]);
          hr = longint'(h_re[b][a][j]);
          hi = longint'(h_im[b][a][j]);
          cross_re[j] += tr * hr - ti * hi;
          cross_im[j] += tr * hi + ti * hr;
        end
      end
      intf = '0;
      for (int j = 0; j < k; j++) begin
        wide_t wr, wi;
        if (j == row) continue;
        wr = wide_t'(cross_re[j]);
        wi = wide_t'(cross_im[j]);
        intf += wr * wr + wi * wi;
      end
      norm = 0;
      for (int a = 0; a < m; a++) begin
        norm += longint'(t_re[b][row][a]) * longint'(t_re[b][row][a])
            + longint'(t_im[b][row][a]) * longint'(t_im[b][row][a]);
      end
      exp_diag_re[b][row] = cross_re[row];
      exp_diag_im[b][row] = cross_im[row];
      exp_intf[b][row] = intf;
      exp_norm[b][row] = norm;
    end
  endtask

  task automatic add_block(input int m, input int k, input int kind);
    int b;
    b = nblocks;
    blk_m_of[b] = m;
    blk_k_of[b] = k;
    blk_kind[b] = kind;
    for (int row = 0; row < K_MAX; row++) begin
      for (int a = 0; a < M_MAX; a++) begin
        t_re[b][row][a] = sample (kind, a >= m);
        t_im[b][row][a] = sample (kind, a >= m);
      end
    end
    for (int a = 0; a < M_MAX; a++) begin
      for (int j = 0; j < K_MAX; j++) begin
        h_re[b][a][j] = sample (kind, a >= m || j >= k);
        h_im[b][a][j] = sample (kind, a >= m || j >= k);
      end
    end
    expect_block(b);
    nblocks++;
  endtask

  function automatic int halves_of(input int b);
    return blk_m_of[b] > LANES ? 2 : 1;
  endfunction

  // Test plan
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng = 32'h2468_ace1 ^ (seed * 32'h9e37_79b9);
    throughput_mode = $test$plusargs("throughput");
    if (throughput_mode) begin
      for (int i = 0; i < THROUGHPUT_BLOCKS; i++) add_block(64, 16, 0);
    end else begin
      // Corners first: the largest and smallest shapes, K = M, full-scale samples
      add_block(64, 16, 1);
      add_block(8, 1, 0);
      add_block(8, 8, 1);
      add_block(64, 1, 0);
      add_block(32, 16, 0);
      add_block(40, 13, 3);
      add_block(16, 16, 4);
      add_block(64, 16, 4);
      while (nblocks < RANDOM_BLOCKS) begin
        int m, k;
        m = 8 * rnd_range(1, 8);
        k = rnd_range(1, m < K_MAX ? m : K_MAX);
        add_block(m, k, rnd_range(0, 3));
      end
    end
    $display("plan: %0d blocks, H store read latency %0d cycles", nblocks, READ_LAT);
  end

  // H store stand-in: slot s holds the H of the last block started in it, and a read returns
  // READ_LAT cycles after its grant. Other cycles carry garbage, so a probe that takes the word
  // a cycle early or late sums garbage.
  int slot_block[HSLOTS];
  bit blk_done[MAX_BLOCKS];
  bit h_read_seen[MAX_BLOCKS][K_MAX][HALVES];
  int h_reads[MAX_BLOCKS];
  logic ret_valid[READ_LAT-1];
  logic [ANT_DATA_W-1:0] ret_data[READ_LAT-1];
  int grant_gaps = 0;

  function automatic logic [ANT_DATA_W-1:0] h_word(input int b, input int j, input int half);
    logic [ANT_DATA_W-1:0] d;
    for (int n = 0; n < LANES; n++) begin
      d[32*n+:16] = h_re[b][LANES*half+n][j];
      d[32*n+16+:16] = h_im[b][LANES*half+n][j];
    end
    return d;
  endfunction

  function automatic logic [ANT_DATA_W-1:0] garbage_word();
    logic [ANT_DATA_W-1:0] d;
    for (int n = 0; n < LANES; n++) d[32*n+:32] = rnd();
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hrd_ready <= 1'b0;
      for (int i = 0; i < READ_LAT - 1; i++) ret_valid[i] <= 1'b0;
    end else begin
      logic [ANT_DATA_W-1:0] word;
      hrd_ready <= throughput_mode || rnd_range(0, 9) < 6;
      if (hrd_valid && !hrd_ready) grant_gaps++;
      word = garbage_word();
      if (hrd_valid && hrd_ready) begin
        int b;
        b = slot_block[hrd_slot];
        if (b < 0) $fatal(1, "cycle %0d: H read of empty slot %0d", cycle, hrd_slot);
        if (int'(hrd_layer) >= blk_k_of[b] || int'(hrd_half) >= halves_of(b)) begin
          $fatal(1, "cycle %0d: block %0d (M %0d K %0d) reads layer %0d half %0d", cycle, b,
                 blk_m_of[b], blk_k_of[b], hrd_layer, hrd_half);
        end
        if (h_read_seen[b][hrd_layer][hrd_half])
          $fatal(
              1,
              "cycle %0d: block %0d reads layer %0d half %0d twice",
              cycle,
              b,
              hrd_layer,
              hrd_half
          );
        h_read_seen[b][hrd_layer][hrd_half] = 1'b1;
        h_reads[b]++;
        word = h_word(b, int'(hrd_layer), int'(hrd_half));
      end
      hrd_data <= ret_valid[READ_LAT-2] ? ret_data[READ_LAT-2] : garbage_word();
      for (int i = READ_LAT - 2; i > 0; i--) begin
        ret_valid[i] <= ret_valid[i-1];
        ret_data[i]  <= ret_data[i-1];
      end
      ret_valid[0] <= hrd_valid && hrd_ready;
      ret_data[0]  <= word;
    end
  end

  // Block starts, in order with random gaps
  int blk_next = 0;
  int blk_gap = 0;
  int blk_stalls = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (blk_valid && !blk_ready) blk_stalls++;
      if (blk_valid && blk_ready) begin
        blk_valid <= 1'b0;
        blk_gap   <= throughput_mode ? 0 : (rnd_range(0, 3) == 0 ? rnd_range(1, 40) : 0);
      end else if (!blk_valid && blk_next < nblocks) begin
        if (blk_gap > 0) begin
          blk_gap <= blk_gap - 1;
        end else begin
          int b, s;
          b = blk_next;
          s = b % HSLOTS;
          if (slot_block[s] >= 0 && !blk_done[slot_block[s]])
            $fatal(1, "cycle %0d: slot %0d still held by block %0d", cycle, s, slot_block[s]);
          slot_block[s] = b;
          blk_valid <= 1'b1;
          blk_m <= M_W'(blk_m_of[b]);
          blk_k <= K_W'(blk_k_of[b]);
          blk_slot <= HSLOT_W'(s);
          blk_next <= blk_next + 1;
        end
      end
    end
  end

  // Row words (k, h) in order, lanes at or beyond M holding garbage
  int row_block = 0;
  int row_layer = 0;
  int row_half = 0;
  int row_stalls = 0;
  int row_last_cycle [MAX_BLOCKS];

  function automatic cplx16_t [LANES-1:0] row_word(input int b, input int k, input int half);
    cplx16_t [LANES-1:0] d;
    for (int n = 0; n < LANES; n++) begin
      d[n].re = t_re[b][k][LANES*half+n];
      d[n].im = t_im[b][k][LANES*half+n];
    end
    return d;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit advance;
      advance = !row_valid;
      if (row_valid && !row_ready) row_stalls++;
      if (row_valid && row_ready) begin
        advance = 1'b1;
        if (row_layer == blk_k_of[row_block] - 1 && row_half == halves_of(row_block) - 1)
          row_last_cycle[row_block] = cycle;
        if (row_half < halves_of(row_block) - 1) begin
          row_half = row_half + 1;
        end else begin
          row_half = 0;
          if (row_layer < blk_k_of[row_block] - 1) begin
            row_layer = row_layer + 1;
          end else begin
            row_layer = 0;
            row_block = row_block + 1;
          end
        end
      end
      if (advance) begin
        if (row_block < nblocks && (throughput_mode || rnd_range(0, 3) != 0)) begin
          row_valid <= 1'b1;
          row_data  <= row_word(row_block, row_layer, row_half);
        end else begin
          row_valid <= 1'b0;
          row_data  <= row_word(rnd_range(0, nblocks - 1), rnd_range(0, 15), rnd_range(0, 1));
        end
      end
    end
  end

  // Sums against the expected values
  int sum_block = 0;
  int sum_row = 0;
  int sum_stalls = 0;
  int sum_hold = 0;
  int long_stalls = 0;
  int done_cycle[MAX_BLOCKS];
  int latency_min = MAX_CYCLES;
  int latency_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_ready <= 1'b0;
    end else begin
      // Now and then a long stall, so the output FIFO fills and the probe must hold back rows
      if (sum_hold > 0) begin
        sum_ready <= 1'b0;
        sum_hold  <= sum_hold - 1;
      end else if (!throughput_mode && rnd_range(0, 199) == 0) begin
        sum_ready <= 1'b0;
        sum_hold  <= rnd_range(20, 120);
        long_stalls++;
      end else begin
        sum_ready <= throughput_mode || rnd_range(0, 3) != 0;
      end
      if (sum_valid && !sum_ready) sum_stalls++;
      if (sum_valid && sum_ready) begin
        int b, k;
        wide_t got_intf;
        b = sum_block;
        k = sum_row;
        if (b >= nblocks) $fatal(1, "cycle %0d: sum with no block due", cycle);
        got_intf = wide_t'({1'b0, sum_intf});
        if (int'(sum_layer) != k || sum_last != (k == blk_k_of[b] - 1)
            || longint'(sum_diag_re) != exp_diag_re[b][k]
            || longint'(sum_diag_im) != exp_diag_im[b][k] || got_intf != exp_intf[b][k]
            || longint'(sum_norm) != exp_norm[b][k]) begin
          $display("got  layer %0d last %0b diag %0d %0d intf %0d norm %0d", sum_layer, sum_last,
                   sum_diag_re, sum_diag_im, got_intf, sum_norm);
          $display("want layer %0d last %0b diag %0d %0d intf %0d norm %0d", k,
                   k == blk_k_of[b] - 1, exp_diag_re[b][k], exp_diag_im[b][k], exp_intf[b][k],
                   exp_norm[b][k]);
          $fatal(1, "cycle %0d: block %0d (M %0d K %0d kind %0d) layer %0d differs", cycle, b,
                 blk_m_of[b], blk_k_of[b], blk_kind[b], k);
        end
        if (k == blk_k_of[b] - 1) begin
          if (h_reads[b] != blk_k_of[b] * halves_of(b))
            $fatal(
                1, "block %0d: %0d H reads, expected %0d", b, h_reads[b], blk_k_of[b] * halves_of(b)
            );
          blk_done[b]   = 1'b1;
          done_cycle[b] = cycle;
          if (cycle - row_last_cycle[b] > latency_max) latency_max = cycle - row_last_cycle[b];
          if (cycle - row_last_cycle[b] < latency_min) latency_min = cycle - row_last_cycle[b];
          sum_block = b + 1;
          sum_row   = 0;
        end else begin
          sum_row = k + 1;
        end
      end
    end
  end

  // Every case of the plan must have happened, or the run proves nothing about it
  task automatic check_coverage();
    int k1, k16, m8, m64, k_eq_m, k_partial, one_half, two_halves, full_scale;
    k1 = 0;
    k16 = 0;
    m8 = 0;
    m64 = 0;
    k_eq_m = 0;
    k_partial = 0;
    one_half = 0;
    two_halves = 0;
    full_scale = 0;
    for (int b = 0; b < nblocks; b++) begin
      if (blk_k_of[b] == 1) k1++;
      if (blk_k_of[b] == K_MAX) k16++;
      if (blk_m_of[b] == 8) m8++;
      if (blk_m_of[b] == M_MAX) m64++;
      if (blk_k_of[b] == blk_m_of[b]) k_eq_m++;
      if (blk_k_of[b] % 4 != 0) k_partial++;
      if (halves_of(b) == 1) one_half++;
      else two_halves++;
      if (blk_kind[b] == 1 || blk_kind[b] == 4) full_scale++;
    end
    $display("coverage: K=1 %0d, K=16 %0d, M=8 %0d, M=64 %0d, K=M %0d, K not a multiple of 4 %0d",
             k1, k16, m8, m64, k_eq_m, k_partial);
    $display("coverage: one half %0d, two halves %0d, full scale %0d", one_half, two_halves,
             full_scale);
    $display(
        "coverage: stalls on block starts %0d, rows %0d, sums %0d (%0d long), H grant gaps %0d",
        blk_stalls, row_stalls, sum_stalls, long_stalls, grant_gaps);
    if (k1 == 0 || k16 == 0 || m8 == 0 || m64 == 0 || k_eq_m == 0 || k_partial == 0
        || one_half == 0 || two_halves == 0 || full_scale == 0 || blk_stalls == 0
        || row_stalls == 0 || sum_stalls == 0 || long_stalls == 0 || grant_gaps == 0) begin
      $fatal(1, "a case of the plan did not occur");
    end
  endtask

  function automatic string test_name();
    string name;
    if (!$value$plusargs("name=%s", name)) name = "wbprobe_random";
    return name;
  endfunction

  // Run
  initial begin
    for (int s = 0; s < HSLOTS; s++) slot_block[s] = -1;
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      h_reads[b]  = 0;
      blk_done[b] = 1'b0;
      for (int j = 0; j < K_MAX; j++) begin
        for (int h = 0; h < HALVES; h++) h_read_seen[b][j][h] = 1'b0;
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (sum_block < nblocks) begin
      @(posedge clk);
      if (cycle > MAX_CYCLES)
        $fatal(1, "watchdog: %0d cycles, %0d of %0d blocks done", cycle, sum_block, nblocks);
    end
    repeat (50) @(posedge clk);
    if (sum_valid || hrd_valid) $fatal(1, "traffic after the last block");

    if (throughput_mode) begin
      // Steady state, first and last block left out
      real per_block;
      per_block = real'(done_cycle[nblocks-2] - done_cycle[1]) / real'(nblocks - 3);
      $display("cycles per 64x16 block: %0.1f (limit %0d)", per_block, THROUGHPUT_LIMIT);
      $display("cycles from the last row word of a block to its last sum: %0d to %0d", latency_min,
               latency_max);
      if (per_block > real'(THROUGHPUT_LIMIT))
        $fatal(1, "throughput below one block per %0d cycles", THROUGHPUT_LIMIT);
    end else begin
      check_coverage();
    end
    $display("%0d blocks in %0d cycles", nblocks, cycle);
    $display("TEST PASSED %s", test_name());
    $finish;
  end

endmodule
