// lm_wbuild_post on G^-1 from the reference model, checking the operand words and exponents

module tb_lm_wbuild_post;
  import lm_pkg::*;
  import lm_wbuild_pkg::*;

  localparam int H_SIZE = M_MAX * K_MAX * 2;
  localparam int OPD_SIZE = K_MAX * K_MAX * 2;
  localparam int RANDOM_BLOCKS = 60;
  localparam int STREAM_BLOCKS = 16;
  localparam int THROUGHPUT_LIMIT = 240;
  localparam int MAX_CYCLES = 200000;
  localparam int MAX_REPORTS = 10;

  import "DPI-C" function void tb_wbp_block(
    input shortint h[H_SIZE],
    input int m,
    input int k,
    input int dir,
    input int alg,
    input int unsigned noise_var,
    input int unsigned reg_term,
    input int poison,
    output int unsigned ginv[TRI*2],
    output int s,
    output int unsigned dead_mask,
    output int retries,
    output int failed,
    output shortint hi[OPD_SIZE],
    output shortint lo[OPD_SIZE],
    output int e[K_MAX]
  );

  import "DPI-C" function void tb_wbp_spread(
    input shortint h[H_SIZE],
    input int m,
    input int k,
    input int s,
    input int unsigned live,
    input int unsigned ginv[TRI*2],
    output int unsigned w[K_MAX],
    output int unsigned spread_sq[K_MAX]
  );

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic [JOBS-1:0] job_cancel = '0;
  logic inv_valid = 1'b0;
  logic inv_ready;
  logic inv_first = 1'b0;
  logic inv_last = 1'b0;
  blk_info_t inv_info = '0;
  cplx_fp_t inv_data = '0;
  logic operand_wen;
  logic [OPERAND_ADDR_W-1:0] operand_waddr;
  cplx16_t [K_MAX-1:0] operand_wdata;
  logic operand_free_valid = 1'b0;
  logic operand_free_bank = 1'b0;
  logic blk_valid;
  logic blk_ready = 1'b0;
  wb_ctx_t blk_ctx;
  wb_post_t blk_post;
  logic blk_operand_bank;
  logic w_valid = 1'b0;
  logic w_take;
  logic [K_MAX-1:0][FP_W-1:0] w_data = '0;

  lm_wbuild_post u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_job_cancel        (job_cancel),
      .i_inv_valid         (inv_valid),
      .o_inv_ready         (inv_ready),
      .i_inv_first         (inv_first),
      .i_inv_last          (inv_last),
      .i_inv_info          (inv_info),
      .i_inv_data          (inv_data),
      .i_w_valid           (w_valid),
      .o_w_take            (w_take),
      .i_w                 (w_data),
      .o_operand_wen       (operand_wen),
      .o_operand_waddr     (operand_waddr),
      .o_operand_wdata     (operand_wdata),
      .i_operand_free_valid(operand_free_valid),
      .i_operand_free_bank (operand_free_bank),
      .o_blk_valid         (blk_valid),
      .i_blk_ready         (blk_ready),
      .o_blk_ctx           (blk_ctx),
      .o_blk_post          (blk_post),
      .o_blk_operand_bank  (blk_operand_bank)
  );

  // Blocks and their expected results
  int unsigned blk_ginv[RANDOM_BLOCKS+STREAM_BLOCKS][TRI*2];
  shortint blk_hi[RANDOM_BLOCKS+STREAM_BLOCKS][OPD_SIZE];
  shortint blk_lo[RANDOM_BLOCKS+STREAM_BLOCKS][OPD_SIZE];
  int blk_e[RANDOM_BLOCKS+STREAM_BLOCKS][K_MAX];
  blk_info_t blk_info[RANDOM_BLOCKS+STREAM_BLOCKS];
  dir_e blk_dir[RANDOM_BLOCKS+STREAM_BLOCKS];
  int blk_k[RANDOM_BLOCKS+STREAM_BLOCKS];
  int unsigned blk_w[RANDOM_BLOCKS+STREAM_BLOCKS][K_MAX];
  int unsigned blk_spread[RANDOM_BLOCKS+STREAM_BLOCKS][K_MAX];
  int unsigned blk_live[RANDOM_BLOCKS+STREAM_BLOCKS];
  int spread_checked = 0;

  function automatic int tri_index(input int row, input int col);
    return row * K_MAX - (row * (row - 1)) / 2 + (col - row);
  endfunction

  task automatic make_block(input int b, input bit full);
    shortint h[H_SIZE];
    int m, k, amp, s, retries, failed, alg;
    int unsigned dead_mask, noise_var, reg_term;
    int   poison;
    dir_e dir;
    m = full ? M_MAX : $urandom_range(1, M_MAX);
    k = full ? K_MAX : $urandom_range(1, K_MAX);
    dir = dir_e'($urandom_range(1));
    alg = $urandom_range(2);
    noise_var = $urandom_range(3) == 0 ? 0 : $urandom_range(1 << 20);
    reg_term = $urandom_range(1 << 16);
    poison = int'(!full && $urandom_range(14) == 0);
    amp = 1 << $urandom_range(4, 15);
    for (int a = 0; a < M_MAX; a++) begin
      for (int j = 0; j < K_MAX; j++) begin
        h[2*(a*K_MAX+j)]   = shortint'($urandom_range(2 * amp - 1) - amp);
        h[2*(a*K_MAX+j)+1] = shortint'($urandom_range(2 * amp - 1) - amp);
      end
    end
    // A dead layer now and then, and a nearly dependent pair
    if (!full && $urandom_range(7) == 0) begin
      int j;
      j = $urandom_range(K_MAX - 1);
      for (int a = 0; a < M_MAX; a++) begin
        h[2*(a*K_MAX+j)]   = 0;
        h[2*(a*K_MAX+j)+1] = 0;
      end
    end
    if (k > 1 && $urandom_range(5) == 0) begin
      for (int a = 0; a < M_MAX; a++) begin
        h[2*(a*K_MAX+1)]   = shortint'(int'(h[2*(a*K_MAX)]) + int'($urandom_range(2)) - 1);
        h[2*(a*K_MAX+1)+1] = shortint'(int'(h[2*(a*K_MAX)+1]) + int'($urandom_range(2)) - 1);
      end
    end
    tb_wbp_block(h, m, k, int'(dir), alg, noise_var, reg_term, poison, blk_ginv[b], s, dead_mask,
                 retries, failed, blk_hi[b], blk_lo[b], blk_e[b]);
    blk_info[b] = '0;
    blk_info[b].cfg.dir = dir;
    blk_info[b].cfg.alg = alg_e'(alg);
    blk_info[b].cfg.m = M_W'(m);
    blk_info[b].cfg.k = K_W'(k);
    blk_info[b].cfg.load.noise_var = noise_var;
    blk_info[b].cfg.load.reg_term = reg_term;
    blk_info[b].job = JOB_W'(b % JOBS);
    blk_info[b].poison = poison != 0;
    blk_info[b].s = NORM_W'(s);
    blk_info[b].dead_mask = K_MAX'(dead_mask);
    blk_info[b].retries = 2'(retries);
    blk_info[b].failed = failed != 0;
    blk_dir[b] = dir;
    blk_k[b] = k;
    blk_live[b] = 0;
    for (int j = 0; j < k; j++) begin
      if (!dead_mask[j] && failed == 0 && poison == 0) blk_live[b][j] = 1'b1;
    end
    tb_wbp_spread(h, m, k, s, blk_live[b], blk_ginv[b], blk_w[b], blk_spread[b]);
  endtask

  // Operand words, 32 per block in order
  int words_seen = 0;
  int blocks_seen = 0;
  int errors = 0;
  int checked_words = 0;
  int take_cycle[$];
  int release_at[$];
  logic release_bank[$];
  bit stall = 1'b1;

  always @(posedge clk) begin
    if (rst_n && operand_wen) begin
      int b, j, hi;
      b  = words_seen / 32;
      j  = int'(operand_waddr[KIDX_W-1:0]);
      hi = int'(operand_waddr[KIDX_W]);
      if (j != (words_seen % 32) / 2 || hi != words_seen % 2) begin
        $error("cycle %0d: operand write %0d of block %0d to index %0d hi %0d", cycle, words_seen,
               b, j, hi);
        errors++;
      end
      for (int n = 0; n < K_MAX; n++) begin
        shortint want_re, want_im;
        want_re = hi != 0 ? blk_hi[b][2*(n*K_MAX+j)] : blk_lo[b][2*(n*K_MAX+j)];
        want_im = hi != 0 ? blk_hi[b][2*(n*K_MAX+j)+1] : blk_lo[b][2*(n*K_MAX+j)+1];
        if (operand_wdata[n].re !== want_re || operand_wdata[n].im !== want_im) begin
          if (errors < MAX_REPORTS) begin
            $error("block %0d %s layer %0d step %0d %s: %0d %0d, expected %0d %0d", b,
                   blk_dir[b] == DIR_UL ? "uplink" : "downlink", n, j, hi != 0 ? "hi" : "lo",
                   operand_wdata[n].re, operand_wdata[n].im, want_re, want_im);
          end
          errors++;
        end
      end
      words_seen++;
      checked_words++;
    end

    if (rst_n && blk_valid && blk_ready) begin
      int b;
      b = blocks_seen;
      if (words_seen != 32 * (b + 1)) begin
        $error("block %0d handed over after %0d operand words", b, words_seen);
        errors++;
      end
      if (blk_ctx.info != blk_info[b] || blk_ctx.dir != blk_dir[b]) begin
        $error("block %0d: context of another block", b);
        errors++;
      end
      for (int n = 0; n < K_MAX; n++) begin
        bit nonzero;
        nonzero = 1'b0;
        for (int j = 0; j < K_MAX; j++) begin
          if (blk_hi[b][2*(n*K_MAX+j)] != 0 || blk_hi[b][2*(n*K_MAX+j)+1] != 0
              || blk_lo[b][2*(n*K_MAX+j)] != 0 || blk_lo[b][2*(n*K_MAX+j)+1] != 0) begin
            nonzero = 1'b1;
          end
        end
        if (blk_post.nonzero[n] !== nonzero
            || (nonzero && int'(blk_post.exp_max[n]) - 127 != blk_e[b][n])) begin
          $error("block %0d layer %0d: nonzero %0d exp %0d, expected %0d %0d", b, n,
                 blk_post.nonzero[n], int'(blk_post.exp_max[n]) - 127, nonzero, blk_e[b][n]);
          errors++;
        end
      end
      if (blk_dir[b] == DIR_DL) begin
        for (int n = 0; n < K_MAX; n++) begin
          int unsigned want_gdiag;
          if (!blk_live[b][n]) continue;
          want_gdiag = blk_ginv[b][2*tri_index(n, n)];
          if (blk_post.spread[n] !== blk_spread[b][n] || blk_post.gdiag[n] !== want_gdiag) begin
            $error("block %0d layer %0d: spread %h gdiag %h, expected %h %h", b, n,
                   blk_post.spread[n], blk_post.gdiag[n], blk_spread[b][n], want_gdiag);
            errors++;
          end
          spread_checked++;
        end
      end
      take_cycle.push_back(cycle);
      release_at.push_back(cycle + (stall ? $urandom_range(1, 120) : 20));
      release_bank.push_back(blk_operand_bank);
      blocks_seen++;
    end

    blk_ready <= !stall || $urandom_range(2) != 0;
    operand_free_valid <= 1'b0;
    if (release_at.size() != 0 && release_at[0] <= cycle) begin
      void'(release_at.pop_front());
      operand_free_valid <= 1'b1;
      operand_free_bank  <= release_bank.pop_front();
    end
  end

  // Column weights of the queued downlink blocks, late now and then while stalling
  int w_queue[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (w_valid && w_take) void'(w_queue.pop_front());
      if (w_queue.size() != 0 && !(stall && $urandom_range(3) == 0)) begin
        w_valid <= 1'b1;
        for (int j = 0; j < K_MAX; j++) w_data[j] <= blk_w[w_queue[0]][j];
      end else begin
        w_valid <= 1'b0;
      end
    end
  end

  // Feeder: beats of the queued blocks, with random gaps between beats while stalling
  int feed_queue[$];
  int feed_beat = 0;

  always @(posedge clk) begin
    if (rst_n && !(inv_valid && !inv_ready)) begin
      if (inv_valid) begin
        feed_beat++;
        if (feed_beat == TRI) begin
          feed_beat = 0;
          void'(feed_queue.pop_front());
        end
      end
      if (feed_queue.size() != 0 && !(stall && $urandom_range(9) == 0)) begin
        int b;
        b = feed_queue[0];
        inv_valid <= 1'b1;
        inv_first <= feed_beat == 0;
        inv_last <= feed_beat == TRI - 1;
        inv_info <= blk_info[b];
        inv_data.re <= blk_ginv[b][2*feed_beat];
        inv_data.im <= blk_ginv[b][2*feed_beat+1];
      end else begin
        inv_valid <= 1'b0;
      end
    end
  end

  initial begin
    string name;
    int seed;
    int worst_gap;
    if (!$value$plusargs("name=%s", name)) name = "wbpost_random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int b = 0; b < RANDOM_BLOCKS; b++) begin
      wait (feed_queue.size() < 2);
      make_block(b, 1'b0);
      if (blk_dir[b] == DIR_DL) w_queue.push_back(b);
      feed_queue.push_back(b);
    end
    wait (blocks_seen == RANDOM_BLOCKS);

    stall = 1'b0;
    for (int b = RANDOM_BLOCKS; b < RANDOM_BLOCKS + STREAM_BLOCKS; b++) begin
      wait (feed_queue.size() < 2);
      make_block(b, 1'b1);
      if (blk_dir[b] == DIR_DL) w_queue.push_back(b);
      feed_queue.push_back(b);
    end
    wait (blocks_seen == RANDOM_BLOCKS + STREAM_BLOCKS);
    repeat (200) @(posedge clk);

    // Steady state: skip the first streamed blocks while the pipeline fills
    worst_gap = 0;
    for (int b = RANDOM_BLOCKS + 3; b < RANDOM_BLOCKS + STREAM_BLOCKS; b++) begin
      if (take_cycle[b] - take_cycle[b-1] > worst_gap) worst_gap = take_cycle[b] - take_cycle[b-1];
    end
    if (worst_gap > THROUGHPUT_LIMIT) begin
      $error("a 64x16 block took %0d cycles, limit %0d", worst_gap, THROUGHPUT_LIMIT);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (spread_checked == 0) $fatal(1, "no downlink spread was checked");
    $display("wbpost: %0d blocks, %0d operand words and %0d spreads checked", blocks_seen,
             checked_words, spread_checked);
    $display(
        "wbpost: 64x16 blocks every %0d cycles on average, %0d at most",
        (take_cycle[RANDOM_BLOCKS+STREAM_BLOCKS-1] - take_cycle[RANDOM_BLOCKS+2]) / (STREAM_BLOCKS - 3),
        worst_gap);
    $display("TEST PASSED %s", name);
    $finish;
  end

  // Watchdog
  initial begin
    wait (cycle > MAX_CYCLES);
    $fatal(1, "watchdog: %0d cycles", cycle);
  end

endmodule
