// Bank rules of lm_wstore as immediate assertions for the prover
//
// The module is bound into lm_wstore and reads its internal nets by name. The proof script cuts the
// read data of both bank RAMs, so only control is proved. The assumptions model the command order
// of lm_wbuild and lm_seq: a time block is written once and starts with a weight word, a bank is
// opened when full and closed when reading, and one load runs at a time, from its request to
// o_load_done, with no close meanwhile.
module lm_wstore_props
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input bank_state_e             state_r     [BANKS],
    input logic        [JOB_W-1:0] job_r       [BANKS],
    input logic        [ TB_W-1:0] t_r         [BANKS],
    input logic        [BANKS-1:0] filling,
    input logic        [BANKS-1:0] fill_match,
    input logic        [BANKS-1:0] closed_match,
    input logic        [BANKS-1:0] job_freed,
    input logic        [BANKS-1:0] ram_we,
    input logic                    wr_accept,
    input logic                    wr_bank,
    input logic                    wr_closes,
    input logic                    read_busy_r,
    input logic                    read_bank_r,
    input logic        [      5:0] read_count_r,
    input logic                    data_valid_r,
    input logic                    wload_valid_r,
    input logic                    load_accept,

    input logic             i_wr_valid,
    input logic [JOB_W-1:0] i_wr_job,
    input logic [ TB_W-1:0] i_wr_t,
    input logic             i_rd_open_valid,
    input logic             i_rd_open_bank,
    input logic             i_load_valid,
    input logic             i_load_bank,
    input logic             i_rd_close_valid,
    input logic             i_rd_close_bank,
    input logic             o_load_done
);

  localparam logic [5:0] LAST_READ = 6'(WORDS_PER_BLOCK);

  // Load in flight, from its acceptance to o_load_done
  logic loading_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b0;
    end else if (load_accept) begin
      loading_r <= 1'b1;
    end else if (o_load_done) begin
      loading_r <= 1'b0;
    end
  end

  // Previous cycle, for the properties that span two cycles
  logic started_r = 1'b0;
  logic past_valid_r;
  bank_state_e past_state_r[BANKS];
  logic [BANKS-1:0] past_open_r;
  logic [BANKS-1:0] past_close_r;
  logic [BANKS-1:0] past_freed_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= i_rst_n;
    for (int b = 0; b < BANKS; b++) begin
      past_state_r[b] <= state_r[b];
      past_open_r[b] <= i_rd_open_valid && i_rd_open_bank == 1'(b);
      past_close_r[b] <= i_rd_close_valid && i_rd_close_bank == 1'(b);
      past_freed_r[b] <= job_freed[b];
    end
  end

  // Environment
  always_comb m_reset_first : assume (started_r || !i_rst_n);

  always_comb m_write_once : assume (!i_wr_valid || closed_match == '0);

  always_comb m_block_starts_with_word : assume (!i_wr_valid || fill_match != '0 || !wr_closes);

  always_comb
    m_open_full :
    assume (!i_rd_open_valid ||
        (state_r[i_rd_open_bank] == BANK_FULL && !job_freed[i_rd_open_bank]));

  always_comb
    m_load_reading :
    assume (!i_load_valid || state_r[i_load_bank] == BANK_READING ||
        (state_r[i_load_bank] == BANK_FULL && i_rd_open_valid && i_rd_open_bank == i_load_bank));

  always_comb m_load_one_at_a_time : assume (!i_load_valid || !loading_r);

  always_comb
    m_close_reading :
    assume (!i_rd_close_valid ||
        (state_r[i_rd_close_bank] == BANK_READING && !loading_r && !i_load_valid));

  // Writes and loads
  always_comb
    a_write_filling :
    assert (!i_rst_n || !wr_accept ||
        (state_r[wr_bank] == BANK_FILLING && job_r[wr_bank] == i_wr_job &&
         t_r[wr_bank] == i_wr_t) ||
        (state_r[wr_bank] == BANK_FREE && filling == '0));

  always_comb
    a_read_reading : assert (!i_rst_n || !read_busy_r || state_r[read_bank_r] == BANK_READING);

  always_comb
    a_one_filling : assert (!i_rst_n || (filling & (filling - 1'b1)) == '0);

  // Helpers for induction
  always_comb
    a_load_tracked :
    assert (!i_rst_n || loading_r ||
        !(read_busy_r || data_valid_r || wload_valid_r || o_load_done));

  always_comb
    a_read_count : assert (!i_rst_n || !read_busy_r || read_count_r <= LAST_READ);

  // Per bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic legal;

    always_comb begin
      unique case (past_state_r[b])
        BANK_FREE: legal = state_r[b] == BANK_FREE || state_r[b] == BANK_FILLING;
        BANK_FILLING: begin
          legal = state_r[b] == BANK_FILLING || state_r[b] == BANK_FULL ||
              (state_r[b] == BANK_FREE && past_freed_r[b]);
        end
        BANK_FULL: begin
          legal = state_r[b] == BANK_FULL || (state_r[b] == BANK_READING && past_open_r[b]) ||
              (state_r[b] == BANK_FREE && past_freed_r[b]);
        end
        default: legal = state_r[b] == BANK_READING || (state_r[b] == BANK_FREE && past_close_r[b]);
      endcase
    end

    always_comb
      a_ram_write_not_reading :
      assert (!i_rst_n || !ram_we[b] || state_r[b] != BANK_READING);

    always_comb
      a_read_write_apart :
      assert (!i_rst_n || !(ram_we[b] && read_busy_r && read_bank_r == 1'(b)));

    always_comb a_transition : assert (!i_rst_n || !past_valid_r || legal);

    always_comb
      a_close_frees :
      assert (!i_rst_n || !past_valid_r || !past_close_r[b] || state_r[b] == BANK_FREE);

    always_comb
      a_free_job_frees :
      assert (!i_rst_n || !past_valid_r || !past_freed_r[b] || state_r[b] == BANK_FREE);

    for (genvar c = b + 1; c < BANKS; c++) begin : g_other
      logic held_b;
      logic held_c;

      assign held_b = state_r[b] == BANK_FILLING || state_r[b] == BANK_FULL;
      assign held_c = state_r[c] == BANK_FILLING || state_r[c] == BANK_FULL;

      always_comb
        a_blocks_distinct :
        assert (!i_rst_n || !(held_b && held_c && job_r[b] == job_r[c] && t_r[b] == t_r[c]));
    end
  end

  // Reachability
  always_comb
    c_refill_after_read :
    cover (i_rst_n && past_valid_r && past_state_r[0] == BANK_READING && state_r[0] == BANK_FREE &&
        state_r[1] == BANK_READING);

  always_comb c_write_while_reading : cover (i_rst_n && ram_we[1] && read_busy_r && !read_bank_r);

  always_comb
    c_freed_full :
    cover (i_rst_n && past_valid_r && past_freed_r[1] && past_state_r[1] == BANK_FULL);

endmodule

bind lm_wstore lm_wstore_props u_props (.*);
