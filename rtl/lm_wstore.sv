// Two-bank weight store between the weight build and the filter
//
// Each bank is a single-port RAM that holds one time block, as a sideband word and 32 weight words
// per block slot. Banks go from free through filling and full to reading, with lm_wbuild writing
// the filling bank and lm_seq opening, loading from and closing the reading one. A load reads the
// slot's sideband word and then streams the 32 words into the array's shadow set with their
// exponents.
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
    input  logic             i_rd_open_valid,
    input  logic             i_rd_open_bank,
    input  logic             i_load_valid,
    output logic             o_load_ready,
    input  logic             i_load_bank,
    input  logic [ FB_W-1:0] i_load_f,
    input  dir_e             i_load_dir,
    input  logic             i_rd_close_valid,
    input  logic             i_rd_close_bank,
    input  logic             i_free_job_valid,
    input  logic [JOB_W-1:0] i_free_job,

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
  localparam int COUNT_W = $clog2(SLOT_WORDS);
  localparam logic [COUNT_W-1:0] LAST_READ = COUNT_W'(WORDS_PER_BLOCK);
  localparam int AHEAD_READS = 3;

  bank_state_e state_r[BANKS];
  bank_state_e state_nxt[BANKS];
  logic [JOB_W-1:0] job_r[BANKS];
  logic [TB_W-1:0] t_r[BANKS];

  logic [BANKS-1:0] filling;
  logic [BANKS-1:0] free;
  logic [BANKS-1:0] fill_match;
  logic [BANKS-1:0] closed_match;
  logic [BANKS-1:0] job_freed;
  logic [BANKS-1:0] turns_full;
  logic wr_accept;
  logic wr_bank;
  logic wr_closes;

  logic write_valid_r;
  logic write_bank_r;
  logic [ADDR_W-1:0] write_addr_r;
  logic [ANT_DATA_W-1:0] write_data_r;

  typedef enum logic [2:0] {
    AHEAD_IDLE     = 3'd0,
    AHEAD_SIDEBAND = 3'd1,
    AHEAD_WORD0    = 3'd2,
    AHEAD_WORD1    = 3'd3,
    AHEAD_READY    = 3'd4
  } ahead_e;

  logic read_busy_r;
  logic read_bank_r;
  logic [ADDR_W-1:0] read_base_r;
  logic [FB_W-1:0] read_f_r;
  dir_e read_dir_r;
  logic [COUNT_W-1:0] read_count_r;
  logic [ADDR_W-1:0] read_addr;
  logic load_accept;
  logic load_hit;

  logic [FB_W-1:0] last_slot_r[BANKS];
  ahead_e ahead_r;
  logic ahead_bank_r;
  logic [ADDR_W-1:0] ahead_base_r;
  logic [FB_W-1:0] ahead_f_r;
  dir_e ahead_dir_r;
  logic ahead_reading;
  logic ahead_busy;
  logic ahead_read;
  logic ahead_start;
  logic [FB_W-1:0] ahead_next_f;
  logic ahead_data_r;

  logic read_en;
  logic read_sideband;
  logic read_bank;
  logic [ADDR_W-1:0] read_base;
  logic [WORD_W-1:0] read_word;
  dir_e read_dir;

  logic data_valid_r;
  logic data_sideband_r;
  logic data_bank_r;
  dir_e data_dir_r;
  logic [WORD_W-1:0] data_index_r;
  logic [ANT_DATA_W-1:0] rdata[BANKS];
  logic [ANT_DATA_W-1:0] data;
  logic ahead_ready;
  logic stage_word;
  logic stage_sideband;
  logic stage_bank;
  dir_e stage_dir;
  logic [WORD_W-1:0] stage_index;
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

  assign o_wr_ready = |fill_match || (!(|filling) && |free);
  assign wr_accept = i_wr_valid && o_wr_ready;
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

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!i_rst_n) begin
        state_r[b] <= BANK_FREE;
        job_r[b] <= '0;
        t_r[b] <= '0;
      end else begin
        state_r[b] <= state_nxt[b];
        if (wr_accept && wr_bank == 1'(b) && free[b]) begin
          job_r[b] <= i_wr_job;
          t_r[b]   <= i_wr_t;
        end
      end
    end
  end

  assign o_bank_state = state_r;
  assign o_bank_job = job_r;
  assign o_bank_t = t_r;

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

  // Load reads
  // A load reads its sideband word in the cycle it is accepted and its 32 words after it. After
  // the last read we read ahead in the same bank, into the slot that follows (block 0 after the
  // last block of the time block): its sideband word into the exponent registers, word 0 into the
  // output register, where it waits without o_wload_valid, and word 1, which waits in the RAM's
  // read data. A load of that slot skips those three reads and sends word 0 in the cycle it is
  // accepted, so loads of consecutive blocks take 33 cycles each.
  assign ahead_reading = state_r[ahead_bank_r] == BANK_READING;
  assign ahead_busy = ahead_r == AHEAD_SIDEBAND || ahead_r == AHEAD_WORD0 || ahead_r == AHEAD_WORD1;
  assign ahead_read = ahead_busy && ahead_reading;

  // A write takes the port only in a bank that has just turned full, which may be opened with its
  // first load in that cycle, so the load waits for it.
  assign o_load_ready = !read_busy_r && !ahead_busy
      && !(write_valid_r && write_bank_r == i_load_bank);
  assign load_accept = i_load_valid && o_load_ready;
  assign load_hit = load_accept && ahead_ready && ahead_reading
      && i_load_bank == ahead_bank_r && i_load_f == ahead_f_r && i_load_dir == ahead_dir_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_busy_r  <= 1'b0;
      read_count_r <= '0;
    end else if (load_accept) begin
      read_busy_r  <= 1'b1;
      read_count_r <= load_hit ? COUNT_W'(AHEAD_READS + 1) : COUNT_W'(1);
    end else if (read_busy_r) begin
      read_busy_r  <= read_count_r != LAST_READ;
      read_count_r <= read_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_accept) begin
      read_bank_r <= i_load_bank;
      read_base_r <= read_base;
      read_f_r    <= i_load_f;
      read_dir_r  <= i_load_dir;
    end
  end

  // Read port, read_count_r - 1 being the word of a running load
  always_comb begin
    read_en = load_accept || read_busy_r || ahead_read;
    read_sideband = 1'b0;
    if (load_accept) begin
      read_bank = i_load_bank;
      read_dir = i_load_dir;
      read_base = load_hit ? ahead_base_r : ADDR_W'(i_load_f) * ADDR_W'(SLOT_WORDS);
      read_sideband = !load_hit;
      read_word = WORD_W'(AHEAD_READS - 1);
    end else if (read_busy_r) begin
      read_bank = read_bank_r;
      read_dir  = read_dir_r;
      read_base = read_base_r;
      read_word = WORD_W'(read_count_r - 1'b1);
    end else begin
      read_bank = ahead_bank_r;
      read_dir = ahead_dir_r;
      read_base = ahead_base_r;
      read_sideband = ahead_r == AHEAD_SIDEBAND;
      read_word = ahead_r == AHEAD_WORD1 ? WORD_W'(1) : WORD_W'(0);
    end
  end

  assign read_addr = read_base + (read_sideband ? ADDR_W'(SIDEBAND_WORD) : ADDR_W'(read_word));

  // Read-ahead
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!i_rst_n) begin
        last_slot_r[b] <= '0;
      end else if (turns_full[b]) begin
        last_slot_r[b] <= i_wr_f;
      end
    end
  end

  assign ahead_next_f = read_f_r == last_slot_r[read_bank_r] ? '0 : read_f_r + 1'b1;
  assign ahead_start  = read_busy_r && read_count_r == LAST_READ && ahead_next_f < FB_W'(NFB_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= AHEAD_IDLE;
      ahead_data_r <= 1'b0;
    end else begin
      ahead_data_r <= ahead_read && ahead_r != AHEAD_WORD1;
      if (load_accept || (ahead_r != AHEAD_IDLE && !ahead_reading)) begin
        ahead_r <= AHEAD_IDLE;
      end else if (ahead_start) begin
        ahead_r <= AHEAD_SIDEBAND;
      end else if (ahead_r == AHEAD_SIDEBAND) begin
        ahead_r <= AHEAD_WORD0;
      end else if (ahead_r == AHEAD_WORD0) begin
        ahead_r <= AHEAD_WORD1;
      end else if (ahead_r == AHEAD_WORD1) begin
        ahead_r <= AHEAD_READY;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ahead_start) begin
      ahead_bank_r <= read_bank_r;
      ahead_base_r <= ADDR_W'(ahead_next_f) * ADDR_W'(SLOT_WORDS);
      ahead_f_r    <= ahead_next_f;
      ahead_dir_r  <= read_dir_r;
    end
  end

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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
    end else begin
      data_valid_r <= load_accept || read_busy_r;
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

  // While a read-ahead waits, its word 1 sits in the RAM's read data, and any request moves that
  // word into the output register without waiting for the slot compare. A request for another
  // slot is a miss that drops the read-ahead, and it stays up until it is accepted.
  assign ahead_ready = ahead_r == AHEAD_READY;
  assign stage_sideband = (data_valid_r || ahead_data_r) && data_sideband_r;
  assign stage_word = ((data_valid_r || ahead_data_r) && !data_sideband_r)
      || (ahead_ready && i_load_valid);
  assign stage_bank = ahead_ready ? ahead_bank_r : data_bank_r;
  assign stage_dir = ahead_ready ? ahead_dir_r : data_dir_r;
  assign stage_index = ahead_ready ? WORD_W'(1) : data_index_r;
  assign data = rdata[stage_bank];
  assign sideband = sideband_t'(data);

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
    if (stage_dir == DIR_UL) begin
      word_exp[0] = $signed(base_exp_r[stage_index[WORD_W-1:1]]) -
          $signed(EXP_W'(shift_r[stage_index]));
      word_exp[1] = word_exp[0];
    end else begin
      word_exp[0] = $signed(base_exp_r[0]) - $signed(EXP_W'(shift_r[{stage_index, 1'b0}]));
      word_exp[1] = $signed(base_exp_r[0]) - $signed(EXP_W'(shift_r[{stage_index, 1'b1}]));
    end
  end

  // Load stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wload_valid_r <= 1'b0;
      zero_valid_r  <= 1'b0;
    end else begin
      wload_valid_r <= (data_valid_r && !data_sideband_r) || load_hit;
      zero_valid_r  <= (data_valid_r && data_sideband_r) || load_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_word) begin
      wload_dir_r <= stage_dir;
      wload_index_r <= stage_index;
      wload_data_r <= data;
      wload_exp_r[0] <= word_exp[0];
      wload_exp_r[1] <= word_exp[1];
      wload_gain_r <= stage_dir == DIR_UL ? gain_r[stage_index[WORD_W-1:1]] : '0;
    end
    if (stage_sideband) begin
      zero_r <= sideband.failed || sideband.poison;
    end
  end

  // Word 0 of a read-ahead leaves in the cycle its load is accepted, and the shadow set counts as
  // loaded in the cycle of the last word, because the array writes a word in the cycle after it
  // takes it and a swap takes effect one cycle later still.
  assign o_wload_valid = wload_valid_r || load_hit;
  assign o_wload_dir = wload_dir_r;
  assign o_wload_index = wload_index_r;
  assign o_wload_data = wload_data_r;
  assign o_wload_exp = wload_exp_r;
  assign o_wload_gain = wload_gain_r;
  assign o_load_zero_valid = zero_valid_r;
  assign o_load_zero = zero_r;
  assign o_load_done = wload_valid_r && wload_index_r == WORD_W'(WORDS_PER_BLOCK - 1);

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
      || (read_busy_r && state_r[read_bank_r] != BANK_READING);
  assign rule_open = i_rd_open_valid && state_r[i_rd_open_bank] != BANK_FULL;
  assign rule_close = i_rd_close_valid && state_r[i_rd_close_bank] != BANK_READING;
  assign rule_read_write = write_valid_r && read_busy_r && write_bank_r == read_bank_r;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !o_wr_ready |=> i_wr_valid)
  else $error("lm_wstore: write withdrawn before it was taken");
`endif

  // Read-ahead
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_read |-> !read_busy_r && !ram_we[ahead_bank_r])
  else $error("lm_wstore: read-ahead beside a load or a write");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_hit |-> !data_valid_r && !ahead_data_r)
  else $error("lm_wstore: read-ahead taken while read data is in flight");
`endif

endmodule
