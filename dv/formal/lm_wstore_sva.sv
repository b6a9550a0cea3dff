// Bank rules, the write handshake and the swap hold of lm_wstore as concurrent assertions
module lm_wstore_sva
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input bank_state_e                  state_r      [BANKS],
    input logic        [     JOB_W-1:0] job_r        [BANKS],
    input logic        [      TB_W-1:0] t_r          [BANKS],
    input logic        [     BANKS-1:0] filling,
    input logic        [     BANKS-1:0] free,
    input logic        [     BANKS-1:0] fill_match,
    input logic        [     BANKS-1:0] closed_match,
    input logic        [     BANKS-1:0] job_freed,
    input logic        [     BANKS-1:0] ram_we,
    input logic                         wr_accept,
    input logic                         wr_bank,
    input logic                         wr_closes,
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
    input logic                         flow_r,
    input logic                         wload_valid_r,
    input logic        [    WORD_W-1:0] wload_index_r,
    input logic                         load_done_r,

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
  localparam logic [2:0] FETCH_HELD = 3'd4;

  // Load in flight, from its acceptance to o_load_done, with the swaps it waits for
  logic loading_r;
  logic [SWAP_SEQ_W-1:0] want_r;
  logic [SWAP_SEQ_W-1:0] seen_r;
  logic met_r;
  logic waited_r;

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

  // Environment, assumed in the proof and checked here
  m_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> closed_match == '0);

  m_block_starts_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && fill_match == '0 |-> !wr_closes);

  m_write_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr_job == $past(
      i_wr_job
  ) && i_wr_t == $past(
      i_wr_t
  ));

  m_open_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_open_valid |->
      state_r[i_rd_open_bank] == BANK_FULL && !job_freed[i_rd_open_bank]);

  m_load_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid |-> state_r[i_load_bank] == BANK_READING ||
      (state_r[i_load_bank] == BANK_FULL && i_rd_open_valid && i_rd_open_bank == i_load_bank));

  m_load_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_valid |-> !loading_r);

  m_close_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_close_valid |->
      state_r[i_rd_close_bank] == BANK_READING && !loading_r && !i_load_valid);

  m_swap_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_swap_done |-> !(loading_r && seen_r == want_r));

  // Writes
  a_write_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_accept |->
      (state_r[wr_bank] == BANK_FILLING && job_r[wr_bank] == i_wr_job && t_r[wr_bank] == i_wr_t) ||
      (state_r[wr_bank] == BANK_FREE && filling == '0));

  a_write_ready_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_accept |-> wr_ready_now);

  a_one_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(filling));

  // Loads
  a_read_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_en |-> state_r[read_bank] == BANK_READING);

  a_owned_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owned_r |-> state_r[fetch_bank_r] == BANK_READING);

  a_load_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loading_r == (req_valid_r || owned_r || flow_r || wload_valid_r));

  a_request_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid_r |-> !owned_r && fetch_r inside {FETCH_IDLE, FETCH_HELD} &&
      state_r[req_bank_r] == BANK_READING);

  a_hit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_hit |-> fetch_r == FETCH_HELD && state_r[fetch_bank_r] == BANK_READING &&
      req_bank_r == fetch_bank_r && req_f_r == fetch_f_r && req_dir_r == fetch_dir_r);

  // Swap hold
  a_swap_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_count_r == seen_r);

  a_word0_after_swaps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wload_valid_r && wload_index_r == '0 |-> met_r);

  // Per bank. Verilator misreads nets declared in this loop on the left of |=>, so the open and
  // close terms are written out in each property.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_ram_write_not_reading :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_we[b] |-> state_r[b] != BANK_READING);

    a_read_write_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(ram_we[b] && read_en && read_bank == 1'(b)));

    a_leave_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_FREE |=> state_r[b] inside {BANK_FREE, BANK_FILLING});

    a_leave_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_FILLING && !job_freed[b] |=>
        state_r[b] inside {BANK_FILLING, BANK_FULL});

    a_leave_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_FULL && !job_freed[b] |=> state_r[b] inside {BANK_FULL, BANK_READING});

    a_open_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_FULL && !job_freed[b] && i_rd_open_valid && i_rd_open_bank == 1'(b)
        |=> state_r[b] == BANK_READING);

    a_stay_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_FULL && !job_freed[b] && !(i_rd_open_valid && i_rd_open_bank == 1'(b))
        |=> state_r[b] == BANK_FULL);

    a_leave_reading :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[b] == BANK_READING && !(i_rd_close_valid && i_rd_close_bank == 1'(b))
        |=> state_r[b] == BANK_READING);

    a_close_frees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_close_valid && i_rd_close_bank == 1'(b) |=> state_r[b] == BANK_FREE);

    a_free_job_frees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_freed[b] |=> state_r[b] == BANK_FREE);

    for (genvar c = b + 1; c < BANKS; c++) begin : g_other
      a_blocks_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          state_r[b] inside {BANK_FILLING, BANK_FULL} &&
          state_r[c] inside {BANK_FILLING, BANK_FULL} |->
          job_r[b] != job_r[c] || t_r[b] != t_r[c]);
    end
  end

  // Stimulus reached the cases that matter
  c_refill_after_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[0] == BANK_READING ##1 state_r[0] == BANK_FREE && state_r[1] == BANK_READING);

  c_write_while_reading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ram_we[1] && read_en && !read_bank);

  c_freed_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r[1] == BANK_FULL && job_freed[1]);

  c_word0_waited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wload_valid_r && wload_index_r == '0 && waited_r);

  c_hit_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      load_hit ##1 owned_r && fetch_r == FETCH_HELD);

endmodule

bind lm_wstore lm_wstore_sva u_sva (
    .fetch_r(fetch_r),
    .*
);
