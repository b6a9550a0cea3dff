// Two-bank weight store between the weight build and the filter
//
// Each bank is a single-port RAM that holds one time block, as a sideband word and 32 weight words
// per block slot. Banks go from free through filling and full to reading, with lm_wbuild writing
// the filling bank and lm_seq opening, loading from and closing the reading one. A load request is
// registered before it forms a bank address. The load then reads the slot's sideband word and words
// 0 and 1, holds word 0 until the array has reported the swap that frees the shadow set, and then
// streams the 32 words into the set with their exponents.
module lm_wstore
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Writes from lm_wbuild
    input  logic                  i_wr_valid,
    input  logic [     JOB_W-1:0] i_wr_job,
    input  logic [      TB_W-1:0] i_wr_t,
    input  logic [      FB_W-1:0] i_wr_f,
    input  logic [   WADDR_W-1:0] i_wr_index,
    input  logic [ANT_DATA_W-1:0] i_wr_data,
    input  logic                  i_wr_tb_last,
    output logic                  o_wr_ready,

    // Bank state
    output bank_state_e             o_bank_state[BANKS],
    output logic        [JOB_W-1:0] o_bank_job  [BANKS],
    output logic        [ TB_W-1:0] o_bank_t    [BANKS],

    // Commands from lm_seq
    input  logic                  i_rd_open_valid,
    input  logic                  i_rd_open_bank,
    input  logic                  i_load_valid,
    output logic                  o_load_ready,
    input  logic                  i_load_bank,
    input  logic [      FB_W-1:0] i_load_f,
    input  dir_e                  i_load_dir,
    input  logic [SWAP_SEQ_W-1:0] i_load_swaps,
    input  logic                  i_rd_close_valid,
    input  logic                  i_rd_close_bank,
    input  logic                  i_free_job_valid,
    input  logic [     JOB_W-1:0] i_free_job,

    // Swaps from lm_array
    input logic i_swap_done,

    // Load stream into the array's shadow set
    output logic                             o_wload_valid,
    output dir_e                             o_wload_dir,
    output logic [    WORD_W-1:0]            o_wload_index,
    output logic [ANT_DATA_W-1:0]            o_wload_data,
    output logic [           1:0][EXP_W-1:0] o_wload_exp,
    output logic [    GAIN_W-1:0]            o_wload_gain,
    output logic                             o_load_zero_valid,
    output logic                             o_load_zero,
    output logic                             o_load_done,

    // Time block complete
    output logic             o_tb_full_valid,
    output logic [JOB_W-1:0] o_tb_full_job,
    output logic [ TB_W-1:0] o_tb_full_t
);

  localparam int SLOT_WORDS = WORDS_PER_BLOCK + 1;
  localparam int DEPTH = NFB_MAX * SLOT_WORDS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(WORDS_PER_BLOCK - 1);
  localparam logic [WORD_W-1:0] FIRST_STREAM_WORD = WORD_W'(2);

  // Bank states and write target
  bank_state_e state_r[BANKS];
  bank_state_e state_nxt[BANKS];
  logic [JOB_W-1:0] job_r[BANKS];
  logic [JOB_W-1:0] job_nxt[BANKS];
  logic [TB_W-1:0] t_r[BANKS];
  logic [TB_W-1:0] t_nxt[BANKS];

  logic [BANKS-1:0] filling;
  logic [BANKS-1:0] free;
  logic [BANKS-1:0] fill_match;
  logic [BANKS-1:0] closed_match;
  logic [BANKS-1:0] job_freed;
  logic [BANKS-1:0] turns_full;
  logic [BANKS-1:0] filling_nxt;
  logic [BANKS-1:0] free_nxt;
  logic [BANKS-1:0] fill_match_nxt;
  logic wr_ready_now;
  logic wr_ready_nxt;
  logic wr_ready_r;
  logic wr_accept;
  logic wr_bank;
  logic wr_closes;

  logic write_valid_r;
  logic write_bank_r;
  logic [ADDR_W-1:0] write_addr_r;
  logic [ANT_DATA_W-1:0] write_data_r;

  // Load fetch
  typedef enum logic [2:0] {
    FETCH_IDLE     = 3'd0,
    FETCH_SIDEBAND = 3'd1,
    FETCH_WORD0    = 3'd2,
    FETCH_WORD1    = 3'd3,
    FETCH_HELD     = 3'd4,
    FETCH_STREAM   = 3'd5
  } fetch_e;

  fetch_e fetch_r;
  fetch_e fetch_nxt;
  logic owned_r;
  logic owned_nxt;
  logic fetch_bank_r;
  logic [ADDR_W-1:0] fetch_base_r;
  logic [FB_W-1:0] fetch_f_r;
  dir_e fetch_dir_r;
  logic [WORD_W-1:0] fetch_word_r;
  logic [SWAP_SEQ_W-1:0] swaps_r;
  logic fetch_reading;
  logic fetch_reads;
  logic [FB_W-1:0] last_slot_r[BANKS];
  logic [FB_W-1:0] ahead_f;
  logic ahead_start;

  logic load_ready_r;
  logic load_accept;
  logic load_hit;
  logic [SWAP_SEQ_W-1:0] swap_count_r;
  logic release_word0;

  // Load request register
  logic req_valid_r;
  logic req_hit_r;
  logic req_bank_r;
  logic [FB_W-1:0] req_f_r;
  dir_e req_dir_r;
  logic [ADDR_W-1:0] req_base_r;
  logic req_hit;

  logic read_en;
  logic read_sideband;
  logic read_bank;
  logic [ADDR_W-1:0] read_base;
  logic [WORD_W-1:0] read_word;
  dir_e read_dir;
  logic [ADDR_W-1:0] read_addr;

  // Read data and output stage
  logic data_valid_r;
  logic data_sideband_r;
  logic data_bank_r;
  dir_e data_dir_r;
  logic [WORD_W-1:0] data_index_r;
  logic [ANT_DATA_W-1:0] rdata[BANKS];
  logic [ANT_DATA_W-1:0] data;
  logic stage_sideband;
  logic stage_word0;
  logic stage_next;
  logic flow_r;
  // Only the exponents, gains and zero flags of the sideband are used here
  /* verilator lint_off UNUSEDSIGNAL */
  sideband_t sideband;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [K_MAX-1:0][EXP_W-1:0] base_exp_r;
  logic [M_MAX-1:0][SHIFT_W-1:0] shift_r;
  logic [K_MAX-1:0][GAIN_W-1:0] gain_r;
  logic signed [EXP_W-1:0] word_exp[2];

  logic wload_valid_r;
  dir_e wload_dir_r;
  logic [WORD_W-1:0] wload_index_r;
  logic [ANT_DATA_W-1:0] wload_data_r;
  logic [1:0][EXP_W-1:0] wload_exp_r;
  logic [GAIN_W-1:0] wload_gain_r;
  logic load_done_r;
  logic zero_valid_r;
  logic zero_r;
  logic tb_full_valid_r;
  logic [JOB_W-1:0] tb_full_job_r;
  logic [TB_W-1:0] tb_full_t_r;

  logic [BANKS-1:0] ram_en;
  logic [BANKS-1:0] ram_we;
  logic [ADDR_W-1:0] ram_addr[BANKS];

  // Write target
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      filling[b] = state_r[b] == BANK_FILLING;
      free[b] = state_r[b] == BANK_FREE;
      fill_match[b] = filling[b] && job_r[b] == i_wr_job && t_r[b] == i_wr_t;
      closed_match[b] = (state_r[b] == BANK_FULL || state_r[b] == BANK_READING)
          && job_r[b] == i_wr_job && t_r[b] == i_wr_t;
      job_freed[b] = i_free_job_valid && (filling[b] || state_r[b] == BANK_FULL)
          && job_r[b] == i_free_job;
    end
  end

  assign wr_ready_now = |fill_match || (!(|filling) && |free);
  assign wr_accept = i_wr_valid && wr_ready_r;
  assign wr_bank = |fill_match ? fill_match[1] : !free[0];
  assign wr_closes = i_wr_index == WADDR_W'(SIDEBAND_WORD) && i_wr_tb_last;

  // Bank states
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      state_nxt[b]  = state_r[b];
      turns_full[b] = 1'b0;
      unique case (state_r[b])
        BANK_FREE: begin
          if (wr_accept && wr_bank == 1'(b)) begin
            state_nxt[b]  = wr_closes ? BANK_FULL : BANK_FILLING;
            turns_full[b] = wr_closes;
          end
        end
        BANK_FILLING: begin
          if (job_freed[b]) begin
            state_nxt[b] = BANK_FREE;
          end else if (wr_accept && wr_bank == 1'(b) && wr_closes) begin
            state_nxt[b]  = BANK_FULL;
            turns_full[b] = 1'b1;
          end
        end
        BANK_FULL: begin
          if (job_freed[b]) begin
            state_nxt[b] = BANK_FREE;
          end else if (i_rd_open_valid && i_rd_open_bank == 1'(b)) begin
            state_nxt[b] = BANK_READING;
          end
        end
        BANK_READING: begin
          if (i_rd_close_valid && i_rd_close_bank == 1'(b)) begin
            state_nxt[b] = BANK_FREE;
          end
        end
        default: begin
          state_nxt[b] = BANK_FREE;
        end
      endcase
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      job_nxt[b] = job_r[b];
      t_nxt[b]   = t_r[b];
      if (wr_accept && wr_bank == 1'(b) && free[b]) begin
        job_nxt[b] = i_wr_job;
        t_nxt[b]   = i_wr_t;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!i_rst_n) begin
        state_r[b] <= BANK_FREE;
        job_r[b] <= '0;
        t_r[b] <= '0;
      end else begin
        state_r[b] <= state_nxt[b];
        job_r[b] <= job_nxt[b];
        t_r[b] <= t_nxt[b];
      end
    end
  end

  assign o_bank_state = state_r;
  assign o_bank_job = job_r;
  assign o_bank_t = t_r;

  // Write ready
  // The flop answers this cycle's job and t against the bank states of the next cycle, so it
  // follows a bank turning full, a free_job and a close without delay. It is stale only for a
  // write whose job or t differ from the cycle before, which lm_wbuild never presents.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      filling_nxt[b] = state_nxt[b] == BANK_FILLING;
      free_nxt[b] = state_nxt[b] == BANK_FREE;
      fill_match_nxt[b] = filling_nxt[b] && job_nxt[b] == i_wr_job && t_nxt[b] == i_wr_t;
    end
  end

  assign wr_ready_nxt = |fill_match_nxt || (!(|filling_nxt) && |free_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ready_r <= 1'b0;
    end else begin
      wr_ready_r <= wr_ready_nxt;
    end
  end

  assign o_wr_ready = wr_ready_r;

  // Time block complete
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_full_valid_r <= 1'b0;
    end else begin
      tb_full_valid_r <= |turns_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|turns_full) begin
      tb_full_job_r <= i_wr_job;
      tb_full_t_r   <= i_wr_t;
    end
  end

  assign o_tb_full_valid = tb_full_valid_r;
  assign o_tb_full_job = tb_full_job_r;
  assign o_tb_full_t = tb_full_t_r;

  // Write stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= wr_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_accept) begin
      write_bank_r <= wr_bank;
      write_addr_r <= ADDR_W'(i_wr_f) * ADDR_W'(SLOT_WORDS) + ADDR_W'(i_wr_index);
      write_data_r <= i_wr_data;
    end
  end

  // Swap count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_count_r <= '0;
    end else begin
      swap_count_r <= swap_count_r + SWAP_SEQ_W'(i_swap_done);
    end
  end

  // Load request
  // The request waits a cycle in registers, with its slot's base address and its read-ahead
  // compare, so no input reaches the macros in one cycle. The fetch state cannot move in that
  // cycle, because ready is low while a read-ahead is under way and lm_seq closes no bank with a
  // load from it outstanding. The register sits inside the wait for the swap-done pulse, so it
  // delays only a load that does not wait for its swap.
  assign fetch_reading = state_r[fetch_bank_r] == BANK_READING;
  assign load_accept = i_load_valid && load_ready_r;
  assign req_hit = fetch_r == FETCH_HELD && fetch_reading && i_load_bank == fetch_bank_r
      && i_load_f == fetch_f_r && i_load_dir == fetch_dir_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= load_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_accept) begin
      req_hit_r <= req_hit;
      req_bank_r <= i_load_bank;
      req_f_r <= i_load_f;
      req_dir_r <= i_load_dir;
      req_base_r <= ADDR_W'(i_load_f) * ADDR_W'(SLOT_WORDS);
      swaps_r <= i_load_swaps;
    end
  end

  // Load fetch
  // A load reads its sideband word in the cycle after it is accepted, then words 0 and 1, and
  // holds there until the swap count reaches the load's i_load_swaps: word 0 waits in the output
  // register and word 1 in the RAM's read data. After the last word we read ahead in the same
  // bank the same way, into the slot that follows (block 0 after the last block of the time
  // block). A load of that slot is a hit and skips the three reads.
  assign load_hit = req_valid_r && req_hit_r;
  assign release_word0 = (owned_r || load_hit) && swap_count_r == swaps_r
      && (fetch_r == FETCH_WORD1 || fetch_r == FETCH_HELD);

  assign ahead_f = fetch_f_r == last_slot_r[fetch_bank_r] ? '0 : fetch_f_r + 1'b1;
  assign ahead_start = fetch_r == FETCH_STREAM && fetch_word_r == LAST_WORD
      && ahead_f < FB_W'(NFB_MAX);

  always_comb begin
    fetch_nxt = fetch_r;
    owned_nxt = owned_r;
    if (req_valid_r) begin
      owned_nxt = 1'b1;
      if (!load_hit) begin
        fetch_nxt = FETCH_WORD0;
      end else if (release_word0) begin
        fetch_nxt = FETCH_STREAM;
      end
    end else if (!owned_r && fetch_r != FETCH_IDLE && !fetch_reading) begin
      fetch_nxt = FETCH_IDLE;
    end else begin
      unique case (fetch_r)
        FETCH_SIDEBAND: fetch_nxt = FETCH_WORD0;
        FETCH_WORD0: fetch_nxt = FETCH_WORD1;
        FETCH_WORD1, FETCH_HELD: fetch_nxt = release_word0 ? FETCH_STREAM : FETCH_HELD;
        FETCH_STREAM: begin
          if (fetch_word_r == LAST_WORD) begin
            owned_nxt = 1'b0;
            fetch_nxt = ahead_start ? FETCH_SIDEBAND : FETCH_IDLE;
          end
        end
        default: fetch_nxt = FETCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r <= FETCH_IDLE;
      owned_r <= 1'b0;
      load_ready_r <= 1'b0;
    end else begin
      fetch_r <= fetch_nxt;
      owned_r <= owned_nxt;
      // A bank that has just turned full takes its last write in the next cycle, where lm_seq
      // may open it with a load. That load reads only a cycle later, so it need not wait.
      load_ready_r <= !owned_nxt && !load_accept
          && (fetch_nxt == FETCH_IDLE || fetch_nxt == FETCH_HELD);
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r && !load_hit) begin
      fetch_bank_r <= req_bank_r;
      fetch_base_r <= req_base_r;
      fetch_f_r <= req_f_r;
      fetch_dir_r <= req_dir_r;
    end else if (ahead_start) begin
      fetch_base_r <= ADDR_W'(ahead_f) * ADDR_W'(SLOT_WORDS);
      fetch_f_r <= ahead_f;
    end
    if (fetch_r != FETCH_STREAM) begin
      fetch_word_r <= FIRST_STREAM_WORD;
    end else begin
      fetch_word_r <= fetch_word_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!i_rst_n) begin
        last_slot_r[b] <= '0;
      end else if (turns_full[b]) begin
        last_slot_r[b] <= i_wr_f;
      end
    end
  end

  // Read port
  assign fetch_reads = (owned_r || fetch_reading) && (fetch_r == FETCH_SIDEBAND
      || fetch_r == FETCH_WORD0 || fetch_r == FETCH_WORD1 || fetch_r == FETCH_STREAM);

  always_comb begin
    read_en = fetch_reads;
    read_bank = fetch_bank_r;
    read_dir = fetch_dir_r;
    read_base = fetch_base_r;
    read_sideband = fetch_r == FETCH_SIDEBAND;
    unique case (fetch_r)
      FETCH_WORD1: read_word = WORD_W'(1);
      FETCH_STREAM: read_word = fetch_word_r;
      default: read_word = '0;
    endcase
    if (req_valid_r && !load_hit) begin
      read_en = 1'b1;
      read_bank = req_bank_r;
      read_dir = req_dir_r;
      read_base = req_base_r;
      read_sideband = 1'b1;
    end
  end

  assign read_addr = read_base + (read_sideband ? ADDR_W'(SIDEBAND_WORD) : ADDR_W'(read_word));

  // Banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign ram_we[b]   = write_valid_r && write_bank_r == 1'(b);
    assign ram_en[b]   = ram_we[b] || (read_en && read_bank == 1'(b));
    assign ram_addr[b] = ram_we[b] ? write_addr_r : read_addr;

    lm_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(ANT_DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(write_data_r),
        .o_rdata(rdata[b])
    );
  end

  // Read data
  // Word 0 goes to the output register as soon as it arrives, and the words after it only once
  // word 0 has been released. Until then word 1 stays in the RAM's read data, which holds while
  // its bank is idle.
  assign data = rdata[data_bank_r];
  assign sideband = sideband_t'(data);
  assign stage_sideband = data_valid_r && data_sideband_r;
  assign stage_word0 = data_valid_r && !data_sideband_r && data_index_r == '0;
  assign stage_next = data_valid_r && !data_sideband_r && data_index_r != '0 && flow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
      flow_r <= 1'b0;
    end else begin
      data_valid_r <= read_en || (data_valid_r && !stage_sideband && !stage_word0 && !stage_next);
      if (release_word0) begin
        flow_r <= 1'b1;
      end else if (stage_next && data_index_r == LAST_WORD) begin
        flow_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_en) begin
      data_sideband_r <= read_sideband;
      data_bank_r <= read_bank;
      data_dir_r <= read_dir;
      data_index_r <= read_word;
    end
  end

  // Sideband exponents and gains
  always_ff @(posedge i_clk) begin
    if (stage_sideband) begin
      base_exp_r <= sideband.base_exp;
      shift_r <= sideband.shift;
      gain_r <= sideband.gain;
    end
  end

  // Uplink word 2k + h has F = base_exp[k] - shift[2k + h]. Downlink word w has one F per
  // antenna, base_exp[0] - shift[2w] and base_exp[0] - shift[2w + 1].
  always_comb begin
    if (data_dir_r == DIR_UL) begin
      word_exp[0] = $signed(base_exp_r[data_index_r[WORD_W-1:1]]) -
          $signed(EXP_W'(shift_r[data_index_r]));
      word_exp[1] = word_exp[0];
    end else begin
      word_exp[0] = $signed(base_exp_r[0]) - $signed(EXP_W'(shift_r[{data_index_r, 1'b0}]));
      word_exp[1] = $signed(base_exp_r[0]) - $signed(EXP_W'(shift_r[{data_index_r, 1'b1}]));
    end
  end

  // Load stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wload_valid_r <= 1'b0;
      load_done_r   <= 1'b0;
      zero_valid_r  <= 1'b0;
    end else begin
      wload_valid_r <= release_word0 || stage_next;
      load_done_r   <= stage_next && data_index_r == LAST_WORD;
      zero_valid_r  <= (stage_sideband && owned_r) || load_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_word0 || stage_next) begin
      wload_dir_r <= data_dir_r;
      wload_index_r <= data_index_r;
      wload_data_r <= data;
      wload_exp_r[0] <= word_exp[0];
      wload_exp_r[1] <= word_exp[1];
      wload_gain_r <= data_dir_r == DIR_UL ? gain_r[data_index_r[WORD_W-1:1]] : '0;
    end
    if (stage_sideband) begin
      zero_r <= sideband.failed || sideband.poison;
    end
  end

  assign o_load_ready = load_ready_r;
  assign o_wload_valid = wload_valid_r;
  assign o_wload_dir = wload_dir_r;
  assign o_wload_index = wload_index_r;
  assign o_wload_data = wload_data_r;
  assign o_wload_exp = wload_exp_r;
  assign o_wload_gain = wload_gain_r;
  assign o_load_zero_valid = zero_valid_r;
  assign o_load_zero = zero_r;
  assign o_load_done = load_done_r;

  // Bank rules
