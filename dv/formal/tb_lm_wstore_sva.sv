// lm_wstore under random legal writes, opens, loads, closes and frees, with its bank checker bound

module tb_lm_wstore_sva;
  import lm_pkg::*;

  localparam int CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic wr_valid = 1'b0;
  logic [JOB_W-1:0] wr_job = '0;
  logic [TB_W-1:0] wr_t = '0;
  logic [FB_W-1:0] wr_f = '0;
  logic [WADDR_W-1:0] wr_index = '0;
  logic [ANT_DATA_W-1:0] wr_data = '0;
  logic wr_tb_last = 1'b0;
  logic wr_ready;
  bank_state_e bank_state[BANKS];
  logic [JOB_W-1:0] bank_job[BANKS];
  logic [TB_W-1:0] bank_t[BANKS];
  logic rd_open_valid = 1'b0;
  logic rd_open_bank = 1'b0;
  logic load_valid = 1'b0;
  logic load_ready;
  logic load_bank = 1'b0;
  logic [FB_W-1:0] load_f = '0;
  dir_e load_dir = DIR_UL;
  logic [SWAP_SEQ_W-1:0] load_swaps = '0;
  logic swap_done = 1'b0;
  logic rd_close_valid = 1'b0;
  logic rd_close_bank = 1'b0;
  logic free_job_valid = 1'b0;
  logic [JOB_W-1:0] free_job = '0;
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

  // Writer state: the time block being written and the write on the port
  int blocks;
  int word;
  bit cancelled;
  bit tag_changed;
  bit write_taken;
  bit free_due;
  logic [JOB_W-1:0] free_pending_job;

  // Reader state
  bit load_busy;
  bit load_ending;
  bit load_taken;
  int loads;
  int closes;
  int frees;
  int time_blocks;

  // Swaps: a new load may follow a swap whose done pulse comes up to nine cycles after the
  // request, which must hold its word 0
  int swaps;
  int done_at[$];
  int held_loads;
  int cycle;

  // Next time block of the writer; tags advance like queue entries
  task automatic next_time_block();
    if (wr_t == TB_W'(3) || cancelled) begin
      wr_job = wr_job + 1'b1;
      wr_t   = '0;
    end else begin
      wr_t = wr_t + 1'b1;
    end
    wr_f = '0;
    word = 0;
    blocks = $urandom_range(3, 1);
    cancelled = 1'b0;
    tag_changed = 1'b1;
    time_blocks++;
  endtask

  // Present the current word, or the sideband when the block's words are done
  task automatic present_write();
    wr_index = word < WORDS_PER_BLOCK ? WADDR_W'(word) : WADDR_W'(SIDEBAND_WORD);
    wr_tb_last = word == WORDS_PER_BLOCK && int'(wr_f) == blocks - 1;
    wr_data = {($bits(wr_data) / 32) {$urandom()}};
  endtask

  task automatic drive_writer();
    if (write_taken) begin
      if (word == WORDS_PER_BLOCK) begin
        word = 0;
        if (wr_tb_last) begin
          wr_valid = 1'b0;
          next_time_block();
        end else begin
          wr_f = wr_f + 1'b1;
        end
      end else begin
        word++;
      end
    end

    // A cancelled job stops writing at a block boundary and its bank is freed a little later
    if (!wr_valid && word == 0 && !free_due && $urandom_range(15) == 0 && job_has_bank()) begin
      free_due = 1'b1;
      free_pending_job = wr_job;
      cancelled = 1'b1;
      next_time_block();
    end

    // Like lm_wbuild, a new job or t is shown for a cycle before its first write
    if (tag_changed) begin
      wr_valid = 1'b0;
      tag_changed = 1'b0;
    end else if (wr_valid && !write_taken) begin
      // Held until taken
    end else begin
      wr_valid = $urandom_range(3) != 0;
      if (wr_valid) present_write();
    end
  endtask

  function automatic bit job_has_bank();
    for (int b = 0; b < BANKS; b++) begin
      if (bank_state[b] inside {BANK_FILLING, BANK_FULL} && bank_job[b] == wr_job) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit freed_now(int b);
    return free_job_valid && free_job == bank_job[b] &&
        (bank_state[b] == BANK_FILLING || bank_state[b] == BANK_FULL);
  endfunction

  // A new request, sometimes behind a swap whose done pulse is still to come
  task automatic start_load(int bank);
    load_valid = 1'b1;
    load_bank = 1'(bank);
    load_f = FB_W'($urandom_range(2));
    load_dir = dir_e'($urandom_range(1));
    if ($urandom_range(2) != 0) begin
      int at;
      swaps++;
      at = cycle + $urandom_range(8);
      if (done_at.size() != 0 && at <= done_at[$]) at = done_at[$] + 1;
      done_at.push_back(at);
      held_loads++;
    end
    load_swaps = SWAP_SEQ_W'(swaps);
  endtask

  task automatic drive_swaps();
    swap_done = done_at.size() != 0 && done_at[0] <= cycle;
    if (swap_done) void'(done_at.pop_front());
  endtask

  task automatic drive_reader();
    int pick;

    rd_open_valid  = 1'b0;
    rd_close_valid = 1'b0;
    if (load_taken) begin
      load_valid = 1'b0;
      load_busy  = 1'b1;
      loads++;
    end
    // The store counts a load as in flight up to the cycle of o_load_done
    if (load_ending) load_busy = 1'b0;
    load_ending = load_done;

    // Open a full bank, sometimes with its first load in the same cycle
    pick = $urandom_range(BANKS - 1);
    if (bank_state[pick] == BANK_FULL && !freed_now(pick) && $urandom_range(3) == 0) begin
      rd_open_valid = 1'b1;
      rd_open_bank  = 1'(pick);
      if (!load_busy && !load_valid && $urandom_range(1) == 0) begin
        start_load(pick);
      end
    end

    // Load from a reading bank, or close it once no load is in flight
    pick = $urandom_range(BANKS - 1);
    if (!load_busy && !load_valid && bank_state[pick] == BANK_READING) begin
      if ($urandom_range(5) == 0) begin
        rd_close_valid = 1'b1;
        rd_close_bank  = 1'(pick);
        closes++;
      end else if ($urandom_range(1) == 0) begin
        start_load(pick);
      end
    end
  endtask

  task automatic drive_free();
    free_job_valid = 1'b0;
    if (free_due && $urandom_range(7) == 0) begin
      free_job_valid = 1'b1;
      free_job = free_pending_job;
      free_due = 1'b0;
      frees++;
    end
  endtask

  // Inputs change after the falling edge. A handshake is judged just before the rising edge and
  // acted on at the next falling edge.
  initial begin
    string name;
    if (!$value$plusargs("name=%s", name)) name = "wstore_sva";

    blocks = 1;
    word = 0;
    cancelled = 1'b0;
    free_due = 1'b0;
    load_busy = 1'b0;
    load_ending = 1'b0;
    loads = 0;
    closes = 0;
    frees = 0;
    time_blocks = 0;
    tag_changed = 1'b0;
    swaps = 0;
    held_loads = 0;
    write_taken = 1'b0;
    load_taken = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive_swaps();
      drive_free();
      drive_writer();
      drive_reader();
      #1;
      write_taken = wr_valid && wr_ready;
      load_taken  = load_valid && load_ready;
    end

    $display("time blocks %0d, loads %0d (%0d behind a later swap), closes %0d, frees %0d",
             time_blocks, loads, held_loads, closes, frees);
    if (loads < 100 || held_loads < 50 || closes < 20 || frees < 5) begin
      $error("stimulus too thin");
      $finish;
    end
    $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
