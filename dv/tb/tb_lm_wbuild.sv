// lm_wbuild on G^-1 from the reference model, with array, H store, weight store, DMA and grant stand-ins

module tb_lm_wbuild;
  import lm_pkg::*;

  localparam int MAX_CYCLES = 400000;
  localparam int MAX_BLOCKS = 160;
  localparam int H_SIZE = M_MAX * K_MAX * 2;
  localparam int OPD_SIZE = K_MAX * K_MAX * 2;
  localparam int WORD_SIZE = WORDS_PER_BLOCK * LANES * 2;
  localparam int THROUGHPUT_LIMIT = 240;

  // A block commits to the store when the bank is ready and no cancel is seen, and its first
  // word reaches the store this many cycles later
  localparam int COMMIT_TO_WRITE = 12;

  // Reference model, through the glue
  import "DPI-C" function void tb_wb_model_block(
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
    output int e[K_MAX],
    output int unsigned value[K_MAX],
    output int unsigned weak_mask,
    output int unsigned unpowered_mask,
    output shortint words[WORD_SIZE],
    output byte unsigned shift[M_MAX],
    output byte base_exp[K_MAX],
    output int unsigned gain[K_MAX]
  );

  import "DPI-C" function void tb_wb_model_tests(
    input shortint h[H_SIZE],
    input int m,
    input int k,
    input int alg,
    input int unsigned noise_var,
    input int unsigned reg_term,
    output int unsigned bits_mask,
    output int unsigned spread_mask
  );

  import "DPI-C" function void tb_wb_model_norm(
    input shortint h[H_SIZE],
    input int m,
    input int k,
    input int s,
    output int unsigned norm[K_MAX]
  );

  import "DPI-C" function void tb_wb_model_weights(
    input shortint h[H_SIZE],
    input int m,
    input int k,
    input int s,
    input int unsigned live_mask,
    output int unsigned weight[K_MAX]
  );

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Random numbers, xorshift with a fixed seed
  int unsigned rng = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int rnd_range(input int low, input int high);
    return low + int'(rnd() % $unsigned(high - low + 1));
  endfunction

  // Job fields of the plan, sent with every block in its token
  job_cfg_t job_cfg[JOBS];
  job_load_t job_load[JOBS];
  job_addr_t job_addr[JOBS];

  // DUT
  logic [JOBS-1:0] job_cancel = '0;

  logic inv_valid = 1'b0;
  logic inv_ready;
  logic inv_first = 1'b0;
  logic inv_last = 1'b0;
  blk_info_t inv_info = '0;
  cplx_fp_t inv_data = '0;

  logic diag_valid = 1'b0;
  diag_beat_t diag_beat = '0;

  logic bld_req;
  logic [BLD_LEN_W-1:0] bld_len;
  logic bld_grant = 1'b0;
  logic bld_valid, bld_first, bld_high, bld_conj;
  cplx16_t [K_MAX-1:0] bld_row;
  cplx16_t [LANES-1:0] bld_col;
  logic drain_valid, drain_mode;
  logic [KIDX_W-1:0] drain_index;
  logic drain_ret_valid = 1'b0;
  cplx_acc_t [LANES-1:0] drain_ret_data = '0;

  logic hrd_valid;
  logic [HSLOT_W-1:0] hrd_slot;
  logic [KIDX_W-1:0] hrd_layer;
  logic hrd_half;
  logic [ANT_DATA_W-1:0] hrd_data;

  logic wr_valid;
  logic [JOB_W-1:0] wr_job;
  logic [TB_W-1:0] wr_t;
  logic [FB_W-1:0] wr_f;
  logic [WADDR_W-1:0] wr_index;
  logic [ANT_DATA_W-1:0] wr_data;
  logic wr_tb_last;
  logic wr_ready;

  logic rwr_valid;
  logic rwr_ready = 1'b0;
  logic [AXI_ADDR_W-1:0] rwr_addr;
  logic [JOB_W-1:0] rwr_job;
  logic [RECORD_W-1:0] rwr_data;
  logic rwr_done_valid = 1'b0;
  logic [JOB_W-1:0] rwr_done_job = '0;
  logic rwr_done_err = 1'b0;

  logic slot_free_valid;
  logic [HSLOT_W-1:0] slot_free;
  logic blk_done_valid;
  blk_info_t blk_done_info;
  logic wpath_done_valid;
  logic [JOB_W-1:0] wpath_done_job;
  logic stat_valid;
  logic [JOB_W-1:0] stat_job;
  stat_flags_t stat_flags;

  lm_wbuild u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_job_cancel      (job_cancel),
      .i_inv_valid       (inv_valid),
      .o_inv_ready       (inv_ready),
      .i_inv_first       (inv_first),
      .i_inv_last        (inv_last),
      .i_inv_info        (inv_info),
      .i_inv_data        (inv_data),
      .i_diag_valid      (diag_valid),
      .i_diag_beat       (diag_beat),
      .o_bld_req         (bld_req),
      .o_bld_len         (bld_len),
      .i_bld_grant       (bld_grant),
      .o_bld_valid       (bld_valid),
      .o_bld_first       (bld_first),
      .o_bld_high        (bld_high),
      .o_bld_conj        (bld_conj),
      .o_bld_row         (bld_row),
      .o_bld_col         (bld_col),
      .o_drain_valid     (drain_valid),
      .o_drain_mode      (drain_mode),
      .o_drain_index     (drain_index),
      .i_drain_valid     (drain_ret_valid),
      .i_drain_data      (drain_ret_data),
      .o_hrd_valid       (hrd_valid),
      .o_hrd_slot        (hrd_slot),
      .o_hrd_layer       (hrd_layer),
      .o_hrd_half        (hrd_half),
      .i_hrd_data        (hrd_data),
      .o_wr_valid        (wr_valid),
      .o_wr_job          (wr_job),
      .o_wr_t            (wr_t),
      .o_wr_f            (wr_f),
      .o_wr_index        (wr_index),
      .o_wr_data         (wr_data),
      .o_wr_tb_last      (wr_tb_last),
      .i_wr_ready        (wr_ready),
      .o_rwr_valid       (rwr_valid),
      .i_rwr_ready       (rwr_ready),
      .o_rwr_addr        (rwr_addr),
      .o_rwr_job         (rwr_job),
      .o_rwr_data        (rwr_data),
      .i_rwr_done_valid  (rwr_done_valid),
      .i_rwr_done_job    (rwr_done_job),
      .i_rwr_done_err    (rwr_done_err),
      .o_slot_free_valid (slot_free_valid),
      .o_slot_free       (slot_free),
      .o_blk_done_valid  (blk_done_valid),
      .o_blk_done_info   (blk_done_info),
      .o_wpath_done_valid(wpath_done_valid),
      .o_wpath_done_job  (wpath_done_job),
      .o_stat_valid      (stat_valid),
      .o_stat_job        (stat_job),
      .o_stat_flags      (stat_flags)
  );

  // Blocks and what the model expects of them
  int nblocks = 0;
  int blk_job[MAX_BLOCKS];
  int blk_t[MAX_BLOCKS];
  int blk_f[MAX_BLOCKS];
  int blk_slot[MAX_BLOCKS];
  bit blk_last_tb[MAX_BLOCKS];
  bit blk_last_job[MAX_BLOCKS];
  bit blk_poison[MAX_BLOCKS];
  bit blk_cancel_here[MAX_BLOCKS];
  bit blk_cancel_wait[MAX_BLOCKS];
  bit blk_cancel_write[MAX_BLOCKS];
  bit blk_cancelled[MAX_BLOCKS];
  bit blk_rec_err[MAX_BLOCKS];
  bit blk_gaps[MAX_BLOCKS];
  shortint blk_h[MAX_BLOCKS][H_SIZE];
  int unsigned blk_ginv[MAX_BLOCKS][TRI*2];
  int blk_s[MAX_BLOCKS];
  int unsigned blk_dead[MAX_BLOCKS];
  int blk_retries[MAX_BLOCKS];
  int blk_failed[MAX_BLOCKS];
  shortint blk_hi[MAX_BLOCKS][OPD_SIZE];
  shortint blk_lo[MAX_BLOCKS][OPD_SIZE];
  int unsigned blk_value[MAX_BLOCKS][K_MAX];
  int unsigned blk_weak[MAX_BLOCKS];
  int unsigned blk_unpowered[MAX_BLOCKS];
  int unsigned blk_bits_fail[MAX_BLOCKS];
  int unsigned blk_spread_fail[MAX_BLOCKS];
  shortint blk_words[MAX_BLOCKS][WORD_SIZE];
  byte unsigned blk_shift[MAX_BLOCKS][M_MAX];
  byte blk_base[MAX_BLOCKS][K_MAX];
  int unsigned blk_gain[MAX_BLOCKS][K_MAX];
  int unsigned blk_norm[MAX_BLOCKS][K_MAX];
  int unsigned blk_weight[MAX_BLOCKS][K_MAX];

  // Progress of each block through the unit. A block that was started when its job was cancelled
  // is pending until the unit shows whether it was kept (an H read or a store write) or dropped.
  bit blk_started[MAX_BLOCKS];
  bit blk_active[MAX_BLOCKS];
  bit blk_pending[MAX_BLOCKS];
  bit blk_left[MAX_BLOCKS];
  bit blk_wait_fired[MAX_BLOCKS];
  int blk_enter[MAX_BLOCKS];

  // Jobs
  int njobs = 0;
  int job_blocks[JOBS];
  int job_records[JOBS];
  int job_acks[JOBS];
  bit job_last_done[JOBS];
  bit job_wpath[JOBS];
  stat_flags_t job_stat[JOBS];
  bit job_cancelled[JOBS];
  int job_cancel_cycle[JOBS];
  int throughput_job = -1;

  function automatic bit built(input int b);
    return !blk_cancelled[b] && !blk_poison[b] && blk_failed[b] == 0;
  endfunction

  function automatic int halves_of(input int b);
    return job_cfg[blk_job[b]].m > M_W'(LANES) ? 2 : 1;
  endfunction

  // H shared by the blocks of the boundary jobs, and whether the model has a weak edge for them
  bit weak_edge_ul;
  bit weak_edge_dl;
  shortint fixed_h[H_SIZE];

  // Layers the measurement excludes (weak or zero column power) and retry count of the model for
  // one H, without adding a block
  task automatic model_probe(input shortint h[H_SIZE], input int m, input int k, input dir_e dir,
                             input alg_e alg, input int unsigned noise_var,
                             input int unsigned reg_term, output int unsigned excluded,
                             output int retries, output int failed);
    int unsigned ginv[TRI*2];
    shortint hi[OPD_SIZE];
    shortint lo[OPD_SIZE];
    int e[K_MAX];
    int unsigned value[K_MAX];
    shortint words[WORD_SIZE];
    byte unsigned shift[M_MAX];
    byte base_exp[K_MAX];
    int unsigned gain[K_MAX];
    int s;
    int unsigned dead, weak_mask, unpowered;
    tb_wb_model_block(h, m, k, int'(dir), int'(alg), noise_var, reg_term, 0, ginv, s, dead, retries,
                      failed, hi, lo, e, value, weak_mask, unpowered, words, shift, base_exp, gain);
    excluded = weak_mask | unpowered;
  endtask

  // Random H with the last layer at a small amplitude
  task automatic make_fixed_h(input int m, input int k, input int scale, input int weak_scale);
    for (int a = 0; a < M_MAX; a++) begin
      for (int j = 0; j < K_MAX; j++) begin
        int amplitude;
        amplitude = j == k - 1 ? weak_scale : scale;
        fixed_h[(a*K_MAX+j)*2] = shortint'(rnd_range(-amplitude, amplitude));
        fixed_h[(a*K_MAX+j)*2+1] = shortint'(rnd_range(-amplitude, amplitude));
      end
    end
  endtask

  // Largest loading that keeps the last layer live, by bisection on the model. The measurement may
  // not exclude the layer at any loading, and found then stays 0.
  task automatic find_weak_edge(input int m, input int k, input dir_e dir, input alg_e alg,
                                output int unsigned live_load, output int unsigned weak_load,
                                output bit found);
    int unsigned low, high, mid, excluded;
    int retries, failed;
    low = 0;
    high = 32'h7fff_ffff;
    live_load = 0;
    weak_load = 0;
    model_probe(fixed_h, m, k, dir, alg, dir == DIR_UL ? high : 32'd1, dir == DIR_UL ? 32'd0 : high,
                excluded, retries, failed);
    found = excluded[k-1] === 1'b1;
    if (!found) return;
    while (high - low > 1) begin
      mid = low + (high - low) / 2;
      model_probe(fixed_h, m, k, dir, alg, dir == DIR_UL ? mid : 32'd1, dir == DIR_UL ? 32'd0 : mid,
                  excluded, retries, failed);
      if (excluded[k-1]) high = mid;
      else low = mid;
    end
    live_load = low;
    weak_load = high;
  endtask

  // Near-repeated layers 0 and 1 well below the others: search a perturbation for which the
  // decomposition needs exactly the given number of retries. The retry threshold follows the
  // loaded diagonal, so the pair's amplitude picks the attempt that rescues it. At 1/16 of the
  // others the first retry passes, and at 1/4 only the second does.
  task automatic find_retry_h(inout shortint h[H_SIZE], input int m, input int k, input dir_e dir,
                              input alg_e alg, input int unsigned noise_var,
                              input int unsigned reg_term, input int target);
    int unsigned excluded;
    int retries, failed;
    int pair_amplitude;
    pair_amplitude = target == 1 ? 1250 : 5000;
    for (int trial = 0; trial < 50; trial++) begin
      for (int a = 0; a < m; a++) begin
        h[(a*K_MAX)*2]   = shortint'(rnd_range(-pair_amplitude, pair_amplitude));
        h[(a*K_MAX)*2+1] = shortint'(rnd_range(-pair_amplitude, pair_amplitude));
      end
      for (int x = 0; x < 40; x++) begin
        for (int y = 0; y <= x; y++) begin
          for (int a = 0; a < m; a++) begin
            h[(a*K_MAX+1)*2]   = h[(a*K_MAX)*2];
            h[(a*K_MAX+1)*2+1] = h[(a*K_MAX)*2+1];
          end
          h[2] = shortint'(int'(h[0]) + x);
          h[(K_MAX+1)*2+1] = shortint'(int'(h[K_MAX*2+1]) + y);
          model_probe(h, m, k, dir, alg, noise_var, reg_term, excluded, retries, failed);
          if (retries == target && failed == 0) return;
        end
      end
    end
    $fatal(1, "no H found that needs %0d retries", target);
  endtask

  // Layer 1 an exact copy of layer 0 over 2048: search copies that the measurement excludes
  task automatic find_faint_copy_h(inout shortint h[H_SIZE], input int m, input int k,
                                   input dir_e dir, input alg_e alg, input int unsigned noise_var,
                                   input int unsigned reg_term);
    int unsigned excluded;
    int retries, failed;
    for (int trial = 0; trial < 100; trial++) begin
      for (int a = 0; a < m; a++) begin
        for (int c = 0; c < 2; c++) begin
          int base;
          base = rnd_range(-15, 15);
          h[(a*K_MAX)*2+c] = shortint'(2048 * base);
          h[(a*K_MAX+1)*2+c] = shortint'(base);
        end
      end
      model_probe(h, m, k, dir, alg, noise_var, reg_term, excluded, retries, failed);
      if (excluded[1] && failed == 0) return;
    end
    $fatal(1, "no faint copy found that leaves layer 1 excluded");
  endtask

  // Layer 1 an exact copy of layer 0 over a divisor, the other layers random: search amplitudes
  // and copies for a downlink block that the model treats as wanted. Outcome 0 is a copy at its
  // first attempt that only the built-column test excludes, 1 one that only the spread test
  // excludes, and 2 a copy rescued by one retry and kept.
  task automatic find_copy_h(inout shortint h[H_SIZE], input int m, input int k, input alg_e alg,
                             input int unsigned noise_var, input int unsigned reg_term,
                             input int outcome);
    int unsigned excluded, bits_mask, spread_mask;
    int retries, failed;
    int divisor, amplitude;
    for (int trial = 0; trial < 400; trial++) begin
      divisor   = outcome == 2 ? 16 : 1 << rnd_range(0, 10);
      amplitude = 1 << rnd_range(4, 14);
      if (amplitude < divisor) amplitude = divisor;
      for (int a = 0; a < m; a++) begin
        for (int c = 0; c < 2; c++) begin
          int base;
          base = rnd_range(-(amplitude / divisor), amplitude / divisor);
          h[(a*K_MAX)*2+c] = shortint'(divisor * base);
          h[(a*K_MAX+1)*2+c] = shortint'(base);
          for (int j = 2; j < k; j++) begin
            h[(a*K_MAX+j)*2+c] = shortint'(rnd_range(-amplitude, amplitude));
          end
        end
      end
      model_probe(h, m, k, DIR_DL, alg, noise_var, reg_term, excluded, retries, failed);
      if (failed != 0) continue;
      tb_wb_model_tests(h, m, k, int'(alg), noise_var, reg_term, bits_mask, spread_mask);
      if (outcome == 0 && retries == 0 && bits_mask[1] && !spread_mask[1]) return;
      if (outcome == 1 && retries == 0 && spread_mask[1] && !bits_mask[1]) return;
      if (outcome == 2 && retries == 1 && !excluded[1] && excluded == 0) return;
    end
    $fatal(1, "no copy found for outcome %0d", outcome);
  endtask

  // One block: H, the model's view of it, its place in the job
  task automatic add_block(input int job, input int t, input int f, input int kind, input int scale,
                           input bit poison, input bit cancel_here, input bit rec_err,
                           input bit gaps);
    shortint h[H_SIZE];
    int unsigned ginv[TRI*2];
    shortint hi[OPD_SIZE];
    shortint lo[OPD_SIZE];
    int e[K_MAX];
    int unsigned value[K_MAX];
    shortint words[WORD_SIZE];
    byte unsigned shift[M_MAX];
    byte base_exp[K_MAX];
    int unsigned gain[K_MAX];
    int s, retries, failed;
    int unsigned dead, weak_mask, unpowered;
    int b, m, k, amplitude;

    b = nblocks;
    m = int'(job_cfg[job].m);
    k = int'(job_cfg[job].k);

    // Antennas at or beyond M and layers at or beyond K hold garbage, which the unit must ignore
    for (int a = 0; a < M_MAX; a++) begin
      for (int j = 0; j < K_MAX; j++) begin
        amplitude = scale;
        if (kind == 1) amplitude = scale >> (j % 9);
        h[(a*K_MAX+j)*2]   = shortint'(rnd_range(-amplitude, amplitude));
        h[(a*K_MAX+j)*2+1] = shortint'(rnd_range(-amplitude, amplitude));
        if (a >= m || j >= k) begin
          h[(a*K_MAX+j)*2]   = shortint'(rnd());
          h[(a*K_MAX+j)*2+1] = shortint'(rnd());
        end
      end
    end

    // Kind 2: one layer of a single LSB; kind 3: dead layers; kind 4: repeated layers;
    // kind 6 and 7: one and two retries; kind 8: the boundary H
    for (int a = 0; a < m; a++) begin
      if (kind == 2) begin
        h[(a*K_MAX+k-1)*2]   = a == 0 ? shortint'(1) : shortint'(0);
        h[(a*K_MAX+k-1)*2+1] = 0;
      end
      if (kind == 3) begin
        for (int j = 0; j < k; j += 3) begin
          h[(a*K_MAX+j)*2]   = 0;
          h[(a*K_MAX+j)*2+1] = 0;
        end
      end
      if (kind == 4) begin
        for (int j = 1; j < k; j++) begin
          h[(a*K_MAX+j)*2]   = h[a*K_MAX*2];
          h[(a*K_MAX+j)*2+1] = h[a*K_MAX*2+1];
        end
      end
    end

    if (kind == 6 || kind == 7) begin
      find_retry_h(h, m, k, job_cfg[job].dir, job_cfg[job].alg, job_load[job].noise_var,
                   job_load[job].reg_term, kind - 5);
    end
    if (kind == 8) begin
      for (int i = 0; i < H_SIZE; i++) h[i] = fixed_h[i];
    end
    // Kind 9: a faint copy that leaves layer 1 weak or without power
    if (kind == 9) begin
      find_faint_copy_h(h, m, k, job_cfg[job].dir, job_cfg[job].alg, job_load[job].noise_var,
                        job_load[job].reg_term);
    end

    // Kinds 10 to 12: downlink copies for the column tests
    if (kind >= 10 && kind <= 12) begin
      find_copy_h(h, m, k, job_cfg[job].alg, job_load[job].noise_var, job_load[job].reg_term,
                  kind - 10);
    end

    tb_wb_model_block(h, m, k, int'(job_cfg[job].dir), int'(job_cfg[job].alg),
                      job_load[job].noise_var, job_load[job].reg_term, int'(poison), ginv, s, dead,
                      retries, failed, hi, lo, e, value, weak_mask, unpowered, words, shift,
                      base_exp, gain);

    // A poisoned block's G^-1 is undefined
    if (poison) begin
      for (int i = 0; i < TRI * 2; i++) ginv[i] = rnd();
    end

    blk_job[b] = job;
    blk_t[b] = t;
    blk_f[b] = f;
    blk_slot[b] = b % HSLOTS;
    blk_last_tb[b] = f == int'(job_cfg[job].nfb) - 1;
    blk_last_job[b] = blk_last_tb[b] && t == int'(job_cfg[job].ntb) - 1;
    blk_poison[b] = poison;
    blk_cancel_here[b] = cancel_here;
    blk_cancel_wait[b] = 1'b0;
    blk_cancel_write[b] = 1'b0;
    blk_cancelled[b] = 1'b0;
    blk_started[b] = 1'b0;
    blk_active[b] = 1'b0;
    blk_pending[b] = 1'b0;
    blk_left[b] = 1'b0;
    blk_wait_fired[b] = 1'b0;
    blk_enter[b] = -1;
    blk_rec_err[b] = rec_err;
    blk_gaps[b] = gaps;
    blk_h[b] = h;
    blk_ginv[b] = ginv;
    blk_s[b] = s;
    blk_dead[b] = dead;
    blk_retries[b] = retries;
    blk_failed[b] = failed;
    blk_hi[b] = hi;
    blk_lo[b] = lo;
    blk_value[b] = value;
    blk_weak[b] = weak_mask;
    blk_unpowered[b] = unpowered;
    blk_bits_fail[b] = 0;
    blk_spread_fail[b] = 0;
    if (job_cfg[job].dir == DIR_DL && !poison) begin
      tb_wb_model_tests(h, m, k, int'(job_cfg[job].alg), job_load[job].noise_var,
                        job_load[job].reg_term, blk_bits_fail[b], blk_spread_fail[b]);
    end
    // N_j of the live layers, and garbage elsewhere, which the unit must ignore: lm_gram sends +0
    // there, and a failed block's values are real
    begin
      int unsigned norm[K_MAX];
      tb_wb_model_norm(h, m, k, s, norm);
      for (int j = 0; j < K_MAX; j++) begin
        blk_norm[b][j] = norm[j];
        if (j >= k || dead[j] || poison || failed != 0) blk_norm[b][j] = rnd() & 32'h7f7f_ffff;
      end
      tb_wb_model_weights(h, m, k, s, poison || failed != 0 ? 0 : ((1 << k) - 1) & ~dead,
                          blk_weight[b]);
    end
    blk_words[b] = words;
    blk_shift[b] = shift;
    blk_base[b]  = base_exp;
    blk_gain[b]  = gain;
    nblocks++;
  endtask

  // One job of ntb x nfb blocks
  task automatic add_job(input dir_e dir, input alg_e alg, input int m, input int k, input int ntb,
                         input int nfb, input int unsigned noise_var, input int unsigned reg_term,
                         input int kind, input int scale, input int poison_at, input int cancel_at,
                         input int rec_err_at, input bit gaps, input int cancel_wait_at = -1,
                         input int cancel_write_at = -1);
    int job;
    int n;
    job = njobs;
    job_cfg[job] = '0;
    job_cfg[job].dir = dir;
    job_cfg[job].alg = alg;
    job_cfg[job].m = M_W'(m);
    job_cfg[job].k = K_W'(k);
    job_cfg[job].nfb = FB_W'(nfb);
    job_cfg[job].ntb = TB_W'(ntb);
    job_cfg[job].nb = NB_W'(16);
    job_cfg[job].jobnum = JOBNUM_W'(8'ha0 + job * 7);
    job_load[job].noise_var = noise_var;
    job_load[job].reg_term = reg_term;
    job_addr[job] = '0;
    job_addr[job].rec_base = AXI_ADDR_W'(40'h12_3400_0000 + 40'h10_0000 * job);
    job_blocks[job] = ntb * nfb;
    n = 0;
    for (int t = 0; t < ntb; t++) begin
      for (int f = 0; f < nfb; f++) begin
        int this_scale;
        this_scale = scale;
        // Kind 5: every other block a binade up in the largest diagonal
        if (kind == 5 && (n % 2) == 1) this_scale = (scale * 181) / 128;
        add_block(job, t, f, kind == 5 ? 0 : kind, this_scale, n == poison_at, n == cancel_at,
                  n == rec_err_at, gaps);
        blk_cancel_wait[nblocks-1]  = n == cancel_wait_at;
        blk_cancel_write[nblocks-1] = n == cancel_write_at;
        n++;
      end
    end
    njobs++;
  endtask

  // Expected sideband and record of block b
  function automatic logic [ANT_DATA_W-1:0] expected_sideband(input int b);
    sideband_t sb;
    sb = '0;
    sb.poison = blk_poison[b];
    sb.failed = blk_failed[b] != 0 && !blk_poison[b];
    sb.s = blk_poison[b] ? '0 : NORM_W'(blk_s[b]);
    sb.retries = blk_poison[b] ? '0 : 2'(blk_retries[b]);
    sb.weak_mask = K_MAX'(blk_weak[b]);
    sb.dead_mask = blk_poison[b] ? '0 : K_MAX'(blk_dead[b] | blk_unpowered[b]);
    for (int a = 0; a < M_MAX; a++) sb.shift[a] = SHIFT_W'(blk_shift[b][a]);
    for (int k = 0; k < K_MAX; k++) begin
      sb.base_exp[k] = EXP_W'(blk_base[b][k]);
      sb.gain[k] = GAIN_W'(blk_gain[b][k]);
    end
    return sb;
  endfunction

  function automatic record_t expected_record(input int b);
    record_t r;
    r = '0;
    if (blk_poison[b]) begin
      r.dma_error = 1'b1;
    end else begin
      for (int k = 0; k < K_MAX; k++) r.value[k] = blk_value[b][k];
      r.dead_mask = K_MAX'(blk_dead[b] | blk_unpowered[b]);
      r.weak_mask = K_MAX'(blk_weak[b]);
      r.retries = 8'(blk_retries[b]);
      r.failed = blk_failed[b] != 0;
      r.downlink = job_cfg[blk_job[b]].dir == DIR_DL;
      r.s = 8'(blk_s[b]);
    end
    r.jobnum = job_cfg[blk_job[b]].jobnum;
    r.t = 16'(blk_t[b]);
    r.f = 16'(blk_f[b]);
    return r;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] expected_record_addr(input int b);
    int job;
    int offset;
    job = blk_job[b];
    offset = 128 * (blk_t[b] * int'(job_cfg[job].nfb) + blk_f[b]);
    return job_addr[job].rec_base + AXI_ADDR_W'(offset);
  endfunction

  function automatic logic [ANT_DATA_W-1:0] expected_word(input int b, input int w);
    logic [ANT_DATA_W-1:0] d;
    for (int n = 0; n < LANES; n++) begin
      d[32*n+:16] = blk_words[b][(w*LANES+n)*2];
      d[32*n+16+:16] = blk_words[b][(w*LANES+n)*2+1];
    end
    return d;
  endfunction

  // H store word of block b: antennas 32 half + n of layer j
  function automatic logic [ANT_DATA_W-1:0] h_word(input int b, input int j, input int half);
    logic [ANT_DATA_W-1:0] d;
    for (int n = 0; n < LANES; n++) begin
      int a;
      a = LANES * half + n;
      d[32*n+:16] = blk_h[b][(a*K_MAX+j)*2];
      d[32*n+16+:16] = blk_h[b][(a*K_MAX+j)*2+1];
    end
    return d;
  endfunction

  // Test plan
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng = 32'h1234_5678 ^ (seed * 32'h9e37_79b9);
    // Uplink MMSE, 64 x 16, back to back, for the throughput figure
    add_job(DIR_UL, ALG_MMSE, 64, 16, 2, 5, 32'd400000, 32'd0, 0, 6000, -1, -1, -1, 1'b0);
    throughput_job = 0;
    // Uplink ZF and RZF
    add_job(DIR_UL, ALG_ZF, 32, 8, 1, 3, 32'd2000, 32'd0, 0, 9000, -1, -1, -1, 1'b1);
    add_job(DIR_UL, ALG_RZF, 48, 12, 2, 2, 32'd1000, 32'd900000, 0, 7000, -1, -1, -1, 1'b1);
    // Downlink RZF, strongly unequal layer powers
    add_job(DIR_DL, ALG_RZF, 64, 16, 1, 4, 32'd0, 32'd20000, 1, 16000, -1, -1, -1, 1'b1);
    // Downlink, adjacent blocks a binade apart in the largest diagonal (odd and even s)
    add_job(DIR_DL, ALG_RZF, 40, 6, 1, 4, 32'd0, 32'd5000, 5, 9000, -1, -1, -1, 1'b1);
    // A one-LSB layer under large loading, both directions
    add_job(DIR_UL, ALG_MMSE, 16, 4, 1, 2, 32'd50000000, 32'd0, 2, 3000, -1, -1, -1, 1'b1);
    add_job(DIR_DL, ALG_RZF, 24, 5, 1, 2, 32'd0, 32'd60000000, 2, 3000, -1, -1, -1, 1'b1);
    // Dead layers, both directions
    add_job(DIR_UL, ALG_MMSE, 32, 7, 1, 2, 32'd3000, 32'd0, 3, 8000, -1, -1, -1, 1'b1);
    add_job(DIR_DL, ALG_RZF, 56, 10, 1, 2, 32'd0, 32'd3000, 3, 8000, -1, -1, -1, 1'b1);
    // Failed blocks (repeated layers, no loading), a poisoned block, a record error
    add_job(DIR_UL, ALG_ZF, 16, 3, 1, 2, 32'd100, 32'd0, 4, 5000, 1, -1, -1, 1'b1);
    add_job(DIR_DL, ALG_ZF, 64, 4, 1, 3, 32'd100, 32'd0, 4, 5000, -1, -1, 2, 1'b1);
    add_job(DIR_UL, ALG_MMSE, 64, 16, 1, 3, 32'd20000, 32'd0, 0, 4000, 1, -1, 0, 1'b1);
    // Cancelled from the start, and cancelled after its second block
    add_job(DIR_UL, ALG_MMSE, 32, 4, 1, 2, 32'd2000, 32'd0, 0, 4000, -1, 0, -1, 1'b1);
    add_job(DIR_DL, ALG_RZF, 64, 16, 1, 4, 32'd0, 32'd7000, 0, 6000, -1, 2, -1, 1'b1);
    // Cancelled while a block waits for its bank: a built block, a poisoned and a failed one
    add_job(DIR_UL, ALG_MMSE, 48, 8, 3, 2, 32'd3000, 32'd0, 0, 6000, -1, -1, -1, 1'b1, 2);
    add_job(DIR_DL, ALG_RZF, 24, 4, 3, 1, 32'd0, 32'd4000, 0, 6000, 1, -1, -1, 1'b1, 1);
    add_job(DIR_UL, ALG_ZF, 16, 3, 3, 1, 32'd100, 32'd0, 4, 5000, -1, -1, -1, 1'b1, 1);
    // Cancelled after a block's first store write, which must finish: built, M = 32, and poisoned
    add_job(DIR_UL, ALG_MMSE, 32, 6, 2, 2, 32'd3000, 32'd0, 0, 6000, -1, -1, -1, 1'b1, -1, 1);
    add_job(DIR_DL, ALG_ZF, 16, 2, 2, 2, 32'd10, 32'd0, 0, 6000, 1, -1, -1, 1'b1, -1, 1);
    // Retried blocks, one and two retries, both directions
    add_job(DIR_UL, ALG_MMSE, 8, 3, 1, 2, 32'd3, 32'd0, 6, 20000, -1, -1, -1, 1'b1);
    add_job(DIR_DL, ALG_RZF, 16, 3, 1, 2, 32'd0, 32'd2, 7, 20000, -1, -1, -1, 1'b1);
    // The weak edge, where the model has one: loadings just either side of it
    begin
      int unsigned live_load, weak_load;
      make_fixed_h(24, 4, 8000, 30);
      find_weak_edge(24, 4, DIR_UL, ALG_MMSE, live_load, weak_load, weak_edge_ul);
      if (weak_edge_ul) begin
        add_job(DIR_UL, ALG_MMSE, 24, 4, 1, 1, live_load, 32'd0, 8, 0, -1, -1, -1, 1'b1);
        add_job(DIR_UL, ALG_MMSE, 24, 4, 1, 1, weak_load, 32'd0, 8, 0, -1, -1, -1, 1'b1);
      end
      make_fixed_h(32, 3, 8000, 30);
      find_weak_edge(32, 3, DIR_DL, ALG_RZF, live_load, weak_load, weak_edge_dl);
      if (weak_edge_dl) begin
        add_job(DIR_DL, ALG_RZF, 32, 3, 1, 1, 32'd1, live_load, 8, 0, -1, -1, -1, 1'b1);
        add_job(DIR_DL, ALG_RZF, 32, 3, 1, 1, 32'd1, weak_load, 8, 0, -1, -1, -1, 1'b1);
      end
    end
    // Uplink MMSE with a faint copy that the measurement finds weak. The loading of 5000 is
    // about 2^-20 of the largest diagonal of these copies, so the block passes the first attempt.
    add_job(DIR_UL, ALG_MMSE, 8, 2, 1, 6, 32'd5000, 32'd0, 9, 20000, -1, -1, -1, 1'b1);
    // Uplink RZF without noise: the SINR denominator cancels to zero or below
    add_job(DIR_UL, ALG_RZF, 16, 1, 1, 3, 32'd0, 32'd40000, 0, 9000, -1, -1, -1, 1'b1);
    // Random shapes, M = 8 .. 64 and K = 1 .. 16
    for (int i = 0; i < 5; i++) begin
      int m, k;
      m = 8 * rnd_range(1, 8);
      k = i == 0 ? 1 : i == 1 ? 16 : rnd_range(1, m < 16 ? m : 16);
      if (i == 1) m = 64;
      if (i == 2) m = 8;
      if (k > m) k = m;
      add_job(rnd_range(0, 1) == 1 ? DIR_DL : DIR_UL, alg_e'(rnd_range(0, 2)), m, k, 1, rnd_range(
              1, 3), $unsigned(rnd_range(1, 300000)), $unsigned(rnd_range(0, 300000)), 0, rnd_range(
              100, 20000), -1, -1, -1, 1'b1);
    end
    // Downlink RZF with a faint copy that leaves column 1 weak or with zero power
    add_job(DIR_DL, ALG_RZF, 8, 2, 1, 6, 32'd0, 32'd5000, 9, 20000, -1, -1, -1, 1'b1);
    // Downlink copies under light RZF that only one of the column tests excludes, and copies over
    // 16 under ZF that the first retry rescues and that stay live
    add_job(DIR_DL, ALG_RZF, 16, 3, 1, 3, 32'd0, 32'd64, 10, 0, -1, -1, -1, 1'b1);
    add_job(DIR_DL, ALG_RZF, 32, 4, 1, 3, 32'd0, 32'd64, 11, 0, -1, -1, -1, 1'b1);
    add_job(DIR_DL, ALG_ZF, 64, 2, 1, 3, 32'd100, 32'd0, 12, 0, -1, -1, -1, 1'b1);
    for (int j = njobs; j < JOBS; j++) begin
      job_cfg[j]  = '0;
      job_load[j] = '0;
      job_addr[j] = '0;
    end
    $display("plan: %0d jobs, %0d blocks", njobs, nblocks);
  end

  // Expected traffic, in block order
  int pass_queue[$];
  int write_queue[$];
  int record_queue[$];
  int slot_queue[$];
  int done_queue[$];
  int slot_owner[HSLOTS];
  bit slot_released[MAX_BLOCKS];

  // Feeder of G^-1 beats
  int feed_block = 0;
  int feed_beat = 0;
  int feed_row = 0;
  int feed_col = 0;
  bit feed_active = 1'b0;

  function automatic blk_cfg_t token_cfg(input int job);
    blk_cfg_t cfg;
    cfg.dir = job_cfg[job].dir;
    cfg.alg = job_cfg[job].alg;
    cfg.m = job_cfg[job].m;
    cfg.k = job_cfg[job].k;
    cfg.nfb = job_cfg[job].nfb;
    cfg.jobnum = job_cfg[job].jobnum;
    cfg.load = job_load[job];
    cfg.rec_base = job_addr[job].rec_base;
    return cfg;
  endfunction

  task automatic present_beat(input int b, input int beat, input int row, input int col);
    blk_info_t info;
    info = '0;
    info.job = JOB_W'(blk_job[b]);
    info.t = TB_W'(blk_t[b]);
    info.f = FB_W'(blk_f[b]);
    info.slot = HSLOT_W'(blk_slot[b]);
    info.last_in_tb = blk_last_tb[b];
    info.last_in_job = blk_last_job[b];
    info.poison = blk_poison[b];
    info.s = NORM_W'(blk_s[b]);
    info.dead_mask = K_MAX'(blk_dead[b]);
    info.retries = 2'(blk_retries[b]);
    info.failed = blk_failed[b] != 0;
    info.cfg = token_cfg(blk_job[b]);
    inv_valid <= 1'b1;
    inv_first <= beat == 0;
    inv_last <= beat == TRI - 1;
    inv_info <= info;
    inv_data.re <= blk_ginv[b][2*tri_index(KIDX_W'(row), KIDX_W'(col))];
    inv_data.im <= blk_ginv[b][2*tri_index(KIDX_W'(row), KIDX_W'(col))+1];
  endtask

  // Cancel a job: blocks not started yet are dropped on their first beat, and blocks in the
  // unit without a sign of work yet are pending
  task automatic raise_cancel(input int job);
    if (job_cancelled[job]) return;
    job_cancel[job] <= 1'b1;
    job_cancelled[job] = 1'b1;
    job_cancel_cycle[job] = cycle;
    for (int b = 0; b < nblocks; b++) begin
      if (blk_job[b] == job && blk_started[b] && !blk_left[b] && !blk_cancelled[b]
          && !blk_active[b]) begin
        blk_pending[b] = 1'b1;
      end
    end
  endtask

  task automatic start_block(input int b);
    int job;
    job = blk_job[b];
    if (blk_cancel_here[b]) raise_cancel(job);
    blk_cancelled[b] = job_cancelled[job];
    blk_started[b] = 1'b1;
    slot_owner[blk_slot[b]] = b;
    slot_queue.push_back(b);
    done_queue.push_back(b);
    if (!blk_cancelled[b]) begin
      write_queue.push_back(b);
      record_queue.push_back(b);
      job_records[job]++;
      if (built(b)) begin
        for (int h = 0; h < halves_of(b); h++) pass_queue.push_back(2 * b + h);
      end
    end
  endtask

  // Pending block that left without writing: take back what it was expected to do
  int wait_cancel_built = 0;
  int wait_cancel_zero = 0;
  int write_cancel_built = 0;
  int write_cancel_zero = 0;
  int pending_kept = 0;
  int pending_dropped = 0;

  task automatic drop_pending(input int b);
    int i;
    blk_pending[b]   = 1'b0;
    blk_cancelled[b] = 1'b1;
    job_records[blk_job[b]]--;
    pending_dropped++;
    i = 0;
    while (i < write_queue.size()) begin
      if (write_queue[i] == b) write_queue.delete(i);
      else i++;
    end
    i = 0;
    while (i < record_queue.size()) begin
      if (record_queue[i] == b) record_queue.delete(i);
      else i++;
    end
    i = 0;
    while (i < pass_queue.size()) begin
      if (pass_queue[i] / 2 == b) pass_queue.delete(i);
      else i++;
    end
    if (blk_wait_fired[b]) begin
      if (blk_poison[b] || blk_failed[b] != 0) wait_cancel_zero++;
      else wait_cancel_built++;
    end
  endtask

  // Blocks leave in order, so work on block b settles every pending block before it
  task automatic settle_before(input int b);
    for (int p = 0; p < b; p++) begin
      if (blk_pending[p]) drop_pending(p);
    end
  endtask

  task automatic note_activity(input int b);
    int job;
    job = blk_job[b];
    settle_before(b);
    if (blk_cancelled[b]) $fatal(1, "cycle %0d: block %0d of a cancelled job is working", cycle, b);
    if (blk_pending[b]) begin
      if (blk_wait_fired[b])
        $fatal(
            1, "cycle %0d: block %0d went on after a cancel while it waited for its bank", cycle, b
        );
      if (cycle > job_cancel_cycle[job] + COMMIT_TO_WRITE)
        $fatal(
            1,
            "cycle %0d: block %0d of a job cancelled at cycle %0d wrote its first word too late",
            cycle,
            b,
            job_cancel_cycle[job]
        );
      blk_pending[b] = 1'b0;
      pending_kept++;
    end
    blk_active[b] = 1'b1;
  endtask

  // lm_seq hands out a slot again only after its release
  function automatic bit slot_free_for(input int b);
    int owner;
    owner = slot_owner[blk_slot[b]];
    return owner < 0 || slot_released[owner];
  endfunction

  function automatic int find_block(input logic [JOB_W-1:0] job, input logic [TB_W-1:0] t,
                                    input logic [FB_W-1:0] f);
    if ($isunknown({job, t, f})) return -1;
    for (int b = 0; b < nblocks; b++) begin
      if (blk_job[b] == int'(job) && blk_t[b] == int'(t) && blk_f[b] == int'(f)) return b;
    end
    return -1;
  endfunction

  // Diagonal of each block in block order, as soon as the block could hold its H slot, so that
  // the queue sees every block that the slots allow between lm_gram and lm_wbuild. A block's
  // G^-1 follows its whole diagonal, as the matrix does in lm_gram.
  int diag_block = 0;
  int diag_index = 0;
  int diag_queue_peak = 0;

  always @(posedge clk) begin
    if (rst_n && diag_block < nblocks && (diag_block < HSLOTS || slot_released[diag_block-HSLOTS])
        && (!blk_gaps[diag_block] || rnd_range(0, 3) != 0)) begin
      diag_valid <= 1'b1;
      diag_beat.norm <= blk_norm[diag_block][diag_index];
      diag_beat.last <= diag_index == K_MAX - 1;
      if (diag_index == K_MAX - 1) begin
        diag_index = 0;
        diag_block++;
      end else begin
        diag_index++;
      end
    end else begin
      diag_valid <= 1'b0;
    end
    if (diag_block - feed_block > diag_queue_peak) diag_queue_peak = diag_block - feed_block;
  end

  // The column weights that post-processing takes must be those of its own block. A wrong
  // block's weights would show in the records only where they move a spread across the bound.
  int weight_queue[$];
  int weights_checked = 0;

  always @(posedge clk) begin
    if (rst_n && inv_valid && inv_ready && inv_first && inv_info.cfg.dir == DIR_DL)
      weight_queue.push_back(find_block(inv_info.job, inv_info.t, inv_info.f));
    if (rst_n && u_dut.energy_take) begin
      int b;
      if (weight_queue.size() == 0) $fatal(1, "cycle %0d: column weights taken for no block", cycle);
      b = weight_queue.pop_front();
      for (int j = 0; j < K_MAX; j++) begin
        if (u_dut.energy_w[j] !== blk_weight[b][j])
          $fatal(1, "cycle %0d: block %0d column weight %0d is %h, expected %h", cycle, b, j,
                 u_dut.energy_w[j], blk_weight[b][j]);
      end
      weights_checked++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && feed_block < nblocks) begin
      if (inv_valid && inv_ready) begin
        feed_beat++;
        if (feed_col == K_MAX - 1) begin
          feed_row++;
          feed_col = feed_row;
        end else begin
          feed_col++;
        end
        if (feed_beat == TRI) begin
          feed_block++;
          feed_active = 1'b0;
        end
      end
      if (feed_block < nblocks && !feed_active && slot_free_for(
              feed_block
          ) && diag_block > feed_block && (!blk_gaps[feed_block] || rnd_range(
              0, 7
          ) == 0)) begin
        feed_active = 1'b1;
        feed_beat = 0;
        feed_row = 0;
        feed_col = 0;
        start_block(feed_block);
      end
      if (feed_active && (!blk_gaps[feed_block] || rnd_range(0, 3) != 0)) begin
        present_beat(feed_block, feed_beat, feed_row, feed_col);
      end else if (!(inv_valid && !inv_ready)) begin
        inv_valid <= 1'b0;
      end
    end else if (rst_n && inv_valid && inv_ready) begin
      inv_valid <= 1'b0;
    end
  end

  // Grant generator and array stand-in: a drain request sees a step ARRAY_DRAIN_OFFSET cycles after
  // the step is driven, and the accumulators of its own cycle
  typedef struct {
    int due;
    bit first;
    bit high;
    bit conj;
    cplx16_t [K_MAX-1:0] row;
    cplx16_t [LANES-1:0] col;
  } step_t;

  step_t steps_pending[$];
  longint acc_re[K_MAX][LANES];
  longint acc_im[K_MAX][LANES];
  int grant_wait = -1;
  int window_start = 0;
  int window_end = -1;
  int window_pass = -1;
  int window_len = 0;
  cplx_acc_t [LANES-1:0] drain_line[ARRAY_DRAIN_LAT];
  bit drain_line_valid[ARRAY_DRAIN_LAT];
  int builds_done = 0;

  function automatic longint rhu(input longint x, input int d);
    if (d <= 0) return x;
    return (x + (longint'(1) <<< (d - 1))) >>> d;
  endfunction

  task automatic apply_step(input step_t st);
    for (int r = 0; r < K_MAX; r++) begin
      for (int n = 0; n < LANES; n++) begin
        longint xr, xi, yr, yi;
        if (st.first && !st.high) begin
          acc_re[r][n] = 0;
          acc_im[r][n] = 0;
        end
        if (st.first && st.high) begin
          acc_re[r][n] = rhu(acc_re[r][n], 15);
          acc_im[r][n] = rhu(acc_im[r][n], 15);
        end
        xr = longint'(st.row[r].re);
        xi = longint'(st.row[r].im);
        yr = longint'(st.col[n].re);
        yi = longint'(st.col[n].im);
        if (st.conj) begin
          acc_re[r][n] += xr * yr + xi * yi;
          acc_im[r][n] += xi * yr - xr * yi;
        end else begin
          acc_re[r][n] += xr * yr - xi * yi;
          acc_im[r][n] += xr * yi + xi * yr;
        end
      end
    end
  endtask

  // Check one driven step against the model's operands and H
  task automatic check_step(input int pass_id, input int i);
    int b, half, k, j;
    logic [ANT_DATA_W-1:0] expected_col;
    b = pass_id / 2;
    half = pass_id % 2;
    k = int'(job_cfg[blk_job[b]].k);
    j = i < k ? i : i - k;
    if (bld_first != (i == 0 || i == k) || bld_high != (i >= k)
        || bld_conj != (job_cfg[blk_job[b]].dir == DIR_UL)) begin
      $fatal(1, "cycle %0d: block %0d step %0d flags first %0b high %0b conj %0b", cycle, b, i,
             bld_first, bld_high, bld_conj);
    end
    for (int r = 0; r < K_MAX; r++) begin
      shortint er, ei;
      er = i < k ? blk_lo[b][(r*K_MAX+j)*2] : blk_hi[b][(r*K_MAX+j)*2];
      ei = i < k ? blk_lo[b][(r*K_MAX+j)*2+1] : blk_hi[b][(r*K_MAX+j)*2+1];
      if (bld_row[r].re !== er || bld_row[r].im !== ei) begin
        $fatal(1, "cycle %0d: block %0d half %0d step %0d row %0d operand %0d %0d, model %0d %0d",
               cycle, b, half, i, r, bld_row[r].re, bld_row[r].im, er, ei);
      end
    end
    expected_col = h_word(b, j, half);
    for (int n = 0; n < LANES; n++) begin
      if (LANES * half + n < int'(job_cfg[blk_job[b]].m) && bld_col[n] !== expected_col[32*n+:32]) begin
        $fatal(1, "cycle %0d: block %0d half %0d step %0d column %0d H %h, expected %h", cycle, b,
               half, i, n, bld_col[n], expected_col[32*n+:32]);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      bld_grant <= 1'b0;
      drain_ret_valid <= 1'b0;
      for (int i = 0; i < ARRAY_DRAIN_LAT; i++) drain_line_valid[i] = 1'b0;
    end else begin
      // Grant: one cycle, after a random wait, never while a pass pair is running
      if (bld_grant) begin
        if (pass_queue.size() == 0)
          $fatal(1, "cycle %0d: build request with no block to build", cycle);
        window_pass  = pass_queue.pop_front();
        window_start = cycle + BLD_GRANT_LAT;
        window_len   = int'(bld_len);
        window_end   = cycle + BLD_GRANT_LAT + window_len - 1;
        if (window_len != 2 * int'(job_cfg[blk_job[window_pass/2]].k)) begin
          $fatal(1, "cycle %0d: build length %0d for K = %0d", cycle, window_len,
                 job_cfg[blk_job[window_pass/2]].k);
        end
        bld_grant <= 1'b0;
        grant_wait = -1;
      end else if (bld_req && cycle > window_end) begin
        if (grant_wait < 0) begin
          grant_wait = rnd_range(0, 7) == 0 ? rnd_range(10, 40) : rnd_range(0, 4);
          if (throughput_job >= 0 && pass_queue.size() > 0
              && blk_job[pass_queue[0]/2] == throughput_job) begin
            grant_wait = rnd_range(0, 2);
          end
        end
        if (grant_wait == 0) bld_grant <= 1'b1;
        else grant_wait--;
      end

      // Build steps only inside the window
      if (bld_valid != (cycle >= window_start && cycle <= window_end)) begin
        $fatal(1, "cycle %0d: build valid %0b outside or short of the window %0d..%0d", cycle,
               bld_valid, window_start, window_end);
      end
      if (bld_valid) begin
        step_t st;
        check_step(window_pass, cycle - window_start);
        st.due   = cycle + ARRAY_DRAIN_OFFSET;
        st.first = bld_first;
        st.high  = bld_high;
        st.conj  = bld_conj;
        st.row   = bld_row;
        st.col   = bld_col;
        steps_pending.push_back(st);
        if (cycle == window_end) builds_done++;
      end

      // Drain: sample now, return ARRAY_DRAIN_LAT cycles later
      for (int i = ARRAY_DRAIN_LAT - 1; i > 0; i--) begin
        drain_line[i] = drain_line[i-1];
        drain_line_valid[i] = drain_line_valid[i-1];
      end
      drain_line_valid[0] = drain_valid;
      if (drain_valid) begin
        if (steps_pending.size() != 0)
          $fatal(1, "cycle %0d: drain while build steps are pending", cycle);
        for (int n = 0; n < LANES; n++) begin
          int r, c;
          r = drain_mode ? n % K_MAX : int'(drain_index);
          c = drain_mode ? 2 * int'(drain_index) + n / K_MAX : n;
          drain_line[0][n].re = ACC_W'(acc_re[r][c]);
          drain_line[0][n].im = ACC_W'(acc_im[r][c]);
        end
      end
      drain_ret_valid <= drain_line_valid[ARRAY_DRAIN_LAT-1];
      drain_ret_data  <= drain_line[ARRAY_DRAIN_LAT-1];

      // Steps that become visible next cycle
      while (steps_pending.size() > 0 && steps_pending[0].due == cycle + 1) begin
        apply_step(steps_pending.pop_front());
      end
    end
  end

  // H store stand-in, HRD_LAT cycles
  logic [ANT_DATA_W-1:0] hrd_line[HRD_LAT];

  always @(posedge clk) begin
    if (rst_n) begin
      if (hrd_valid) begin
        int b;
        b = slot_owner[hrd_slot];
        if (b < 0 || slot_released[b])
          $fatal(1, "cycle %0d: H read of slot %0d after its release", cycle, hrd_slot);
        hrd_line[0] <= h_word(b, int'(hrd_layer), int'(hrd_half));
      end
      for (int i = 1; i < HRD_LAT; i++) hrd_line[i] <= hrd_line[i-1];
    end
  end

  assign hrd_data = hrd_line[HRD_LAT-1];


  // Weight store stand-in: a new time block waits a random time for its bank. For a block of the
  // plan's cancel-while-waiting cases the bank is held, the job is cancelled a few cycles later and
  // the bank then never comes, as lm_seq does not open banks of a cancelled job.
  logic [JOB_W-1:0] bank_job = '1;
  logic [TB_W-1:0] bank_t = '1;
  logic [FB_W-1:0] shown_f = '1;
  int bank_wait = 0;
  bit bank_held = 1'b0;
  int shown_block = -1;
  bit words_seen[WORDS_PER_BLOCK];
  int sideband_cycle[$];

  // The store's ready is a flop: it answers the job and t shown in the cycle before
  logic wr_ready_r = 1'b0;

  always @(posedge clk) begin
    wr_ready_r <= rst_n && wr_job == bank_job && wr_t == bank_t && bank_wait == 0 && !bank_held;
  end

  assign wr_ready = wr_ready_r;

  always @(posedge clk) begin
    if (rst_n) begin
      // Block shown by the build stage
      if (wr_job !== bank_job || wr_t !== bank_t || wr_f !== shown_f) begin
        shown_f <= wr_f;
        shown_block = find_block(wr_job, wr_t, wr_f);
        if (shown_block >= 0 && blk_enter[shown_block] < 0) blk_enter[shown_block] = cycle;
      end

      if (wr_job !== bank_job || wr_t !== bank_t) begin
        bank_job <= wr_job;
        bank_t <= wr_t;
        bank_wait <= (throughput_job >= 0 && int'(wr_job) == throughput_job) ? 0 : rnd_range(0, 30);
        bank_held <= shown_block >= 0 && blk_cancel_wait[shown_block];
      end else if (bank_wait > 0) begin
        bank_wait <= bank_wait - 1;
      end

      if (bank_held && shown_block >= 0 && blk_cancel_wait[shown_block]
          && !blk_wait_fired[shown_block] && cycle >= blk_enter[shown_block] + 12) begin
        blk_wait_fired[shown_block] = 1'b1;
        raise_cancel(blk_job[shown_block]);
      end

      if (wr_valid && wr_ready) begin
        int b;
        b = find_block(wr_job, wr_t, wr_f);
        if (b < 0) $fatal(1, "cycle %0d: store write for an unknown block", cycle);
        note_activity(b);
        if (blk_cancel_write[b] && !job_cancelled[blk_job[b]]) begin
          raise_cancel(blk_job[b]);
          if (blk_poison[b] || blk_failed[b] != 0) write_cancel_zero++;
          else write_cancel_built++;
        end
        if (write_queue.size() == 0) $fatal(1, "cycle %0d: store write with no block due", cycle);
        b = write_queue[0];
        if (int'(wr_job) != blk_job[b] || int'(wr_t) != blk_t[b] || int'(wr_f) != blk_f[b]) begin
          $fatal(1,
                 "cycle %0d: store write for job %0d t %0d f %0d, expected block %0d (%0d %0d %0d)",
                 cycle, wr_job, wr_t, wr_f, b, blk_job[b], blk_t[b], blk_f[b]);
        end
        if (int'(wr_index) == SIDEBAND_WORD) begin
          logic [ANT_DATA_W-1:0] expected;
          expected = expected_sideband(b);
          for (int w = 0; w < WORDS_PER_BLOCK; w++) begin
            if (!words_seen[w])
              $fatal(1, "cycle %0d: block %0d sideband before word %0d", cycle, b, w);
            words_seen[w] = 1'b0;
          end
          if (wr_data !== expected) begin
            sideband_t got, want;
            got  = wr_data;
            want = expected;
            $display("got  s %0d poison %0b failed %0b retries %0d weak %h dead %h", got.s,
                     got.poison, got.failed, got.retries, got.weak_mask, got.dead_mask);
            $display("want s %0d poison %0b failed %0b retries %0d weak %h dead %h", want.s,
                     want.poison, want.failed, want.retries, want.weak_mask, want.dead_mask);
            for (int k = 0; k < K_MAX; k++) begin
              if (got.gain[k] !== want.gain[k] || got.base_exp[k] !== want.base_exp[k]) begin
                $display("  layer %0d gain %h base %0d, model %h base %0d", k, got.gain[k],
                         $signed(got.base_exp[k]), want.gain[k], $signed(want.base_exp[k]));
              end
            end
            for (int a = 0; a < M_MAX; a++) begin
              if (got.shift[a] !== want.shift[a])
                $display("  shift %0d: %0d, model %0d", a, got.shift[a], want.shift[a]);
            end
            $fatal(1, "cycle %0d: block %0d sideband differs from the model", cycle, b);
          end
          if (wr_tb_last != blk_last_tb[b])
            $fatal(1, "cycle %0d: block %0d tb_last %0b", cycle, b, wr_tb_last);
          if (blk_job[b] == throughput_job) sideband_cycle.push_back(cycle);
          void'(write_queue.pop_front());
        end else begin
          logic [ANT_DATA_W-1:0] expected;
          int w;
          w = int'(wr_index);
          if (w >= WORDS_PER_BLOCK || words_seen[w])
            $fatal(1, "cycle %0d: block %0d word %0d twice or out of range", cycle, b, w);
          if (wr_tb_last) $fatal(1, "cycle %0d: tb_last on a weight word", cycle);
          words_seen[w] = 1'b1;
          expected = expected_word(b, w);
          if (wr_data !== expected) begin
            for (int n = 0; n < LANES; n++) begin
              if (wr_data[32*n+:32] !== expected[32*n+:32]) begin
                $fatal(
                    1,
                    "cycle %0d: block %0d (job %0d, %s, M %0d K %0d) word %0d lane %0d: %0d %0d, model %0d %0d",
                    cycle, b, blk_job[b], job_cfg[blk_job[b]].dir == DIR_UL ? "UL" : "DL",
                    job_cfg[blk_job[b]].m, job_cfg[blk_job[b]].k, w, n, $signed(wr_data[32*n+:16]),
                    $signed(wr_data[32*n+16+:16]), $signed(expected[32*n+:16]),
                    $signed(expected[32*n+16+:16]));
              end
            end
          end
        end
      end
    end
  end

  // DMA stand-in: random ready, acknowledgements in order after a random delay
  typedef struct {
    int due;
    int job;
    bit err;
  } ack_t;

  ack_t ack_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rwr_ready <= 1'b0;
      rwr_done_valid <= 1'b0;
    end else begin
      rwr_ready <= rnd_range(0, 3) != 0;
      if (rwr_valid && rwr_ready) begin
        int   b;
        ack_t ack;
        if (record_queue.size() == 0) $fatal(1, "cycle %0d: record write with no block due", cycle);
        b = record_queue.pop_front();
        if (rwr_addr !== expected_record_addr(b) || int'(rwr_job) != blk_job[b]) begin
          $fatal(1, "cycle %0d: block %0d record at %h job %0d, expected %h job %0d", cycle, b,
                 rwr_addr, rwr_job, expected_record_addr(b), blk_job[b]);
        end
        if (rwr_data !== expected_record(b)) begin
          $display("record %h", rwr_data);
          $display("model  %h", expected_record(b));
          $fatal(1, "cycle %0d: block %0d record differs from the model", cycle, b);
        end
        ack.due = cycle + rnd_range(3, 60);
        if (ack_queue.size() > 0 && ack.due <= ack_queue[$].due) ack.due = ack_queue[$].due + 1;
        ack.job = blk_job[b];
        ack.err = blk_rec_err[b];
        ack_queue.push_back(ack);
      end
      rwr_done_valid <= 1'b0;
      if (ack_queue.size() > 0 && ack_queue[0].due <= cycle) begin
        ack_t ack;
        ack = ack_queue.pop_front();
        rwr_done_valid <= 1'b1;
        rwr_done_job   <= JOB_W'(ack.job);
        rwr_done_err   <= ack.err;
        job_acks[ack.job]++;
      end
    end
  end

  // Bookkeeping checks
  stat_flags_t seen_stat[JOBS];
  int blocks_done = 0;
  int jobs_done = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (slot_free_valid) begin
        int b;
        b = slot_owner[slot_free];
        if (b < 0 || slot_released[b])
          $fatal(1, "cycle %0d: slot %0d released, but no block holds it", cycle, slot_free);
        for (int i = 0; i < slot_queue.size(); i++) begin
          if (slot_queue[i] == b) begin
            slot_queue.delete(i);
            break;
          end
        end
        slot_released[b] = 1'b1;
      end
      if (blk_done_valid) begin
        int b;
        if (done_queue.size() == 0) $fatal(1, "cycle %0d: block done with no block", cycle);
        b = done_queue.pop_front();
        settle_before(b);
        if (blk_pending[b]) drop_pending(b);
        blk_left[b] = 1'b1;
        if (int'(blk_done_info.job) != blk_job[b] || int'(blk_done_info.t) != blk_t[b]
            || int'(blk_done_info.f) != blk_f[b] || int'(blk_done_info.slot) != blk_slot[b]
            || blk_done_info.cfg != token_cfg(
                blk_job[b]
            )) begin
          $fatal(1, "cycle %0d: block done %0d/%0d/%0d, expected block %0d", cycle,
                 blk_done_info.job, blk_done_info.t, blk_done_info.f, b);
        end
        if (!slot_released[b])
          $fatal(1, "cycle %0d: block %0d done before its slot release", cycle, b);
        if (blk_last_job[b]) job_last_done[blk_job[b]] = 1'b1;
        blocks_done++;
      end
      if (wpath_done_valid) begin
        int j;
        j = int'(wpath_done_job);
        if (j >= njobs || job_wpath[j] || !job_last_done[j] || job_acks[j] != job_records[j]) begin
          $fatal(1, "cycle %0d: weight path done for job %0d: last done %0b, acks %0d of %0d",
                 cycle, j, job_last_done[j], job_acks[j], job_records[j]);
        end
        job_wpath[j] = 1'b1;
        jobs_done++;
      end
      if (stat_valid) begin
        seen_stat[stat_job] = seen_stat[stat_job] | stat_flags;
      end
    end
  end

  // Every case of the plan must have happened, or the run proves nothing about it
  task automatic check_coverage();
    int retried1, retried2, failed, poisoned, cancelled, kept_before_cancel;
    int weak_ul, unpowered_dl, dead_ul, dead_dl, sinr_inf, odd_s, even_s, binade_steps;
    int k1, k16, m8, m64, weak_dl_bits, weak_dl_spread, rescued_dl;
    retried1 = 0;
    retried2 = 0;
    failed = 0;
    poisoned = 0;
    cancelled = 0;
    kept_before_cancel = 0;
    weak_ul = 0;
    unpowered_dl = 0;
    dead_ul = 0;
    dead_dl = 0;
    sinr_inf = 0;
    odd_s = 0;
    even_s = 0;
    binade_steps = 0;
    k1 = 0;
    k16 = 0;
    m8 = 0;
    m64 = 0;
    weak_dl_bits = 0;
    weak_dl_spread = 0;
    rescued_dl = 0;
    for (int b = 0; b < nblocks; b++) begin
      bit uplink;
      int live_layers;
      uplink = job_cfg[blk_job[b]].dir == DIR_UL;
      if (blk_cancelled[b]) begin
        cancelled++;
        continue;
      end
      if (job_cancelled[blk_job[b]]) kept_before_cancel++;
      if (blk_poison[b]) poisoned++;
      else if (blk_failed[b] != 0) failed++;
      else if (blk_retries[b] == 1) retried1++;
      else if (blk_retries[b] == 2) retried2++;
      if (blk_weak[b] != 0 && uplink) weak_ul++;
      if (blk_unpowered[b] != 0 && !uplink) unpowered_dl++;
      if (blk_dead[b] != 0 && !blk_poison[b] && uplink) dead_ul++;
      if (blk_dead[b] != 0 && !blk_poison[b] && !uplink) dead_dl++;
      for (int k = 0; k < K_MAX; k++) if (uplink && blk_value[b][k] == 32'h7f80_0000) sinr_inf++;
      if (blk_job[b] == 4) begin
        if (blk_s[b] % 2 == 1) odd_s++;
        else even_s++;
        if (b > 0 && blk_job[b-1] == 4 && (blk_s[b] - blk_s[b-1] == 1 || blk_s[b-1] - blk_s[b] == 1))
          binade_steps++;
      end
      if (job_cfg[blk_job[b]].k == 1) k1++;
      if (job_cfg[blk_job[b]].k == 16) k16++;
      if (job_cfg[blk_job[b]].m == 8) m8++;
      if (job_cfg[blk_job[b]].m == 64) m64++;
      live_layers = int'(job_cfg[blk_job[b]].k) -
          $countones(blk_dead[b] | blk_unpowered[b] | blk_weak[b]);
      if (!uplink && (blk_weak[b] & blk_bits_fail[b]) != 0 && live_layers >= 1) weak_dl_bits++;
      if (!uplink && (blk_weak[b] & blk_spread_fail[b] & ~blk_bits_fail[b]) != 0 && live_layers >= 1)
        weak_dl_spread++;
      if (!uplink && !blk_poison[b] && blk_failed[b] == 0 && blk_retries[b] == 1 && blk_weak[b] == 0
          && blk_unpowered[b] == 0)
        rescued_dl++;
    end
    $display(
        "coverage: retried once %0d, twice %0d, failed %0d, poisoned %0d, cancelled %0d (%0d kept before), weak UL %0d, zero power DL %0d, dead UL %0d DL %0d, SINR inf %0d, s odd %0d even %0d (%0d binade steps), K=1 %0d, K=16 %0d, M=8 %0d, M=64 %0d, DL weak by bits %0d by spread %0d, DL rescued and kept %0d",
        retried1, retried2, failed, poisoned, cancelled, kept_before_cancel, weak_ul, unpowered_dl,
        dead_ul, dead_dl, sinr_inf, odd_s, even_s, binade_steps, k1, k16, m8, m64, weak_dl_bits,
        weak_dl_spread, rescued_dl);
    $display(
        "coverage: cancelled while waiting for the bank, built %0d, failed or poisoned %0d; after the first write, built %0d, failed or poisoned %0d; blocks in the unit at a cancel, kept %0d, dropped %0d",
        wait_cancel_built, wait_cancel_zero, write_cancel_built, write_cancel_zero, pending_kept,
        pending_dropped);
    if (retried1 == 0 || retried2 == 0 || failed == 0 || poisoned == 0 || cancelled == 0
        || kept_before_cancel == 0 || weak_ul == 0 || unpowered_dl == 0 || dead_ul == 0 || dead_dl == 0
        || sinr_inf == 0 || odd_s == 0 || even_s == 0 || binade_steps == 0 || k1 == 0 || k16 == 0
        || m8 == 0 || m64 == 0 || weak_dl_bits == 0 || weak_dl_spread == 0 || rescued_dl == 0 || wait_cancel_built == 0 || wait_cancel_zero < 2
        || write_cancel_built == 0 || write_cancel_zero == 0 || pending_dropped == 0) begin
      $fatal(1, "a case of the plan did not occur");
    end
  endtask

  // Run
  initial begin
    int  first_cycle;
    real per_block;
    for (int s = 0; s < HSLOTS; s++) slot_owner[s] = -1;
    for (int j = 0; j < JOBS; j++) begin
      job_records[j] = 0;
      job_acks[j] = 0;
      job_stat[j] = '0;
      seen_stat[j] = '0;
      job_cancelled[j] = 1'b0;
      job_cancel_cycle[j] = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (jobs_done < njobs || blocks_done < nblocks) begin
      @(posedge clk);
      if (cycle > MAX_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles, %0d of %0d blocks and %0d of %0d jobs done", cycle,
               blocks_done, nblocks, jobs_done, njobs);
      end
    end
    repeat (100) @(posedge clk);

    if (write_queue.size() != 0 || record_queue.size() != 0 || pass_queue.size() != 0
        || slot_queue.size() != 0 || ack_queue.size() != 0) begin
      $fatal(1, "traffic left over: writes %0d records %0d passes %0d slots %0d acks %0d",
             write_queue.size(), record_queue.size(), pass_queue.size(), slot_queue.size(),
             ack_queue.size());
    end
    // Status of every block that was kept
    for (int b = 0; b < nblocks; b++) begin
      if (blk_pending[b]) $fatal(1, "block %0d of a cancelled job never settled", b);
      if (!blk_cancelled[b]) begin
        if (blk_weak[b] != 0) job_stat[blk_job[b]].weak_layer = 1'b1;
        if (blk_unpowered[b] != 0) job_stat[blk_job[b]].dead_layer = 1'b1;
        if (blk_rec_err[b]) job_stat[blk_job[b]].rec_err = 1'b1;
      end
    end
    for (int j = 0; j < njobs; j++) begin
      if (seen_stat[j] !== job_stat[j]) begin
        $fatal(1, "job %0d status flags %h, expected %h", j, seen_stat[j], job_stat[j]);
      end
    end

    check_coverage();

    // Steady-state interval of the 64 x 16 job, first and last block left out
    if (sideband_cycle.size() < 4)
      $fatal(1, "throughput job wrote %0d sidebands", sideband_cycle.size());
    first_cycle = sideband_cycle[1];
    per_block = real'(sideband_cycle[sideband_cycle.size()-1] - first_cycle)
        / real'(sideband_cycle.size() - 2);
    $display("cycles per 64x16 block: %0.1f (limit %0d), %0d builds, %0d cycles in all", per_block,
             THROUGHPUT_LIMIT, builds_done, cycle);
    $display("diagonals of up to %0d blocks ahead of the G^-1 feed, %0d blocks' weights checked",
             diag_queue_peak, weights_checked);
    if (weights_checked == 0 || weight_queue.size() != 0)
      $fatal(1, "%0d blocks' column weights checked, %0d never taken", weights_checked,
             weight_queue.size());
    if (diag_block != nblocks || diag_queue_peak < HSLOTS - 1)
      $fatal(1, "diagonals of %0d of %0d blocks sent, at most %0d ahead", diag_block, nblocks,
             diag_queue_peak);
    if (per_block > real'(THROUGHPUT_LIMIT))
      $fatal(1, "throughput below one block per %0d cycles", THROUGHPUT_LIMIT);

    $display("TEST PASSED %s", test_name());
    $finish;
  end

  function automatic string test_name();
    string name;
    if (!$value$plusargs("name=%s", name)) name = "wbuild_random";
    return name;
  endfunction

endmodule