`ifndef SYNTHESIS
  logic rule_write;
  logic rule_load;
  logic rule_open;
  logic rule_close;
  logic rule_read_write;
  logic rule_filling;
  // Violations for the testbench: write, load, open, close, read and write of one bank, two
  // filling banks
  /* verilator lint_off UNUSEDSIGNAL */
  logic [5:0] rule_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  // A load may be accepted in the cycle that opens its bank, because lm_seq opens a full bank
  // with its first load.
  assign rule_write = (i_wr_valid && |closed_match)
      || (write_valid_r && state_r[write_bank_r] == BANK_READING);
  assign rule_load = (load_accept && state_r[i_load_bank] != BANK_READING
      && !(state_r[i_load_bank] == BANK_FULL && i_rd_open_valid && i_rd_open_bank == i_load_bank))
      || (owned_r && fetch_r != FETCH_IDLE && !fetch_reading);
  assign rule_open = i_rd_open_valid && state_r[i_rd_open_bank] != BANK_FULL;
  assign rule_close = i_rd_close_valid && state_r[i_rd_close_bank] != BANK_READING;
  assign rule_read_write = |(ram_we &{BANKS{read_en}} & (BANKS'(1) << read_bank));
  assign rule_filling = &filling;
  assign rule_flags = {rule_filling, rule_read_write, rule_close, rule_open, rule_load, rule_write};

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rule_write)
  else $error("lm_wstore: write to a bank that is not filling");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rule_load)
  else $error("lm_wstore: load from a bank that is not reading");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rule_open)
  else $error("lm_wstore: open of a bank that is not full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rule_close)
  else $error("lm_wstore: close of a bank that is not reading");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rule_read_write)
  else $error("lm_wstore: read and write of one bank in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rule_filling)
  else $error("lm_wstore: two banks filling");

  // Write handshake
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !o_wr_ready |=> i_wr_valid)
  else $error("lm_wstore: write withdrawn before it was taken");

  a_write_ready_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_accept |-> wr_ready_now)
  else $error("lm_wstore: write of job %0d t %0d taken on a stale ready", i_wr_job, i_wr_t);

  a_write_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_accept |-> fill_match[wr_bank] || (free[wr_bank] && filling == '0))
  else $error("lm_wstore: write of job %0d t %0d into bank %0d", i_wr_job, i_wr_t, wr_bank);
`endif

  // Loads and swaps
`ifndef SYNTHESIS
  a_load_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_accept || req_valid_r |-> !owned_r)
  else $error("lm_wstore: load accepted while another is in flight");

  a_hit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_hit |-> fetch_r == FETCH_HELD && fetch_reading && req_bank_r == fetch_bank_r
      && req_f_r == fetch_f_r && req_dir_r == fetch_dir_r)
  else $error("lm_wstore: read-ahead of block %0d gone before its load started", req_f_r);

  a_word0_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_word0 && fetch_r == FETCH_WORD1 |-> stage_word0)
  else $error("lm_wstore: word 0 released before it was read");

  a_no_swap_past_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owned_r && swap_count_r == swaps_r |-> !i_swap_done)
  else $error("lm_wstore: swap done beyond the swaps of the load in flight");

  a_load_swaps_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && !o_load_ready |=> i_load_valid && $stable(
      {i_load_bank, i_load_f, i_load_dir, i_load_swaps}
  ))
  else $error("lm_wstore: load request changed before it was taken");
`endif

endmodule
