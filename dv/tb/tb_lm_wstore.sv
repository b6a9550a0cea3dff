// Bank sequences and load streams of lm_wstore, and its bank-rule flags on wrong sequences

module tb_lm_wstore;
  import lm_pkg::*;

  localparam int SLOT_WORDS = WORDS_PER_BLOCK + 1;
  // Cycles from the accept of a load to its zero flag, and to the earliest release of its word 0,
  // which leaves one cycle after the release. A load of the slot that the store has read ahead is
  // a hit. The release waits until the cycle after the swap-done pulse that completes the load's
  // swaps. The last word, with o_load_done, leaves WORDS_PER_BLOCK cycles after the release, and
  // back-to-back loads are accepted SLOT_WORDS + 1 cycles after it.
  localparam int LOAD_ZERO_AT = 3;
  localparam int HIT_ZERO_AT = 2;
  localparam int LOAD_RELEASE_AT = 3;
  localparam int HIT_RELEASE_AT = 1;
  localparam int LOAD_DONE_AT = LOAD_RELEASE_AT + WORDS_PER_BLOCK;
  localparam int NEXT_ACCEPT_AT = SLOT_WORDS + 1;
  localparam int MAX_CYCLES = 40000;
  localparam int RULES = 6;

  logic clk = 1'b0;
  logic rst_n;
  int cycle = 0;

  logic wr_valid;
  logic [JOB_W-1:0] wr_job;
  logic [TB_W-1:0] wr_t;
  logic [FB_W-1:0] wr_f;
  logic [WADDR_W-1:0] wr_index;
  logic [ANT_DATA_W-1:0] wr_data;
  logic wr_tb_last;
  logic wr_ready;
  bank_state_e bank_state[BANKS];
  logic [JOB_W-1:0] bank_job[BANKS];
  logic [TB_W-1:0] bank_t[BANKS];
  logic rd_open_valid;
  logic rd_open_bank;
  logic load_valid;
  logic load_ready;
  logic load_bank;
  logic [FB_W-1:0] load_f;
  dir_e load_dir;
  logic [SWAP_SEQ_W-1:0] load_swaps;
  logic swap_done;
  logic rd_close_valid;
  logic rd_close_bank;
  logic free_job_valid;
  logic [JOB_W-1:0] free_job;
  logic wload_valid;
  dir_e wload_dir;
  logic [WORD_W-1:0] wload_index;
  logic [ANT_DATA_W-1:0] wload_data;
  logic [1:0][EXP_W-1:0] wload_exp;
  logic [GAIN_W-1:0] wload_gain;
  logic load_zero_valid;
  logic load_zero;
  logic load_done;
  logic tb_full_valid;
  logic [JOB_W-1:0] tb_full_job;
  logic [TB_W-1:0] tb_full_t;

  lm_wstore u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_wr_valid       (wr_valid),
      .i_wr_job         (wr_job),
      .i_wr_t           (wr_t),
      .i_wr_f           (wr_f),
      .i_wr_index       (wr_index),
      .i_wr_data        (wr_data),
      .i_wr_tb_last     (wr_tb_last),
      .o_wr_ready       (wr_ready),
      .o_bank_state     (bank_state),
      .o_bank_job       (bank_job),
      .o_bank_t         (bank_t),
      .i_rd_open_valid  (rd_open_valid),
      .i_rd_open_bank   (rd_open_bank),
      .i_load_valid     (load_valid),
      .o_load_ready     (load_ready),
      .i_load_bank      (load_bank),
      .i_load_f         (load_f),
      .i_load_dir       (load_dir),
      .i_load_swaps     (load_swaps),
      .i_rd_close_valid (rd_close_valid),
      .i_rd_close_bank  (rd_close_bank),
      .i_free_job_valid (free_job_valid),
      .i_free_job       (free_job),
      .i_swap_done      (swap_done),
      .o_wload_valid    (wload_valid),
      .o_wload_dir      (wload_dir),
      .o_wload_index    (wload_index),
      .o_wload_data     (wload_data),
      .o_wload_exp      (wload_exp),
      .o_wload_gain     (wload_gain),
      .o_load_zero_valid(load_zero_valid),
      .o_load_zero      (load_zero),
      .o_load_done      (load_done),
      .o_tb_full_valid  (tb_full_valid),
      .o_tb_full_job    (tb_full_job),
      .o_tb_full_t      (tb_full_t)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Random source
  logic [31:0] state = 32'h1b87_3593;

  function automatic logic [31:0] draw();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic bit chance(int percent);
    return int'(draw() % 100) < percent;
  endfunction

  function automatic logic [ANT_DATA_W-1:0] draw_word();
    logic [ANT_DATA_W-1:0] word;
    for (int i = 0; i < ANT_DATA_W / 32; i++) begin
      word[32*i+:32] = draw();
    end
    return word;
  endfunction

  bit poison_next;

  function automatic logic [ANT_DATA_W-1:0] draw_sideband(bit zero);
    sideband_t side;
    side = sideband_t'(draw_word());
    for (int k = 0; k < K_MAX; k++) begin
      side.base_exp[k] = EXP_W'(int'(draw() % 100) - 40);
    end
    // Failed and poisoned blocks take turns
    side.failed = zero && !poison_next;
    side.poison = zero && poison_next;
    if (zero) poison_next = !poison_next;
    return ANT_DATA_W'(side);
  endfunction

  // Reference of the banks and the stored words, keyed by bank and address
  bank_state_e ref_state[BANKS];
  logic [JOB_W-1:0] ref_job[BANKS];
  logic [TB_W-1:0] ref_t[BANKS];
  logic [ANT_DATA_W-1:0] mem[int];
  bit full_due;
  logic [JOB_W-1:0] full_job;
  logic [TB_W-1:0] full_t;
  int full_count;

  function automatic int key(int bank, int f, int index);
    return bank * 65536 + f * SLOT_WORDS + index;
  endfunction

  // Write target: the filling bank of the time block, or the first free bank if none fills
  function automatic int target(logic [JOB_W-1:0] job, logic [TB_W-1:0] t);
    for (int b = 0; b < BANKS; b++) begin
      if (ref_state[b] == BANK_FILLING && ref_job[b] == job && ref_t[b] == t) return b;
    end
    if (ref_state[0] == BANK_FILLING || ref_state[1] == BANK_FILLING) return -1;
    for (int b = 0; b < BANKS; b++) begin
      if (ref_state[b] == BANK_FREE) return b;
    end
    return -1;
  endfunction

  // o_wr_ready answers the job and t of the cycle before
  bit prev_rst_n = 1'b0;
  logic [JOB_W-1:0] prev_job;
  logic [TB_W-1:0] prev_t;
  bit prev_waiting = 1'b0;
  int ready_waits;

  always @(posedge clk) begin
    bit ready;
    int bank;
    bit closes;
    bank_state_e next_state[BANKS];
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        ref_state[b] = BANK_FREE;
      end
      full_due = 1'b0;
    end else begin
      // Outputs of the cycle that ends here
      for (int b = 0; b < BANKS; b++) begin
        if (bank_state[b] != ref_state[b]
            || (ref_state[b] != BANK_FREE && (bank_job[b] != ref_job[b] || bank_t[b] != ref_t[b])))
        begin
          $fatal(1, "cycle %0d: bank %0d state %s job %0d t %0d, expected %s job %0d t %0d", cycle,
                 b, bank_state[b].name(), bank_job[b], bank_t[b], ref_state[b].name(), ref_job[b],
                 ref_t[b]);
        end
      end
      if (tb_full_valid != full_due
          || (full_due && (tb_full_job != full_job || tb_full_t != full_t)))
      begin
        $fatal(1, "cycle %0d: tb_full %0b job %0d t %0d, expected %0b job %0d t %0d", cycle,
               tb_full_valid, tb_full_job, tb_full_t, full_due, full_job, full_t);
      end
      full_due = 1'b0;

      // Write handshake
      ready = prev_rst_n && target(prev_job, prev_t) >= 0;
      bank = target(wr_job, wr_t);
      if (wr_ready != ready) begin
        $fatal(1, "cycle %0d: o_wr_ready %0b, expected %0b", cycle, wr_ready, ready);
      end
      if (wr_valid && ready && bank < 0) begin
        $fatal(1, "cycle %0d: write of job %0d t %0d taken with no bank for it", cycle, wr_job,
               wr_t);
      end
      if (wr_valid && ready && prev_waiting) ready_waits++;
      prev_waiting = wr_valid && !ready;

      next_state = ref_state;
      closes = wr_index == WADDR_W'(SIDEBAND_WORD) && wr_tb_last;
      if (wr_valid && ready) begin
        mem[key(bank, int'(wr_f), int'(wr_index))] = wr_data;
        if (ref_state[bank] == BANK_FREE) begin
          ref_job[bank] = wr_job;
          ref_t[bank]   = wr_t;
        end
        next_state[bank] = closes ? BANK_FULL : BANK_FILLING;
        if (closes) begin
          full_due = 1'b1;
          full_job = wr_job;
          full_t   = wr_t;
          full_count++;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (free_job_valid && ref_job[b] == free_job
            && (ref_state[b] == BANK_FILLING || ref_state[b] == BANK_FULL)) begin
          next_state[b] = BANK_FREE;
        end
        if (rd_open_valid && int'(rd_open_bank) == b && ref_state[b] == BANK_FULL
            && next_state[b] == BANK_FULL) begin
          next_state[b] = BANK_READING;
        end
        if (rd_close_valid && int'(rd_close_bank) == b && ref_state[b] == BANK_READING) begin
          next_state[b] = BANK_FREE;
        end
      end
      ref_state = next_state;
    end
    prev_rst_n = rst_n;
    prev_job = wr_job;
    prev_t = wr_t;
  end

  // Swaps and their done pulses, one at most per cycle
  int swaps_issued = 0;
  int pulse_cycle[$];
  bit pulse_at[int];

  always @(negedge clk) begin
    swap_done <= pulse_at.exists(cycle);
  end

  // A swap whose done pulse comes delay cycles from now, after every earlier pulse
  task automatic issue_swap(int delay);
    int at;
    at = cycle + delay;
    if (pulse_cycle.size() != 0 && at <= pulse_cycle[$]) at = pulse_cycle[$] + 1;
    swaps_issued++;
    pulse_cycle.push_back(at);
    pulse_at[at] = 1'b1;
  endtask

  // Expected load stream, by cycle
  typedef struct {
    int   accept;
    int   bank;
    int   f;
    dir_e dir;
  } load_t;

  load_t loads[$];
  bit check_stream = 1'b1;
  int zero_at[int];
  int word_load_at[int];
  int word_index_at[int];
  int done_at[int];
  int words_checked;
  int gains_checked;
  int loads_done;
  int failed_loads;
  int poisoned_loads;
  int back_to_back;
  int accepts_seen;
  int last_release;
  int hits;
  int wrap_hits;
  int held_hits;
  int held_misses;
  int after_hits;
  int after_misses;

  // Read-ahead: the slot after the last load's in its bank, until that bank closes
  int ahead_bank = -1;
  int ahead_f;
  dir_e ahead_dir;
  int tb_blocks[int];

  function automatic logic [1:0][EXP_W-1:0] word_exp(logic [ANT_DATA_W-1:0] side_bits, dir_e dir,
                                                     int index);
    sideband_t side = sideband_t'(side_bits);
    logic [1:0][EXP_W-1:0] e;
    if (dir == DIR_UL) begin
      e[0] = EXP_W'(int'($signed(side.base_exp[index/2])) - int'(side.shift[index]));
      e[1] = e[0];
    end else begin
      e[0] = EXP_W'(int'($signed(side.base_exp[0])) - int'(side.shift[2*index]));
      e[1] = EXP_W'(int'($signed(side.base_exp[0])) - int'(side.shift[2*index+1]));
    end
    return e;
  endfunction

  always @(posedge clk) begin
    load_t l;
    sideband_t side;
    int i;
    logic [ANT_DATA_W-1:0] word;
    logic [1:0][EXP_W-1:0] e;
    logic [GAIN_W-1:0] g;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    // A wrong sequence leaves the stream undefined, so the rules test does not look at it
    if (rst_n && check_stream) begin
      // Zero flag at the start of each load
      if (load_zero_valid != zero_at.exists(cycle)) begin
        $fatal(1, "cycle %0d: o_load_zero_valid %0b, expected %0b", cycle, load_zero_valid,
               zero_at.exists(cycle));
      end
      if (load_zero_valid) begin
        l = loads[zero_at[cycle]];
        side = sideband_t'(mem[key(l.bank, l.f, SIDEBAND_WORD)]);
        if (load_zero != (side.failed || side.poison)) begin
          $fatal(1, "cycle %0d: bank %0d block %0d o_load_zero %0b, expected %0b", cycle, l.bank,
                 l.f, load_zero, side.failed || side.poison);
        end
        if (side.failed) failed_loads++;
        if (side.poison) poisoned_loads++;
      end

      // Words with their exponents
      if (wload_valid != word_load_at.exists(cycle)) begin
        $fatal(1, "cycle %0d: o_wload_valid %0b, expected %0b", cycle, wload_valid,
               word_load_at.exists(cycle));
      end
      if (wload_valid) begin
        l = loads[word_load_at[cycle]];
        i = word_index_at[cycle];
        word = mem[key(l.bank, l.f, i)];
        e = word_exp(mem[key(l.bank, l.f, SIDEBAND_WORD)], l.dir, i);
        if (wload_index != WORD_W'(i) || wload_dir != l.dir || wload_data != word) begin
          $fatal(1,
                 "cycle %0d: bank %0d block %0d word %0d: index %0d dir %0d data %h, expected %h",
                 cycle, l.bank, l.f, i, wload_index, wload_dir, wload_data, word);
        end
        if (wload_exp[0] != e[0] || (l.dir == DIR_DL && wload_exp[1] != e[1])) begin
          $fatal(1, "cycle %0d: bank %0d block %0d word %0d: exponents %0d %0d, expected %0d %0d",
                 cycle, l.bank, l.f, i, $signed(wload_exp[0]), $signed(wload_exp[1]),
                 $signed(e[0]), $signed(e[1]));
        end

        // Uplink words carry their layer's gain, downlink words none
        side = sideband_t'(mem[key(l.bank, l.f, SIDEBAND_WORD)]);
        g = l.dir == DIR_UL ? side.gain[i/2] : '0;
        if (wload_gain != g) begin
          $fatal(1, "cycle %0d: bank %0d block %0d word %0d: gain %h, expected %h", cycle, l.bank,
                 l.f, i, wload_gain, g);
        end
        if (g != '0) gains_checked++;
        words_checked++;
      end

      if (load_done != done_at.exists(cycle)) begin
        $fatal(1, "cycle %0d: o_load_done %0b, expected %0b", cycle, load_done, done_at.exists(
               cycle));
      end
      if (load_done) loads_done++;
    end
  end

  // Rule flags seen since the last clear
  logic [RULES-1:0] flags_seen;
  bit clear_flags;

  always @(posedge clk) begin
    if (!rst_n || clear_flags) begin
      flags_seen <= '0;
    end else begin
      flags_seen <= flags_seen | u_dut.rule_flags;
    end
  end

  // Drivers
  // Inputs change and outputs are looked at on the falling edge, away from the DUT's edge.
  task automatic step();
    @(negedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // One block of 32 words and the sideband, with random gaps; the valid stays up until taken
  task automatic write_block(int job, int t, int f, bit tb_last, bit zero);
    bit taken;
    // Like lm_wbuild, show a new job and t for a cycle before the first write
    if (wr_job != JOB_W'(job) || wr_t != TB_W'(t)) begin
      wr_job = JOB_W'(job);
      wr_t   = TB_W'(t);
      step();
    end
    for (int i = 0; i < SLOT_WORDS; i++) begin
      wr_valid = 1'b1;
      wr_job = JOB_W'(job);
      wr_t = TB_W'(t);
      wr_f = FB_W'(f);
      wr_index = WADDR_W'(i);
      wr_data = i == SIDEBAND_WORD ? draw_sideband(zero) : draw_word();
      wr_tb_last = tb_last && i == SIDEBAND_WORD;
      do begin
        #1 taken = wr_ready;
        step();
      end while (!taken);
      wr_valid = 1'b0;
      if (chance(20)) idle(1 + int'(draw() % 3));
    end
  endtask

  task automatic write_time_block(int job, int t, int blocks);
    tb_blocks[16*job+t] = blocks;
    for (int f = 0; f < blocks; f++) begin
      write_block(job, t, f, f == blocks - 1, chance(25));
    end
  endtask

  // A load, held until accepted; with open set its first cycle also opens the bank. With a swap
  // delay the load follows a swap whose done pulse comes that many cycles after the request.
  bit swap_passed;

  task automatic load(int bank, int f, dir_e dir, bit open, int swap_delay = 0);
    load_t l;
    bit taken;
    bit hit;
    int accept;
    int blocks;
    int pulse;
    int base;
    int release_at;
    if (swap_delay > 0) issue_swap(swap_delay);
    load_valid = 1'b1;
    load_bank = 1'(bank);
    load_f = FB_W'(f);
    load_dir = dir;
    load_swaps = SWAP_SEQ_W'(swaps_issued);
    rd_open_valid = open;
    rd_open_bank = 1'(bank);
    do begin
      #1 taken = load_ready;
      accept = cycle;
      if (!taken) begin
        step();
        rd_open_valid = 1'b0;
      end
    end while (!taken);
    l = '{accept: accept, bank: bank, f: f, dir: dir};
    loads.push_back(l);
    hit = ahead_bank == bank && ahead_f == f && ahead_dir == dir;

    // Word 0 waits for the cycle after the pulse of the load's last swap
    pulse = swaps_issued == 0 ? -2 : pulse_cycle[swaps_issued-1];
    base = accept + (hit ? HIT_RELEASE_AT : LOAD_RELEASE_AT);
    release_at = base > pulse + 1 ? base : pulse + 1;
    zero_at[accept+(hit?HIT_ZERO_AT : LOAD_ZERO_AT)] = loads.size() - 1;
    for (int i = 0; i < WORDS_PER_BLOCK; i++) begin
      word_load_at[release_at+1+i]  = loads.size() - 1;
      word_index_at[release_at+1+i] = i;
    end
    done_at[release_at+WORDS_PER_BLOCK] = loads.size() - 1;

    if (release_at > base) begin
      if (hit) held_hits++;
      else held_misses++;
    end else if (swap_passed) begin
      if (hit) after_hits++;
      else after_misses++;
    end
    swap_passed = 1'b0;
    if (accepts_seen > 0 && accept - last_release == NEXT_ACCEPT_AT) begin
      back_to_back++;
    end
    accepts_seen++;
    last_release = release_at;
    hits += int'(hit);
    wrap_hits += int'(hit && f == 0);
    blocks = tb_blocks[16*int'(bank_job[bank])+int'(bank_t[bank])];
    ahead_bank = bank;
    ahead_f = f == blocks - 1 ? 0 : f + 1;
    ahead_dir = dir;
    step();
    rd_open_valid = 1'b0;
    load_valid = 1'b0;
  endtask

  // A swap whose done pulse has passed by the time of the next request. Like lm_seq, we swap only
  // once the last load is done.
  task automatic swap_ahead();
    while (loads_done != loads.size()) step();
    issue_swap(1);
    idle(3);
    swap_passed = 1'b1;
  endtask

  // Until the last read of the current load is issued
  task automatic finish_reads();
    while (!load_ready) step();
  endtask

  task automatic command(string what, int value);
    case (what)
      "open": begin
        rd_open_valid = 1'b1;
        rd_open_bank  = 1'(value);
      end
      "close": begin
        rd_close_valid = 1'b1;
        rd_close_bank  = 1'(value);
        if (ahead_bank == value) ahead_bank = -1;
      end
      default: begin
        free_job_valid = 1'b1;
        free_job = JOB_W'(value);
      end
    endcase
    step();
    rd_open_valid  = 1'b0;
    rd_close_valid = 1'b0;
    free_job_valid = 1'b0;
  endtask

  task automatic wait_state(int bank, bank_state_e want);
    while (bank_state[bank] != want) step();
  endtask

  task automatic expect_state(int bank, bank_state_e want);
    if (bank_state[bank] != want) begin
      $fatal(1, "cycle %0d: bank %0d is %s, expected %s", cycle, bank, bank_state[bank].name(),
             want.name());
    end
  endtask

  // Loads of every block of a bank, back to back, in a random direction that the bank keeps
  task automatic load_blocks(int bank, int blocks, bit open_first);
    dir_e dir;
    dir = chance(50) ? DIR_UL : DIR_DL;
    for (int f = 0; f < blocks; f++) begin
      load(bank, f, dir, open_first && f == 0);
    end
  endtask

  // Normal operation over four time blocks and two cancelled jobs
  task automatic run_normal();
    fork
      begin
        write_time_block(3, 0, 4);
        write_time_block(3, 1, 5);
        write_time_block(3, 2, 3);
      end
      begin
        // Time block 0: open with the first load
        wait_state(0, BANK_FULL);
        load_blocks(0, 4, 1'b1);
        load(0, 2, DIR_DL, 1'b0);
        // Boundary: the next bank opens with its first preload while bank 0 still reads
        wait_state(1, BANK_FULL);
        load(1, 0, DIR_UL, 1'b1);
        expect_state(0, BANK_READING);
        expect_state(1, BANK_READING);
        command("close", 0);
        load_blocks(1, 5, 1'b0);
        // Time block 2 fills bank 0 once it is free
        wait_state(0, BANK_FULL);
        command("open", 0);
        finish_reads();
        command("close", 1);
        load_blocks(0, 3, 1'b0);
        // Block 0 again, as in the next symbol, from the read-ahead past the last block
        load(0, 0, ahead_dir, 1'b0);
        finish_reads();
        command("close", 0);
      end
    join
    idle(LOAD_DONE_AT + 2);

    // Job 9 is cancelled while filling, then again once full, beside a full bank of job 10
    write_time_block(10, 0, 2);
    write_block(9, 0, 0, 1'b0, 1'b0);
    expect_state(1, BANK_FILLING);
    command("free_job", 9);
    expect_state(0, BANK_FULL);
    expect_state(1, BANK_FREE);
    write_time_block(9, 1, 2);
    expect_state(1, BANK_FULL);
    command("free_job", 9);
    expect_state(1, BANK_FREE);
    expect_state(0, BANK_FULL);
    command("open", 0);
    load_blocks(0, 2, 1'b0);
    finish_reads();
    command("close", 0);
    idle(LOAD_DONE_AT + 2);

    // Swap hold: requests ahead of their swap-done pulse wait, requests behind it do not
    write_time_block(4, 0, 4);
    wait_state(0, BANK_FULL);
    load(0, 0, DIR_UL, 1'b1, 6);
    finish_reads();
    load(0, 1, DIR_UL, 1'b0, 9);
    swap_ahead();
    load(0, 2, DIR_UL, 1'b0);
    finish_reads();
    load(0, 3, DIR_UL, 1'b0, 1);
    swap_ahead();
    load(0, 1, DIR_DL, 1'b0);
    finish_reads();
    load(0, 2, DIR_DL, 1'b0, 4);
    finish_reads();
    load(0, 0, DIR_DL, 1'b0, 5);
    finish_reads();
    command("close", 0);
    idle(LOAD_DONE_AT + 2);
  endtask

  // Each wrong command must raise its flags
  task automatic expect_flags(logic [RULES-1:0] want, string what);
    idle(2);
    if ((flags_seen & want) != want) begin
      $fatal(1, "cycle %0d: %s raised rule flags %b, expected %b", cycle, what, flags_seen, want);
    end
    $display("%s: rule flags %b", what, flags_seen);
    clear_flags = 1'b1;
    step();
    clear_flags = 1'b0;
  endtask

  // A load whose swap-done pulse is late sends nothing until the cycle after the pulse's count
  task automatic run_late_swap();
    int pulse;
    write_time_block(2, 0, 1);
    wait_state(0, BANK_FULL);
    load(0, 0, DIR_UL, 1'b1, 200);
    pulse = pulse_cycle[$];
    while (cycle <= pulse + 1) begin
      if (wload_valid) $fatal(1, "cycle %0d: word %0d before the swap done", cycle, wload_index);
      step();
    end
    if (!wload_valid || wload_index != '0) begin
      $fatal(1, "cycle %0d: word 0 not sent after the swap done at %0d", cycle, pulse);
    end
    while (!load_done) step();
    step();
    command("close", 0);
    $display("late swap: word 0 left %0d cycles after its accept", pulse + 2 - loads[$].accept);
  endtask

  task automatic run_rules();
    run_late_swap();

    // Legal set-up raises nothing
    write_block(1, 0, 0, 1'b0, 1'b0);
    idle(2);
    if (flags_seen != '0) $fatal(1, "flags %b after a legal write", flags_seen);
    expect_state(0, BANK_FILLING);

    $assertoff(0, tb_lm_wstore.u_dut);

    // Load from a filling bank while it is written
    fork
      load(0, 0, DIR_UL, 1'b0);
      write_block(1, 0, 1, 1'b0, 1'b0);
    join
    idle(LOAD_DONE_AT);
    expect_flags(RULES'(6'b01_0010), "load from a filling bank, during writes");

    // Open and close out of turn
    command("open", 0);
    expect_flags(RULES'(6'b00_0100), "open of a filling bank");
    command("close", 0);
    expect_flags(RULES'(6'b00_1000), "close of a filling bank");
    expect_state(0, BANK_FILLING);

    // Write into a time block whose bank is already reading
    write_block(1, 0, 3, 1'b1, 1'b0);
    command("open", 0);
    expect_state(0, BANK_READING);
    clear_flags = 1'b1;
    step();
    clear_flags = 1'b0;
    write_block(1, 0, 0, 1'b0, 1'b0);
    expect_flags(RULES'(6'b00_0001), "write to a reading bank");
    command("close", 0);
    command("close", 1);
    expect_flags(RULES'(6'b00_1000), "close of a free bank");

    $asserton(0, tb_lm_wstore.u_dut);
    idle(4);
  endtask

  string test;

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      test = "wstore_normal";
    end
    rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_job = '0;
    wr_t = '0;
    wr_f = '0;
    wr_index = '0;
    wr_data = '0;
    wr_tb_last = 1'b0;
    rd_open_valid = 1'b0;
    rd_open_bank = 1'b0;
    load_valid = 1'b0;
    load_bank = 1'b0;
    load_f = '0;
    load_dir = DIR_UL;
    load_swaps = '0;
    swap_passed = 1'b0;
    rd_close_valid = 1'b0;
    rd_close_bank = 1'b0;
    free_job_valid = 1'b0;
    free_job = '0;
    clear_flags = 1'b0;
    idle(4);
    rst_n = 1'b1;
    step();

    if (test == "wstore_rules") begin
      check_stream = 1'b0;
      run_rules();
    end else begin
      run_normal();
      if (flags_seen != '0) $fatal(1, "rule flags %b in a legal run", flags_seen);
      $display("loads %0d (back to back %0d, read ahead %0d), failed %0d, poisoned %0d",
               loads_done, back_to_back, hits, failed_loads, poisoned_loads);
      $display("words %0d (uplink gains %0d), full time blocks %0d", words_checked, gains_checked,
               full_count);
      $display("swap holds: %0d hits and %0d misses waited, %0d and %0d went behind their swap",
               held_hits, held_misses, after_hits, after_misses);
      $display("writes that waited for o_wr_ready: %0d", ready_waits);
      if (loads_done != loads.size() || back_to_back < 10 || hits < 5 || wrap_hits == 0
          || hits == loads.size()
          || failed_loads == 0 || poisoned_loads == 0 || gains_checked == 0
          || held_hits == 0 || held_misses == 0 || after_hits == 0 || after_misses == 0
          || ready_waits == 0
          || words_checked != WORDS_PER_BLOCK * loads.size()) begin
        $fatal(1, "traffic missed a case");
      end
    end
    $display("TEST PASSED %s", test);
    $finish;
  end

endmodule
