// Bank rules, the write handshake and the swap hold of lm_wstore, as immediate assertions
//
// The module is bound into lm_wstore and reads its internal nets by name. The proof script cuts the
// read data of both bank RAMs, so only control is proved. The assumptions model the command order
// of lm_wbuild, lm_seq and lm_array: a time block is written once and starts with a weight word,
// a write keeps the job and t of the cycle before, a bank is opened when full and closed when
// reading, one load runs at a time from its request to o_load_done with no close meanwhile, and
// no swap completes while a load whose swaps are all done is in flight.
module lm_wstore_props
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input bank_state_e                  state_r        [BANKS],
    input logic        [     JOB_W-1:0] job_r          [BANKS],
    input logic        [      TB_W-1:0] t_r            [BANKS],
    input logic        [     BANKS-1:0] filling,
    input logic        [     BANKS-1:0] free,
    input logic        [     BANKS-1:0] fill_match,
    input logic        [     BANKS-1:0] closed_match,
    input logic        [     BANKS-1:0] job_freed,
    input logic        [     BANKS-1:0] ram_we,
    input logic                         wr_accept,
    input logic                         wr_bank,
    input logic                         wr_closes,
    input logic                         wr_ready_r,
    input logic                         wr_ready_now,
    input logic        [           2:0] fetch_r,
    input logic                         owned_r,
    input logic                         fetch_bank_r,
    input logic                         read_en,
    input logic                         read_bank,
    input logic                         load_accept,
    input logic                         load_hit,
    input logic                         req_valid_r,
    input logic                         req_bank_r,
    input logic        [      FB_W-1:0] req_f_r,
    input dir_e                         req_dir_r,
    input logic        [      FB_W-1:0] fetch_f_r,
    input dir_e                         fetch_dir_r,
    input logic        [SWAP_SEQ_W-1:0] swap_count_r,
    input logic                         wload_valid_r,
    input logic        [    WORD_W-1:0] wload_index_r,
    input logic                         load_done_r,
    input logic                         load_ready_r,
    input logic                         flow_r,
    input logic                         data_valid_r,
    input logic                         data_sideband_r,
    input logic        [    WORD_W-1:0] data_index_r,
    input logic        [    WORD_W-1:0] fetch_word_r,
    input logic        [SWAP_SEQ_W-1:0] swaps_r,

    input logic                  i_wr_valid,
    input logic [     JOB_W-1:0] i_wr_job,
    input logic [      TB_W-1:0] i_wr_t,
    input logic                  i_rd_open_valid,
    input logic                  i_rd_open_bank,
    input logic                  i_load_valid,
    input logic                  i_load_bank,
    input logic [SWAP_SEQ_W-1:0] i_load_swaps,
    input logic                  i_rd_close_valid,
    input logic                  i_rd_close_bank,
    input logic                  i_swap_done
);

  localparam logic [2:0] FETCH_IDLE = 3'd0;
  localparam logic [2:0] FETCH_SIDEBAND = 3'd1;
  localparam logic [2:0] FETCH_WORD0 = 3'd2;
  localparam logic [2:0] FETCH_WORD1 = 3'd3;
  localparam logic [2:0] FETCH_HELD = 3'd4;
  localparam logic [2:0] FETCH_STREAM = 3'd5;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(WORDS_PER_BLOCK - 1);

  // Load in flight, from its acceptance to o_load_done, with the swaps it waits for
  logic loading_r;
  logic [SWAP_SEQ_W-1:0] want_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b0;
    end else if (load_accept) begin
      loading_r <= 1'b1;
    end else if (load_done_r) begin
      loading_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_accept) begin
      want_r <= i_load_swaps;
    end
  end

  // Swap-done pulses seen, and whether the load in flight has seen all of its swaps
  logic [SWAP_SEQ_W-1:0] seen_r;
  logic met_r;
  logic waited_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      met_r <= 1'b0;
      waited_r <= 1'b0;
    end else begin
      seen_r <= seen_r + SWAP_SEQ_W'(i_swap_done);
      if (load_accept) begin
        met_r <= seen_r == i_load_swaps;
        waited_r <= seen_r != i_load_swaps;
      end else if (loading_r && seen_r == want_r) begin
        met_r <= 1'b1;
      end
    end
  end

  // Previous cycle, for the properties that span two cycles
  logic started_r = 1'b0;
  logic past_valid_r;
  logic [JOB_W-1:0] past_job_r;
  logic [TB_W-1:0] past_t_r;
  bank_state_e past_state_r[BANKS];
  logic [BANKS-1:0] past_open_r;
  logic [BANKS-1:0] past_close_r;
  logic [BANKS-1:0] past_freed_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    past_valid_r <= i_rst_n;
    past_job_r <= i_wr_job;
    past_t_r <= i_wr_t;
    for (int b = 0; b < BANKS; b++) begin
      past_state_r[b] <= state_r[b];
      past_open_r[b]  <= i_rd_open_valid && i_rd_open_bank == 1'(b);
      past_close_r[b] <= i_rd_close_valid && i_rd_close_bank == 1'(b);
      past_freed_r[b] <= job_freed[b];
    end
  end

  // Write ready for the job and t of the cycle before
  logic [BANKS-1:0] past_match;
  logic ready_for_past;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      past_match[b] = filling[b] && job_r[b] == past_job_r && t_r[b] == past_t_r;
    end
  end

  assign ready_for_past = |past_match || (filling == '0 && free != '0);

  // Environment
  always_comb m_reset_first : assume (started_r || !i_rst_n);

  always_comb m_write_once : assume (!i_wr_valid || closed_match == '0);

  always_comb m_block_starts_with_word : assume (!i_wr_valid || fill_match != '0 || !wr_closes);

  always_comb
    m_write_tag_held : assume (!i_wr_valid || (i_wr_job == past_job_r && i_wr_t == past_t_r));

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

  always_comb m_swap_owed : assume (!i_swap_done || !(loading_r && seen_r == want_r));

  // Writes
  always_comb
    a_write_filling :
    assert (!i_rst_n || !wr_accept ||
        (state_r[wr_bank] == BANK_FILLING && job_r[wr_bank] == i_wr_job &&
         t_r[wr_bank] == i_wr_t) ||
        (state_r[wr_bank] == BANK_FREE && filling == '0));

  always_comb a_write_ready_current : assert (!i_rst_n || !wr_accept || wr_ready_now);

  always_comb
    a_write_ready_tracks : assert (!i_rst_n || !past_valid_r || wr_ready_r == ready_for_past);

  always_comb a_one_filling : assert (!i_rst_n || (filling & (filling - 1'b1)) == '0);

  // Loads
  always_comb a_read_reading : assert (!i_rst_n || !read_en || state_r[read_bank] == BANK_READING);

  always_comb
    a_load_tracked :
    assert (!i_rst_n || loading_r == (req_valid_r || owned_r || flow_r || wload_valid_r));

  always_comb
    a_hit_held :
    assert (!i_rst_n || !load_hit ||
        (fetch_r == FETCH_HELD && state_r[fetch_bank_r] == BANK_READING &&
         req_bank_r == fetch_bank_r && req_f_r == fetch_f_r && req_dir_r == fetch_dir_r));

  // Helpers for induction, because a load may wait for its swap without bound
  always_comb
    a_ready_idle :
    assert (!i_rst_n || !load_ready_r ||
        (!req_valid_r && !owned_r && (fetch_r == FETCH_IDLE || fetch_r == FETCH_HELD)));

  always_comb
    a_request_idle :
    assert (!i_rst_n || !req_valid_r ||
        (!owned_r && (fetch_r == FETCH_IDLE || fetch_r == FETCH_HELD) &&
         state_r[req_bank_r] == BANK_READING));

  always_comb
    a_owned_fetch :
    assert (!i_rst_n || !owned_r || fetch_r == FETCH_WORD0 || fetch_r == FETCH_WORD1 ||
        fetch_r == FETCH_HELD || fetch_r == FETCH_STREAM);

  always_comb
    a_owned_reading : assert (!i_rst_n || !owned_r || state_r[fetch_bank_r] == BANK_READING);

  always_comb a_stream_flows : assert (!i_rst_n || fetch_r != FETCH_STREAM || (owned_r && flow_r));

  always_comb
    a_quiet_before_release :
    assert (!i_rst_n || !(fetch_r == FETCH_WORD0 || fetch_r == FETCH_WORD1 ||
        fetch_r == FETCH_HELD) || (!flow_r && !wload_valid_r && !load_done_r) ||
        (fetch_r == FETCH_WORD0 && wload_valid_r && wload_index_r == LAST_WORD));

  always_comb
    a_flow_tail :
    assert (!i_rst_n || !flow_r || owned_r ||
        (data_valid_r && !data_sideband_r && data_index_r == LAST_WORD &&
         (fetch_r == FETCH_IDLE || fetch_r == FETCH_SIDEBAND)));

  always_comb
    a_data_word0 : assert (!i_rst_n || fetch_r != FETCH_WORD0 || (data_valid_r && data_sideband_r));

  always_comb
    a_data_word1 :
    assert (!i_rst_n || fetch_r != FETCH_WORD1 ||
        (data_valid_r && !data_sideband_r && data_index_r == '0));

  always_comb
    a_data_held :
    assert (!i_rst_n || fetch_r != FETCH_HELD ||
        (data_valid_r && !data_sideband_r && data_index_r == WORD_W'(1)));

  always_comb
    a_data_stream :
    assert (!i_rst_n || fetch_r != FETCH_STREAM ||
        (data_valid_r && !data_sideband_r && data_index_r == fetch_word_r - 1'b1 &&
         fetch_word_r >= WORD_W'(2)));

  always_comb
    a_output_tail : assert (!i_rst_n || !wload_valid_r || flow_r || wload_index_r == LAST_WORD);

  always_comb
    a_done_last :
    assert (!i_rst_n || !load_done_r || (wload_valid_r && wload_index_r == LAST_WORD));

  always_comb a_swaps_kept : assert (!i_rst_n || !loading_r || swaps_r == want_r);

  // Swap hold
  always_comb a_swap_count : assert (!i_rst_n || swap_count_r == seen_r);

  always_comb
    a_word0_after_swaps : assert (!i_rst_n || !(wload_valid_r && wload_index_r == '0) || met_r);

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
      a_ram_write_not_reading : assert (!i_rst_n || !ram_we[b] || state_r[b] != BANK_READING);

    always_comb
      a_read_write_apart : assert (!i_rst_n || !(ram_we[b] && read_en && read_bank == 1'(b)));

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

  always_comb c_write_while_reading : cover (i_rst_n && ram_we[1] && read_en && !read_bank);

  always_comb
    c_freed_full :
    cover (i_rst_n && past_valid_r && past_freed_r[1] && past_state_r[1] == BANK_FULL);

  always_comb c_word0_waited : cover (i_rst_n && wload_valid_r && wload_index_r == '0 && waited_r);

  always_comb c_load_held : cover (i_rst_n && owned_r && fetch_r == FETCH_HELD);

endmodule

bind lm_wstore lm_wstore_props u_props (
    .fetch_r(fetch_r),
    .*
);
