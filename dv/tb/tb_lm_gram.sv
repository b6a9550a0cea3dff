// Testbench of lm_gram against the reference model
module tb_lm_gram;
  import lm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_REPORTS = 10;
  localparam int MAX_BLOCKS = 1024;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int STEADY_BLOCKS = 40;
  localparam int STEADY_SKIP = 8;
  localparam int BLOCK_BUDGET = 240;

  typedef shortint h_block_t[M_MAX][K_MAX][2];
  typedef int unsigned tri_t[TRI][2];

  import "DPI-C" function void lm_model_gram(
    input shortint h[M_MAX][K_MAX][2],
    input int m,
    input int k,
    input int alg,
    input int unsigned noise_var,
    input int unsigned reg_term,
    input int poison,
    output int unsigned a_out[TRI][2],
    output int s,
    output int unsigned dead_mask
  );

  // DUT
  logic clk;
  logic rst_n;
  logic [JOBS-1:0] job_cancel;
  logic blk_valid;
  logic blk_ready;
  blk_info_t blk_info;
  logic hbeat_valid;
  logic hbeat_ready;
  logic [HSLOT_W-1:0] hbeat_slot;
  logic [HBEAT_W-1:0] hbeat_index;
  logic [AXI_DATA_W-1:0] hbeat_data;
  logic hbeat_err;
  logic hbeat_last;
  logic mat_valid;
  logic mat_ready;
  logic mat_first;
  logic mat_last;
  blk_info_t mat_info;
  cplx_fp_t mat_data;
  logic diag_valid;
  diag_beat_t diag_beat;
  logic hrd_valid;
  logic [HSLOT_W-1:0] hrd_slot;
  logic [KIDX_W-1:0] hrd_layer;
  logic hrd_half;
  logic [ANT_DATA_W-1:0] hrd_data;
  logic stat_valid;
  logic [JOB_W-1:0] stat_job;
  stat_flags_t stat_flags;

  lm_gram u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job_cancel (job_cancel),
      .i_blk_valid  (blk_valid),
      .o_blk_ready  (blk_ready),
      .i_blk_info   (blk_info),
      .i_hbeat_valid(hbeat_valid),
      .o_hbeat_ready(hbeat_ready),
      .i_hbeat_slot (hbeat_slot),
      .i_hbeat_index(hbeat_index),
      .i_hbeat_data (hbeat_data),
      .i_hbeat_err  (hbeat_err),
      .i_hbeat_last (hbeat_last),
      .o_mat_valid  (mat_valid),
      .i_mat_ready  (mat_ready),
      .o_mat_first  (mat_first),
      .o_mat_last   (mat_last),
      .o_mat_info   (mat_info),
      .o_mat_data   (mat_data),
      .o_diag_valid (diag_valid),
      .o_diag_beat  (diag_beat),
      .i_hrd_valid  (hrd_valid),
      .i_hrd_slot   (hrd_slot),
      .i_hrd_layer  (hrd_layer),
      .i_hrd_half   (hrd_half),
      .o_hrd_data   (hrd_data),
      .o_stat_valid (stat_valid),
      .o_stat_job   (stat_job),
      .o_stat_flags (stat_flags)
  );

  initial clk = 1'b0;
  always #CLK_HALF clk = ~clk;

  // Blocks
  int blocks;
  int blk_m[MAX_BLOCKS];
  int blk_k[MAX_BLOCKS];
  alg_e blk_alg[MAX_BLOCKS];
  int unsigned blk_noise[MAX_BLOCKS];
  int unsigned blk_reg[MAX_BLOCKS];
  bit blk_poison[MAX_BLOCKS];
  bit blk_cancel[MAX_BLOCKS];
  bit blk_err[MAX_BLOCKS][HBEATS_MAX];
  h_block_t blk_h[MAX_BLOCKS];
  blk_info_t blk_token[MAX_BLOCKS];
  blk_info_t blk_expect_info[MAX_BLOCKS];
  tri_t blk_expect[MAX_BLOCKS];
  int unsigned blk_norm[MAX_BLOCKS][K_MAX];
  int blk_slot[MAX_BLOCKS];

  int errors;
  longint cycle;
  logic [JOB_W+1:0] stat_expect[$];

  function automatic int unsigned random_loading();
    int pick;
    pick = $urandom_range(5);
    case (pick)
      0: return 0;
      1: return $urandom_range(15);
      2: return $urandom_range(1 << 16);
      3: return 32'hffff_ffff;
      default: return $urandom();
    endcase
  endfunction

  function automatic shortint random_sample(int kind);
    case (kind)
      0: return shortint'($urandom());
      1: return shortint'($urandom_range(6)) - 3;
      2: return $urandom_range(1) != 0 ? -16'sd32768 : 16'sd32767;
      3: return -16'sd32768;
      default: return shortint'($urandom_range(255)) - 128;
    endcase
  endfunction

  // N_j: an exact integer rounded to FP32, nearest even, then scaled by 2^-s
  function automatic int unsigned scaled_fp32(input longint unsigned value, input int s);
    int top;
    int drop;
    longint unsigned mantissa;
    longint unsigned rest;
    longint unsigned half;
    if (value == 0) return 0;
    top = 63;
    while (!value[top]) top--;
    if (top <= 23) begin
      mantissa = value << (23 - top);
    end else begin
      drop = top - 23;
      mantissa = value >> drop;
      rest = value & ((64'd1 << drop) - 1);
      half = 64'd1 << (drop - 1);
      if (rest > half || (rest == half && mantissa[0])) mantissa++;
      if (mantissa == 64'd1 << 24) begin
        mantissa >>= 1;
        top++;
      end
    end
    return {1'b0, 8'(127 + top - s), mantissa[22:0]};
  endfunction

  // A new block: its shape, H with dead or weak layers, errors and cancel, and the model result
  task automatic add_block(input int m, input int k, input alg_e alg, input int kind,
                           input bit poison, input bit cancel);
    int b;
    int beats;
    int s;
    int unsigned dead;
    int unsigned noise;
    int unsigned regterm;
    h_block_t h;
    tri_t a_out;
    b = blocks;
    if (b >= MAX_BLOCKS) $fatal(1, "too many blocks");
    blocks++;
    blk_m[b] = m;
    blk_k[b] = k;
    blk_alg[b] = alg;
    noise = random_loading();
    regterm = random_loading();
    blk_noise[b] = noise;
    blk_reg[b] = regterm;
    blk_poison[b] = poison;
    blk_cancel[b] = cancel;
    for (int ant = 0; ant < M_MAX; ant++) begin
      for (int layer = 0; layer < K_MAX; layer++) begin
        h[ant][layer][0] = ant < m && layer < k ? random_sample(kind) : 16'sd0;
        h[ant][layer][1] = ant < m && layer < k ? random_sample(kind) : 16'sd0;
      end
    end
    // Dead layers, and a layer of one LSB
    if (kind != 3 && $urandom_range(3) == 0) begin
      for (int layer = 0; layer < k; layer++) begin
        if ($urandom_range(2) == 0) begin
          for (int ant = 0; ant < m; ant++) begin
            h[ant][layer][0] = 0;
            h[ant][layer][1] = 0;
          end
          if ($urandom_range(3) == 0) h[$urandom_range(m-1)][layer][$urandom_range(1)] = 1;
        end
      end
    end
    blk_h[b] = h;
    beats = k * m / 8;
    for (int beat = 0; beat < HBEATS_MAX; beat++) blk_err[b][beat] = 1'b0;
    if (poison) begin
      blk_err[b][$urandom_range(beats-1)] = 1'b1;
      if ($urandom_range(1) != 0) blk_err[b][$urandom_range(beats-1)] = 1'b1;
    end

    blk_token[b] = '0;
    blk_token[b].job = JOB_W'(b % JOBS);
    blk_token[b].t = TB_W'($urandom());
    blk_token[b].f = FB_W'($urandom());
    blk_token[b].last_in_tb = 1'($urandom());
    blk_token[b].last_in_job = 1'($urandom());
    blk_token[b].cfg.dir = dir_e'($urandom_range(1));
    blk_token[b].cfg.alg = alg;
    blk_token[b].cfg.m = M_W'(m);
    blk_token[b].cfg.k = K_W'(k);
    blk_token[b].cfg.nfb = FB_W'($urandom());
    blk_token[b].cfg.jobnum = JOBNUM_W'($urandom());
    blk_token[b].cfg.load.noise_var = noise;
    blk_token[b].cfg.load.reg_term = regterm;
    blk_token[b].cfg.rec_base = {8'($urandom()), 32'($urandom())};

    lm_model_gram(h, m, k, int'(alg), noise, regterm, int'(poison), a_out, s, dead);
    blk_expect_info[b] = blk_token[b];
    blk_expect_info[b].poison = poison;
    if (cancel) begin
      for (int n = 0; n < TRI; n++) begin
        a_out[n][0] = 0;
        a_out[n][1] = 0;
      end
      s = 0;
      dead = 0;
    end
    blk_expect_info[b].s = NORM_W'(s);
    blk_expect_info[b].dead_mask = K_MAX'(dead);
    blk_expect[b] = a_out;
    for (int layer = 0; layer < K_MAX; layer++) begin
      longint unsigned energy;
      energy = 0;
      for (int ant = 0; ant < m; ant++) begin
        energy += longint'(h[ant][layer][0]) * longint'(h[ant][layer][0]);
        energy += longint'(h[ant][layer][1]) * longint'(h[ant][layer][1]);
      end
      blk_norm[b][layer] = cancel || poison || layer >= k || dead[layer] ? 0 :
          scaled_fp32(energy, s);
    end
    if (poison || blk_expect_info[b].dead_mask != '0) begin
      stat_expect.push_back({blk_token[b].job, 1'(poison), 1'(blk_expect_info[b].dead_mask != '0)});
    end
  endtask

  task automatic add_random_block();
    int m;
    int k;
    m = 8 * ($urandom_range(7) + 1);
    k = $urandom_range(m < K_MAX ? m : K_MAX, 1);
    if ($urandom_range(3) == 0) begin
      m = M_MAX;
      k = K_MAX;
    end
    add_block(m, k, alg_e'($urandom_range(2)), $urandom_range(4), $urandom_range(9) == 0,
              $urandom_range(11) == 0);
  endtask

  // Slots and H store reads
  int slot_owner[HSLOTS];
  bit slot_busy[HSLOTS];
  bit slot_readable[HSLOTS];
  int slot_reads_left[HSLOTS];
  int read_percent;
  int reads_per_block;
  int hrd_checked;

  function automatic int free_slot();
    int candidates[$];
    for (int slot = 0; slot < HSLOTS; slot++) begin
      if (!slot_busy[slot]) candidates.push_back(slot);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic void release_or_keep(int slot);
    if (slot_reads_left[slot] <= 0) begin
      slot_busy[slot] = 1'b0;
      slot_readable[slot] = 1'b0;
    end
  endfunction

  typedef struct {
    bit valid;
    int block;
    int layer;
    int half;
  } hrd_req_t;

  hrd_req_t hrd_pipe[2];
  hrd_req_t hrd_driven;

  always @(posedge clk) begin
    int candidates[$];
    int slot;
    hrd_req_t request;
    logic [ANT_DATA_W-1:0] expected;
    candidates.delete();

    // Check the read sampled two edges ago
    if (rst_n && hrd_pipe[1].valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int ant;
        ant = 32 * hrd_pipe[1].half + lane;
        if (ant < blk_m[hrd_pipe[1].block]) begin
          expected[CPLX_W*lane+:CPLX_W] = {
            blk_h[hrd_pipe[1].block][ant][hrd_pipe[1].layer][1],
            blk_h[hrd_pipe[1].block][ant][hrd_pipe[1].layer][0]
          };
        end else begin
          expected[CPLX_W*lane+:CPLX_W] = '0;
        end
      end
      if (hrd_data !== expected) begin
        if (errors < MAX_REPORTS) begin
          $error("H store read of block %0d layer %0d half %0d: got %h, expected %h",
                 hrd_pipe[1].block, hrd_pipe[1].layer, hrd_pipe[1].half, hrd_data, expected);
        end
        errors++;
      end
      hrd_checked++;
    end
    hrd_pipe[1] = hrd_pipe[0];
    hrd_pipe[0] = hrd_driven;

    // Next read, with its block noted now because the slot may be given to another block
    hrd_valid <= 1'b0;
    hrd_driven.valid = 1'b0;
    if (rst_n && $urandom_range(99) < read_percent) begin
      for (int n = 0; n < HSLOTS; n++) begin
        if (slot_readable[n] && slot_reads_left[n] > 0) candidates.push_back(n);
      end
      if (candidates.size() != 0) begin
        slot = candidates[$urandom_range(candidates.size()-1)];
        request.valid = 1'b1;
        request.block = slot_owner[slot];
        request.layer = $urandom_range(blk_k[request.block] - 1);
        request.half = $urandom_range(1);
        hrd_driven = request;
        hrd_valid <= 1'b1;
        hrd_slot  <= HSLOT_W'(slot);
        hrd_layer <= KIDX_W'(request.layer);
        hrd_half  <= 1'(request.half);
        slot_reads_left[slot]--;
        release_or_keep(slot);
      end
    end
  end

  // Token driver
  // The drivers are clocked blocks, so they see a handshake exactly as the DUT does.
  int tokens_sent;
  int token_gap_percent;

  always @(posedge clk) begin
    bit pending;
    bit send;
    int slot;
    int job;
    pending = blk_valid;
    if (!rst_n) begin
      pending = 1'b0;
    end else if (blk_valid && blk_ready) begin
      tokens_sent++;
      pending = 1'b0;
    end
    if (!pending) begin
      blk_valid <= 1'b0;
      blk_info  <= 'x;
      slot = free_slot();
      send = $urandom_range(99) >= token_gap_percent;
      if (rst_n && tokens_sent < blocks && slot >= 0 && send) begin
        job = tokens_sent % JOBS;
        slot_busy[slot] = 1'b1;
        slot_readable[slot] = 1'b0;
        slot_owner[slot] = tokens_sent;
        blk_slot[tokens_sent] = slot;
        blk_token[tokens_sent].slot = HSLOT_W'(slot);
        blk_expect_info[tokens_sent].slot = HSLOT_W'(slot);
        job_cancel[job] <= blk_cancel[tokens_sent];
        blk_valid <= 1'b1;
        blk_info <= blk_token[tokens_sent];
      end
    end
  end

  // Beat driver
  int beat_block;
  int beat_number;
  int beat_gap_percent;

  always @(posedge clk) begin
    bit pending;
    int groups;
    int beats;
    int layer;
    int group;
    pending = hbeat_valid;
    if (!rst_n) begin
      pending = 1'b0;
    end else if (hbeat_valid && hbeat_ready) begin
      pending = 1'b0;
      beat_number++;
      if (beat_number == blk_k[beat_block] * blk_m[beat_block] / 8) begin
        beat_block++;
        beat_number = 0;
      end
    end
    if (!pending) begin
      hbeat_valid <= 1'b0;
      hbeat_data  <= 'x;
      hbeat_err   <= 1'bx;
      if (rst_n && beat_block < tokens_sent && $urandom_range(99) >= beat_gap_percent) begin
        groups = blk_m[beat_block] / 8;
        beats  = blk_k[beat_block] * groups;
        layer  = beat_number / groups;
        group  = beat_number % groups;
        hbeat_valid <= 1'b1;
        hbeat_slot  <= HSLOT_W'(blk_slot[beat_block]);
        hbeat_index <= HBEAT_W'(beat_number);
        hbeat_err   <= blk_err[beat_block][beat_number];
        hbeat_last  <= beat_number == beats - 1;
        for (int lane = 0; lane < 8; lane++) begin
          hbeat_data[CPLX_W*lane+:CPLX_W] <= {
            blk_h[beat_block][8*group+lane][layer][1], blk_h[beat_block][8*group+lane][layer][0]
          };
        end
      end
    end
  end

  // Matrix checker
  int out_block;
  int out_beat;
  int ready_percent;
  longint first_cycle[MAX_BLOCKS];

  always @(posedge clk) begin
    if (rst_n && mat_valid && mat_ready) begin
      if (out_block >= tokens_sent) begin
        $error("matrix beat for block %0d, which has not been sent", out_block);
        errors++;
      end else begin
        if (mat_first !== (out_beat == 0) || mat_last !== (out_beat == TRI - 1)) begin
          if (errors < MAX_REPORTS) begin
            $error("block %0d beat %0d: first %b last %b", out_block, out_beat, mat_first,
                   mat_last);
          end
          errors++;
        end
        if (mat_info !== blk_expect_info[out_block]) begin
          if (errors < MAX_REPORTS) begin
            $error("block %0d beat %0d: info %p, expected %p", out_block, out_beat, mat_info,
                   blk_expect_info[out_block]);
          end
          errors++;
        end
        if (mat_data.re !== blk_expect[out_block][out_beat][0]
            || mat_data.im !== blk_expect[out_block][out_beat][1]) begin
          if (errors < MAX_REPORTS) begin
            $error("block %0d (M %0d K %0d alg %0d) beat %0d: %h %h, expected %h %h", out_block,
                   blk_m[out_block], blk_k[out_block], blk_alg[out_block], out_beat, mat_data.re,
                   mat_data.im, blk_expect[out_block][out_beat][0],
                   blk_expect[out_block][out_beat][1]);
          end
          errors++;
        end
        if (out_beat == 0) first_cycle[out_block] = cycle;
        if (out_beat == TRI - 1) begin
          // The block is done with the matrix, so its slot may now be read and then freed
          slot_readable[blk_slot[out_block]] = 1'b1;
          slot_reads_left[blk_slot[out_block]] = read_percent == 0 ? 0 :
              $urandom_range(reads_per_block, 1);
          release_or_keep(blk_slot[out_block]);
          out_block++;
          out_beat = 0;
        end else begin
          out_beat++;
        end
      end
    end
    mat_ready <= $urandom_range(99) < ready_percent;
  end

  // Diagonal checker: K_MAX values per block in block order, each block's before its matrix ends
  int diag_block;
  int diag_index;
  int diag_checked;
  int matrices_ended;

  always @(posedge clk) begin
    if (rst_n && diag_valid) begin
      if (diag_block >= tokens_sent) begin
        $error("diagonal value for block %0d, which has not been sent", diag_block);
        errors++;
      end else begin
        if (diag_beat.last !== (diag_index == K_MAX - 1)) begin
          if (errors < MAX_REPORTS) begin
            $error("block %0d diagonal %0d: last %b", diag_block, diag_index, diag_beat.last);
          end
          errors++;
        end
        if (diag_beat.norm !== blk_norm[diag_block][diag_index]) begin
          if (errors < MAX_REPORTS) begin
            $error("block %0d (M %0d K %0d) diagonal %0d: %h, expected %h", diag_block,
                   blk_m[diag_block], blk_k[diag_block], diag_index, diag_beat.norm,
                   blk_norm[diag_block][diag_index]);
          end
          errors++;
        end
        diag_checked++;
        if (diag_index == K_MAX - 1) begin
          diag_block++;
          diag_index = 0;
        end else begin
          diag_index++;
        end
      end
    end
    if (rst_n && mat_valid && mat_ready && mat_last) begin
      if (diag_block <= matrices_ended) begin
        $error("matrix of block %0d ended before its diagonal", matrices_ended);
        errors++;
      end
      matrices_ended++;
    end
  end

  // Status checker
  int stat_seen;

  always @(posedge clk) begin
    if (rst_n && stat_valid) begin
      logic [JOB_W+1:0] expected;
      if (stat_expect.size() == 0) begin
        $error("unexpected status event: job %0d flags %p", stat_job, stat_flags);
        errors++;
      end else begin
        stat_flags_t flags;
        expected = stat_expect.pop_front();
        flags = '0;
        flags.h_err = expected[1];
        flags.dead_layer = expected[0];
        if (stat_job !== expected[JOB_W+1:2] || stat_flags !== flags) begin
          if (errors < MAX_REPORTS) begin
            $error("status event: job %0d flags %h, expected job %0d flags %h", stat_job,
                   stat_flags, expected[JOB_W+1:2], flags);
          end
          errors++;
        end
      end
      stat_seen++;
    end
  end

  always @(posedge clk) cycle++;

  function automatic int slots_in_use();
    int count;
    count = 0;
    for (int slot = 0; slot < HSLOTS; slot++) count += int'(slot_busy[slot]);
    return count;
  endfunction

  task automatic drain(input string phase);
    longint start_cycle;
    start_cycle = cycle;
    while (out_block < blocks || slots_in_use() != 0) begin
      @(posedge clk);
      if (cycle - start_cycle > 200_000)
        $fatal(1, "%s: stuck at block %0d of %0d", phase, out_block, blocks);
    end
  endtask

  // Test sequence
  int seed;
  int random_blocks;
  string name;
  int first_steady;
  real per_block;
  int poisoned;
  int cancelled;
  int with_dead;
  int reduced;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", random_blocks)) random_blocks = 400;
    if (!$value$plusargs("name=%s", name)) name = "gram_random";
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    blocks = 0;
    out_block = 0;
    out_beat = 0;
    stat_seen = 0;
    poisoned = 0;
    cancelled = 0;
    with_dead = 0;
    reduced = 0;
    hrd_checked = 0;
    diag_block = 0;
    diag_index = 0;
    diag_checked = 0;
    matrices_ended = 0;
    hrd_pipe[0].valid = 1'b0;
    hrd_pipe[1].valid = 1'b0;
    hrd_driven.valid = 1'b0;
    hrd_valid = 1'b0;
    mat_ready = 1'b0;
    blk_valid = 1'b0;
    blk_info = '0;
    job_cancel = '0;
    tokens_sent = 0;
    hbeat_valid = 1'b0;
    hbeat_slot = '0;
    hbeat_index = '0;
    hbeat_data = '0;
    hbeat_err = 1'b0;
    hbeat_last = 1'b0;
    beat_block = 0;
    beat_number = 0;
    for (int slot = 0; slot < HSLOTS; slot++) begin
      slot_busy[slot] = 1'b0;
      slot_readable[slot] = 1'b0;
      slot_reads_left[slot] = 0;
      slot_owner[slot] = 0;
    end
    rst_n = 1'b0;
    token_gap_percent = 30;
    beat_gap_percent = 20;
    ready_percent = 70;
    read_percent = 40;
    reads_per_block = 6;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Directed: large then reduced blocks in reused slots, full scale, all dead, every algorithm
    for (int n = 0; n < 20; n++) begin
      add_block(M_MAX, K_MAX, alg_e'(n % 3), n % 5, 1'b0, 1'b0);
      add_block(8, 3, alg_e'(n % 3), n % 5, 1'b0, 1'b0);
    end
    add_block(M_MAX, K_MAX, ALG_MMSE, 3, 1'b0, 1'b0);
    add_block(M_MAX, K_MAX, ALG_ZF, 2, 1'b0, 1'b0);
    add_block(8, 1, ALG_ZF, 0, 1'b0, 1'b0);
    add_block(8, 1, ALG_MMSE, 1, 1'b1, 1'b0);
    add_block(8, 1, ALG_RZF, 1, 1'b0, 1'b1);
    add_block(8, 8, ALG_RZF, 0, 1'b1, 1'b1);

    // Random shapes, loadings, errors and cancels
    for (int n = 0; n < random_blocks; n++) add_random_block();

    // Tiny blocks back to back with no gaps
    for (int n = 0; n < 30; n++) add_block(8, 1, alg_e'(n % 3), n % 5, n % 7 == 3, n % 11 == 5);
    drain("random phase");

    // Pressure on the H store port: a read on most clocks
    read_percent = 90;
    reads_per_block = 30;
    beat_gap_percent = 0;
    for (int n = 0; n < 30; n++) add_random_block();
    drain("read pressure phase");

    // Steady state: 64x16 blocks with no gaps, no back-pressure and no reads
    read_percent = 0;
    token_gap_percent = 0;
    beat_gap_percent = 0;
    ready_percent = 100;
    first_steady = blocks;
    for (int n = 0; n < STEADY_BLOCKS; n++) add_block(M_MAX, K_MAX, alg_e'(n % 3), 0, 1'b0, 1'b0);
    drain("steady phase");
    per_block = real'(first_cycle[first_steady + STEADY_BLOCKS - 1]
        - first_cycle[first_steady + STEADY_SKIP]) / real'(STEADY_BLOCKS - 1 - STEADY_SKIP);
    $display("cycles per 64x16 block in steady state: %0.1f", per_block);
    if (per_block > real'(BLOCK_BUDGET)) begin
      $error("%0.1f cycles per block, budget %0d", per_block, BLOCK_BUDGET);
      errors++;
    end

    repeat (20) @(posedge clk);
    if (stat_expect.size() != 0) begin
      $error("%0d status events never came", stat_expect.size());
      errors++;
    end
    if (diag_block != blocks || diag_index != 0) begin
      $error("diagonals of %0d blocks and %0d values, expected %0d blocks", diag_block,
             diag_index, blocks);
      errors++;
    end
    if (hrd_checked == 0) begin
      $error("no H store read was checked");
      errors++;
    end
    for (int b = 0; b < blocks; b++) begin
      poisoned += int'(blk_poison[b]);
      cancelled += int'(blk_cancel[b]);
      with_dead += int'(blk_expect_info[b].dead_mask != '0);
      reduced += int'(blk_m[b] < M_MAX || blk_k[b] < K_MAX);
    end
    $display("gram: %0d poisoned, %0d cancelled, %0d with dead layers, %0d smaller than 64x16",
             poisoned, cancelled, with_dead, reduced);
    if (poisoned == 0 || cancelled == 0 || with_dead == 0 || reduced == 0) begin
      $error("a block kind was not generated");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("gram: %0d blocks, %0d status events, %0d H store reads, %0d diagonal values checked",
             blocks, stat_seen, hrd_checked, diag_checked);
    $display("TEST PASSED %s", name);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
