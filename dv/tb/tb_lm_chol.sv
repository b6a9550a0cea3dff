// Testbench of lm_chol against the reference model
module tb_lm_chol;
  import lm_pkg::*;
  import lm_chol_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_REPORTS = 10;
  localparam int MAX_MATRICES = 512;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int ANTENNAS = 64;
  localparam int STEADY_MATRICES = 48;
  localparam int STEADY_SKIP = 12;
  localparam int MATRIX_BUDGET = 240;

  typedef shortint h_block_t[M_MAX][K_MAX][2];
  typedef int unsigned tri_t[TRI][2];

  typedef enum int {
    CASE_RANDOM,
    CASE_IDENTITY,
    CASE_DEAD,
    CASE_RETRY,
    CASE_POISON,
    CASE_CANCEL,
    CASE_EMPTY
  } case_e;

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

  import "DPI-C" function void lm_model_chol(
    input int unsigned a_in[TRI][2],
    input int k,
    input int unsigned dead_mask,
    input int poison,
    output int unsigned ginv[TRI][2],
    output int retries,
    output int failed
  );

  // DUT
  logic                    clk;
  logic                    rst_n;
  logic        [ JOBS-1:0] job_cancel;
  logic                    mat_valid;
  logic                    mat_ready;
  logic                    mat_first;
  logic                    mat_last;
  blk_info_t               mat_info;
  cplx_fp_t                mat_data;
  logic                    inv_valid;
  logic                    inv_ready;
  logic                    inv_first;
  logic                    inv_last;
  blk_info_t               inv_info;
  cplx_fp_t                inv_data;
  logic                    stat_valid;
  logic        [JOB_W-1:0] stat_job;
  stat_flags_t             stat_flags;
  logic                    retry_inc;
  logic                    fail_inc;

  lm_chol u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_job_cancel(job_cancel),
      .i_mat_valid (mat_valid),
      .o_mat_ready (mat_ready),
      .i_mat_first (mat_first),
      .i_mat_last  (mat_last),
      .i_mat_info  (mat_info),
      .i_mat_data  (mat_data),
      .o_inv_valid (inv_valid),
      .i_inv_ready (inv_ready),
      .o_inv_first (inv_first),
      .o_inv_last  (inv_last),
      .o_inv_info  (inv_info),
      .o_inv_data  (inv_data),
      .o_stat_valid(stat_valid),
      .o_stat_job  (stat_job),
      .o_stat_flags(stat_flags),
      .o_retry_inc (retry_inc),
      .o_fail_inc  (fail_inc)
  );

  initial clk = 1'b0;
  always #CLK_HALF clk = ~clk;

  // Matrices and their expected results
  int        count;
  tri_t      mat_a               [MAX_MATRICES];
  tri_t      mat_expect          [MAX_MATRICES];
  int        mat_k               [MAX_MATRICES];
  bit        mat_cancel          [MAX_MATRICES];
  bit        mat_idle            [MAX_MATRICES];
  longint    mat_in_at           [MAX_MATRICES];
  blk_info_t mat_token           [MAX_MATRICES];
  int        mat_retries         [MAX_MATRICES];
  bit        mat_failed          [MAX_MATRICES];
  case_e     mat_case            [MAX_MATRICES];
  int        mat_want            [MAX_MATRICES];
  longint    mat_done_at         [MAX_MATRICES];
  int        expect_retry_pulses;
  int        expect_fail_pulses;

  string     name;
  int        seed;
  bit        check_budget;
  bit        gaps;
  bit        stalls;
  int        errors;
  longint    cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // H with random entries of the given amplitude
  function automatic void random_h(output h_block_t h, input int amplitude);
    for (int m = 0; m < M_MAX; m++) begin
      for (int j = 0; j < K_MAX; j++) begin
        h[m][j][0] = shortint'($signed(rand_range(0, 2 * amplitude)) - amplitude);
        h[m][j][1] = shortint'($signed(rand_range(0, 2 * amplitude)) - amplitude);
      end
    end
  endfunction

  // Add one matrix: model the result, pick a token
  function automatic void add_matrix(input tri_t a, input int k, input int unsigned dead,
                                     input bit poison, input bit cancel, input case_e kind,
                                     input int want);
    int retries;
    int failed;
    tri_t ginv;
    blk_info_t token;
    if (count >= MAX_MATRICES) $fatal(1, "too many matrices");
    token = $bits(blk_info_t)'({$urandom, $urandom});
    token.job = JOB_W'(count % JOBS);
    token.cfg = $bits(blk_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
    token.cfg.k = K_W'(k);
    token.poison = poison;
    token.dead_mask = K_MAX'(dead);
    mat_a[count] = a;
    mat_k[count] = k;
    mat_cancel[count] = cancel;
    mat_idle[count] = 1'b0;
    mat_in_at[count] = -1;
    mat_case[count] = kind;
    mat_want[count] = want;
    if (cancel || k == 0) begin
      for (int n = 0; n < TRI; n++) begin
        ginv[n][0] = 0;
        ginv[n][1] = 0;
      end
      retries = 0;
      failed  = 0;
    end else begin
      lm_model_chol(a, k, dead, int'(poison), ginv, retries, failed);
      expect_retry_pulses += retries;
      expect_fail_pulses += failed;
    end
    token.retries = 2'(retries);
    token.failed = failed != 0;
    mat_expect[count] = ginv;
    mat_retries[count] = retries;
    mat_failed[count] = failed != 0;
    mat_token[count] = token;
    count++;
  endfunction

  function automatic void add_gram(input h_block_t h, input int k, input int alg,
                                   input int unsigned noise, input case_e kind, input int want);
    tri_t a;
    int s;
    int unsigned dead;
    lm_model_gram(h, ANTENNAS, k, alg, noise, noise, 0, a, s, dead);
    add_matrix(a, k, dead, 1'b0, 1'b0, kind, want);
  endfunction

  function automatic void add_random(input int k);
    h_block_t h;
    int alg;
    random_h(h, int'(rand_range(100, 20000)));
    alg = int'($urandom % 3);
    add_gram(h, k, alg, rand_range(0, 1 << rand_range(0, 30)), CASE_RANDOM, -1);
  endfunction

  // ZF with column 1 equal to column 0 times 2^-shift, or independent for a negative shift
  function automatic void add_retry(input int k, input int shift, input int want);
    h_block_t h;
    random_h(h, 1000);
    for (int m = 0; m < M_MAX; m++) begin
      h[m][0][0] = shortint'(16 * ($signed(rand_range(0, 2000)) - 1000));
      h[m][0][1] = shortint'(16 * ($signed(rand_range(0, 2000)) - 1000));
      if (shift >= 0) begin
        h[m][1][0] = h[m][0][0] >>> shift;
        h[m][1][1] = h[m][0][1] >>> shift;
      end
    end
    add_gram(h, k, 1, 0, CASE_RETRY, want);
  endfunction

  function automatic void add_identity(input int k);
    tri_t a;
    for (int r = 0; r < K_MAX; r++) begin
      for (int c = r; c < K_MAX; c++) begin
        a[tri_index(KIDX_W'(r), KIDX_W'(c))][0] = (r == c && c < k) ? FP_ONE : '0;
        a[tri_index(KIDX_W'(r), KIDX_W'(c))][1] = '0;
      end
    end
    add_matrix(a, k, 0, 1'b0, 1'b0, CASE_IDENTITY, 0);
  endfunction

  function automatic void add_dead(input int k, input int unsigned dead);
    h_block_t h;
    random_h(h, 3000);
    for (int j = 0; j < K_MAX; j++) begin
      if (dead[j]) begin
        for (int m = 0; m < M_MAX; m++) begin
          h[m][j][0] = 0;
          h[m][j][1] = 0;
        end
      end
    end
    add_gram(h, k, 0, rand_range(1, 1000), CASE_DEAD, 0);
  endfunction

  // Poisoned: undefined values, including special ones
  function automatic void add_poison(input int k, input int flavour);
    tri_t a;
    int s;
    int unsigned dead;
    h_block_t h;
    random_h(h, 5000);
    lm_model_gram(h, ANTENNAS, k, 0, 100, 100, 1, a, s, dead);
    if (flavour == 1) begin
      a[tri_index(4'd0, 4'd3)][0] = 32'h7f80_0000;
      a[tri_index(4'd2, 4'd2)][0] = 32'h7fa0_0001;
    end else if (flavour == 2) begin
      a[tri_index(4'd1, 4'd1)][0] = 32'hbf80_0000;
      a[tri_index(4'd0, 4'd0)][1] = 32'h1234_5678;
    end else if (flavour == 3) begin
      for (int n = 0; n < TRI; n++) begin
        a[n][0] = $urandom;
        a[n][1] = $urandom;
      end
    end
    add_matrix(a, k, 0, 1'b1, 1'b0, CASE_POISON, -1);
  endfunction

  // A zero block sent with idle set waits until every earlier matrix is out, so nothing ahead of it
  // holds it back and only its own last beat can.
  function automatic void add_cancel(input int k, input bit idle = 1'b0);
    h_block_t h;
    tri_t a;
    int s;
    int unsigned dead;
    random_h(h, 5000);
    lm_model_gram(h, ANTENNAS, k, 0, 100, 100, 0, a, s, dead);
    add_matrix(a, k, dead, 1'b0, k != 0, k == 0 ? CASE_EMPTY : CASE_CANCEL, 0);
    mat_idle[count-1] = idle;
  endfunction

  // Input driver
  int received;
  int drive_matrix;
  int drive_beat;

  always @(posedge clk) begin
    bit pending;
    pending = mat_valid;
    if (!rst_n) begin
      pending = 1'b0;
      drive_matrix = 0;
      drive_beat = 0;
    end else if (mat_valid && mat_ready) begin
      pending = 1'b0;
      if (drive_beat == TRI - 1) begin
        mat_in_at[drive_matrix] = cycle;
        drive_beat = 0;
        drive_matrix++;
      end else begin
        drive_beat++;
      end
    end
    if (!pending) begin
      mat_valid <= 1'b0;
      mat_first <= 1'bx;
      mat_last  <= 1'bx;
      mat_data  <= 'x;
      if (rst_n && drive_matrix < count &&
          !(gaps && drive_matrix < count - STEADY_MATRICES && $urandom % 8 == 0) &&
          !(mat_idle[drive_matrix] && drive_beat == 0 && received < drive_matrix)) begin
        if (drive_beat == 0) begin
          job_cancel[mat_token[drive_matrix].job] <= mat_cancel[drive_matrix];
        end
        mat_valid <= 1'b1;
        mat_first <= drive_beat == 0;
        mat_last <= drive_beat == TRI - 1;
        mat_info <= drive_beat == 0 ? mat_token[drive_matrix] : $bits(
            blk_info_t
        )'({$urandom, $urandom});
        mat_data <= '{
            im: mat_a[drive_matrix][drive_beat][1],
            re: mat_a[drive_matrix][drive_beat][0]
        };
      end
    end
  end

  initial begin
    mat_valid  = 1'b0;
    mat_info   = '0;
    job_cancel = '0;
  end

  // Output monitor
  int beat;
  int reports;
  int stat_expected;
  int stat_seen;
  int stat_next;
  int retry_pulses;
  int fail_pulses;
  int zero_lead;
  int lead;

  always @(posedge clk) begin
    if (!rst_n) begin
      inv_ready <= 1'b0;
    end else begin
      inv_ready <= stalls ? ($urandom % 4 != 0) : 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (retry_inc) retry_pulses++;
      if (fail_inc) fail_pulses++;
      if (stat_valid) begin
        stat_seen++;
        while (stat_next < count && mat_retries[stat_next] == 0 && !mat_failed[stat_next]) begin
          stat_next++;
        end
        if (stat_next >= count || stat_flags.retried != (mat_retries[stat_next] != 0) ||
            stat_flags.pivot_fail != mat_failed[stat_next] ||
            stat_job != mat_token[stat_next].job) begin
          $error("status event %0d: job %0d retried %0b failed %0b, expected matrix %0d",
                 stat_seen, stat_job, stat_flags.retried, stat_flags.pivot_fail, stat_next);
          errors++;
        end
        stat_next++;
      end
      // Cycles from a zero block's last input beat to its first output beat
      if (inv_valid && beat == 0 && received < count &&
          (mat_cancel[received] || mat_k[received] == 0)) begin
        lead = mat_in_at[received] < 0 ? 0 : int'(cycle - mat_in_at[received]);
        if (zero_lead < 0 || lead < zero_lead) zero_lead = lead;
      end
      if (inv_valid && inv_ready) begin
        if (received >= count) begin
          $error("output beat after the last matrix");
          errors++;
        end else begin
          if (inv_first != (beat == 0) || inv_last != (beat == TRI - 1)) begin
            $error("matrix %0d beat %0d: first %0b last %0b", received, beat, inv_first, inv_last);
            errors++;
          end
          if (beat == 0 && inv_info != mat_token[received]) begin
            $error("matrix %0d: token %h, expected %h", received, inv_info, mat_token[received]);
            errors++;
          end
          if (inv_data.re != mat_expect[received][beat][0] ||
              inv_data.im != mat_expect[received][beat][1]) begin
            if (reports < MAX_REPORTS) begin
              $error("matrix %0d (case %s, K %0d, retries %0d) beat %0d: %h %h, expected %h %h",
                     received, mat_case[received].name(), mat_k[received], mat_retries[received],
                     beat, inv_data.re, inv_data.im, mat_expect[received][beat][0],
                     mat_expect[received][beat][1]);
            end
            reports++;
            errors++;
          end
          if (beat == TRI - 1) begin
            mat_done_at[received] = cycle;
            beat = 0;
            received++;
          end else begin
            beat++;
          end
        end
      end
    end
  end

  // Issue order
  // Among groups off the critical chain an older matrix must win. L1 and M2 to M9 are ready in the
  // cycle after the group before them, so an older matrix whose next such group is waiting has been
  // passed over when a younger one issues. A pass-over only counts once that group does issue,
  // because a failed pivot check withdraws it. A matrix that has begun its last step ranks level
  // with the oldest one that has not, so it is left out of the check.
  issue_t issue;
  int     slot_uses    [KEPT_SLOTS];
  int     ctx_entry    [  CONTEXTS];
  bit     ctx_last     [  CONTEXTS];
  bit     ctx_waiting  [  CONTEXTS];
  issue_t ctx_next     [  CONTEXTS];
  int     ctx_passed   [  CONTEXTS];
  longint ctx_passed_at[  CONTEXTS];
  int     contended;
  int     order_errors;

  assign issue = u_dut.u_sched.o_issue;

  function automatic bit off_chain(input group_e kind, input logic [SLOT_W-1:0] slot);
    return (kind == GROUP_LOAD && slot != '0) || (kind == GROUP_MAC && slot > SLOT_W'(1));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < KEPT_SLOTS; s++) slot_uses[s] = 0;
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_waiting[c] = 1'b0;
        ctx_passed[c]  = 0;
        ctx_last[c]    = 1'b0;
      end
    end else if (issue.valid) begin
      int c;
      c = int'(issue.ctx);

      // Entry number of a new matrix, from the ring order of the kept slots
      if (issue.kind == GROUP_LOAD && issue.slot == '0) begin
        if (issue.attempt == '0) begin
          ctx_entry[c] = slot_uses[issue.kept] * KEPT_SLOTS + int'(issue.kept);
          slot_uses[issue.kept]++;
        end
        ctx_last[c] = 1'b0;
      end

      // Pass-overs of this context count if the waiting group is the one issued now
      if (ctx_waiting[c] && ctx_passed[c] != 0 && issue.attempt == ctx_next[c].attempt &&
          issue.kind == ctx_next[c].kind && issue.slot == ctx_next[c].slot) begin
        if (order_errors < MAX_REPORTS) begin
          $error("issue order: matrix %0d %s slot %0d passed over %0d times from cycle %0d",
                 ctx_entry[c], issue.kind.name(), issue.slot, ctx_passed[c], ctx_passed_at[c]);
        end
        order_errors++;
        errors++;
      end
      ctx_waiting[c] = 1'b0;
      ctx_passed[c]  = 0;

      // Older matrices with a group off the chain waiting
      if (off_chain(issue.kind, issue.slot)) begin
        bit other;
        other = 1'b0;
        for (int x = 0; x < CONTEXTS; x++) begin
          if (x != c && ctx_waiting[x]) begin
            other = 1'b1;
            if (!ctx_last[x] && ctx_entry[x] < ctx_entry[c]) begin
              if (ctx_passed[x] == 0) ctx_passed_at[x] = cycle;
              ctx_passed[x]++;
            end
          end
        end
        contended += other;
      end

      // Next group of this context, if it is off the chain
      if (issue.kind == GROUP_MAC && issue.slot == SLOT_W'(1) && issue.last_step) begin
        ctx_last[c] = 1'b1;
      end
      ctx_next[c] = issue;
      ctx_next[c].slot = issue.slot + 1'b1;
      ctx_waiting[c] = (issue.kind == GROUP_LOAD && issue.slot == '0) ||
          (issue.kind == GROUP_MAC && issue.slot != SLOT_W'(MAC_SLOTS));
    end
  end

  // Test plan
  initial begin
    int  outcome_seen[4];
    real per_matrix;
    if (!$value$plusargs("name=%s", name)) name = "chol";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    check_budget = $test$plusargs("check_budget");
    void'($urandom(seed));
    count = 0;
    errors = 0;
    received = 0;
    beat = 0;
    reports = 0;
    stat_seen = 0;
    stat_next = 0;
    retry_pulses = 0;
    fail_pulses = 0;
    zero_lead = -1;
    expect_retry_pulses = 0;
    expect_fail_pulses = 0;
    cycle = 0;
    contended = 0;
    order_errors = 0;

    if (!check_budget) begin
      // Every K, directed cases
      for (int k = 1; k <= K_MAX; k++) begin
        for (int i = 0; i < 3; i++) add_random(k);
      end
      add_identity(16);
      add_identity(5);
      add_identity(1);
      add_dead(16, 32'h0000_0101);
      add_dead(16, 32'h0000_8000);
      add_dead(7, 32'h0000_0041);
      add_dead(16, 32'h0000_fffe);
      add_retry(16, -1, 0);
      add_retry(16, 8, 1);
      add_retry(16, 4, 1);
      add_retry(16, 2, 2);
      add_retry(16, 0, 3);
      add_retry(4, 4, 1);
      add_retry(4, 0, 3);
      add_poison(16, 0);
      add_poison(16, 1);
      add_poison(16, 2);
      add_poison(9, 3);
      add_cancel(16);
      add_cancel(3);
      add_cancel(0);
      add_cancel(16, 1'b1);
      add_cancel(0, 1'b1);
      for (int i = 0; i < 40; i++) add_random(int'(rand_range(1, 16)));
      add_retry(16, 2, 2);
      add_retry(16, 0, 3);
      for (int i = 0; i < 8; i++) add_random(16);
    end
    for (int i = 0; i < STEADY_MATRICES; i++) add_random(16);

    // Outcomes of the retry cases
    for (int i = 0; i < count; i++) begin
      if (mat_case[i] == CASE_RETRY) begin
        int outcome;
        outcome = mat_failed[i] ? 3 : mat_retries[i];
        outcome_seen[outcome]++;
        if (outcome != mat_want[i]) begin
          $error("retry case %0d: model gives outcome %0d, expected %0d", i, outcome, mat_want[i]);
          errors++;
        end
      end
    end
    if (!check_budget && (outcome_seen[0] == 0 || outcome_seen[1] == 0 ||
        outcome_seen[2] == 0 || outcome_seen[3] == 0)) begin
      $error("not every retry outcome was reached");
      errors++;
    end

    // First part with gaps and back-pressure, the steady run without either
    gaps   = !check_budget;
    stalls = !check_budget;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    wait (received == count - STEADY_MATRICES);
    stalls = 1'b0;
    wait (received == count);
    repeat (50) @(posedge clk);

    per_matrix = real'(mat_done_at[count - STEADY_SKIP] - mat_done_at[count - STEADY_MATRICES + STEADY_SKIP]) /
        real'(STEADY_MATRICES - 2 * STEADY_SKIP);
    $display("chol: %0d matrices, steady state %0.2f cycles per matrix at K = 16", count,
             per_matrix);
    if (check_budget && per_matrix > real'(MATRIX_BUDGET)) begin
      $error("%0.2f cycles per matrix, budget %0d", per_matrix, MATRIX_BUDGET);
      errors++;
    end
    if (retry_pulses != expect_retry_pulses || fail_pulses != expect_fail_pulses) begin
      $error("%0d retry and %0d failure pulses, expected %0d and %0d", retry_pulses, fail_pulses,
             expect_retry_pulses, expect_fail_pulses);
      errors++;
    end
    stat_expected = 0;
    for (int i = 0; i < count; i++) begin
      if (mat_retries[i] != 0 || mat_failed[i]) stat_expected++;
    end
    $display("chol: %0d issues off the chain met a waiting group of another context", contended);
    if (!check_budget) begin
      $display("chol: a zero block's first beat leaves at least %0d cycles after its last beat",
               zero_lead);
      if (zero_lead <= 0) begin
        $error("zero block left before its last beat");
        errors++;
      end
    end
    if (contended == 0) begin
      $error("issue order check never saw two contexts waiting");
      errors++;
    end
    if (stat_seen != stat_expected) begin
      $error("%0d status events, expected %0d", stat_seen, stat_expected);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED %s", name);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: run did not finish, %0d of %0d matrices out", received, count);
  end

endmodule
