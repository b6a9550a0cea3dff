// Queue order, ownership and progress of lm_regs_jobq as concurrent assertions for simulation
module lm_regs_jobq_sva
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                        fetch,
    input logic       [     JOB_W-1:0] alloc_index,
    input logic       [       JOB_W:0] alloc_ptr,
    input logic       [       JOB_W:0] issue_ptr,
    input logic       [       JOB_W:0] free_ptr_r,
    input logic       [       JOB_W:0] queued,
    input logic       [RING_PTR_W-1:0] fetch_count_r,
    input logic                        issue,
    input logic                        issue_pending,
    input logic       [     JOB_W-1:0] issue_index,
    input logic                        cpl_room,
    input logic       [RING_PTR_W-1:0] cpl_next_r,
    input logic                        cwr_valid_r,
    input logic                        retire,
    input logic       [     JOB_W-1:0] free_index,
    input job_state_e                  state_r      [JOBS],
    input logic       [  JOBNUM_W-1:0] jobnum_r     [JOBS],
    input logic       [      JOBS-1:0] wpath_done_r,
    input logic       [      JOBS-1:0] stream_done_r,
    input logic       [      JOBS-1:0] issued_r,
    input logic                        decoded_valid,
    input logic       [     JOB_W-1:0] decoded_job,

    input logic                  i_wpath_done_valid,
    input logic [     JOB_W-1:0] i_wpath_done_job,
    input logic                  i_stream_done_valid,
    input logic [     JOB_W-1:0] i_stream_done_job,
    input logic                  o_cwr_valid,
    input logic                  i_cwr_ready,
    input logic [AXI_DATA_W-1:0] o_cwr_data,
    input logic                  i_cwr_done_valid,

    input logic       [     JOB_W-1:0]            i_fetch_job,
    input job_entry_t                             o_fetch,
    input logic       [VIEW_PORTS-1:0][JOB_W-1:0] i_view_job,
    input job_view_t  [VIEW_PORTS-1:0]            o_view,
    input logic                                   o_retire_valid,
    input logic       [     JOB_W-1:0]            o_retire_job,
    input job_cfg_t                               entry_cfg     [JOBS],
    input job_load_t                              load_r        [JOBS],
    input job_addr_t                              addr_r        [JOBS]
);

  localparam int PTR_W = JOB_W + 1;

  logic [JOBNUM_W-1:0] alloc_count;
  logic [JOBNUM_W-1:0] issue_count;
  logic [JOBNUM_W-1:0] free_count;
  logic [RING_PTR_W-1:0] record_count;
  logic [PTR_W-1:0] outstanding;
  logic [JOBS-1:0] wpath_seen;
  logic [JOBS-1:0] stream_seen;
  logic [JOBS-1:0] pending;

  lm_regs_jobq_shadow u_shadow (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .fetch              (fetch),
      .alloc_index        (alloc_index),
      .issue              (issue),
      .issue_index        (issue_index),
      .retire             (retire),
      .free_index         (free_index),
      .i_wpath_done_valid (i_wpath_done_valid),
      .i_wpath_done_job   (i_wpath_done_job),
      .i_stream_done_valid(i_stream_done_valid),
      .i_stream_done_job  (i_stream_done_job),
      .o_cwr_valid        (o_cwr_valid),
      .i_cwr_ready        (i_cwr_ready),
      .i_cwr_done_valid   (i_cwr_done_valid),
      .o_alloc_count      (alloc_count),
      .o_issue_count      (issue_count),
      .o_free_count       (free_count),
      .o_record_count     (record_count),
      .o_outstanding      (outstanding),
      .o_wpath_seen       (wpath_seen),
      .o_stream_seen      (stream_seen),
      .o_pending          (pending)
  );

  // Common terms
  job_state_e head_state;
  logic head_done;
  logic head_completable;
  logic record_taken;
  logic [JOBNUM_W-1:0] record_jobnum;
  logic [RING_PTR_W-1:0] record_index;

  assign head_state = state_r[issue_index];
  assign head_done = wpath_seen[issue_index] && stream_seen[issue_index];
  assign head_completable = issue_pending &&
      (head_state == JOB_SKIP || (head_state == JOB_READY && head_done));
  assign record_taken = o_cwr_valid && i_cwr_ready;
  assign record_jobnum = o_cwr_data[CPL_JOBNUM_LSB+:JOBNUM_W];
  assign record_index = o_cwr_data[32*CPL_WORD_INDEX+:RING_PTR_W];

  // Environment, assumed in the proof and checked here
  m_decode_of_fetching_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decoded_valid |-> state_r[decoded_job] == JOB_FETCH);

  m_wpath_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wpath_done_valid |->
      state_r[i_wpath_done_job] == JOB_READY && !wpath_seen[i_wpath_done_job]);

  m_stream_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stream_done_valid |->
      state_r[i_stream_done_job] == JOB_READY && !stream_seen[i_stream_done_job]);

  m_response_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cwr_done_valid |-> outstanding != '0);

  // Ring order
  a_allocate_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch |-> state_r[alloc_index] == JOB_EMPTY && alloc_index == alloc_count[JOB_W-1:0]);

  a_issue_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> issue_index == issue_count[JOB_W-1:0] && jobnum_r[issue_index] == issue_count);

  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_taken |->
      record_jobnum == record_count[JOBNUM_W-1:0] && record_index == record_count);

  // Exclusive ownership
  a_issue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !pending[issue_index]);

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> pending[free_index] && free_index == free_count[JOB_W-1:0]);

  a_issue_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> head_state == JOB_READY || head_state == JOB_SKIP);

  a_ready_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && head_state == JOB_READY |-> head_done);

  // Progress
  a_head_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_completable && cpl_room && !(cwr_valid_r && !i_cwr_ready) |-> issue);

  // Nothing lost
  a_count_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      JOBNUM_W'(alloc_count - free_count) == JOBNUM_W'(queued) && queued <= PTR_W'(JOBS));

  // Pointer and count agreement
  a_alloc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_count == fetch_count_r[JOBNUM_W-1:0] && alloc_ptr == alloc_count[PTR_W-1:0]);

  a_issue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_ptr == issue_count[PTR_W-1:0] &&
      JOBNUM_W'(alloc_count - issue_count) <= JOBNUM_W'(queued));

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_ptr_r == free_count[PTR_W-1:0]);

  a_record_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_count == cpl_next_r - RING_PTR_W'(cwr_valid_r) &&
      record_count[JOBNUM_W-1:0] == issue_count - JOBNUM_W'(cwr_valid_r));

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cwr_valid_r |-> record_jobnum == record_count[JOBNUM_W-1:0] && record_index == record_count);

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(issue_ptr - free_ptr_r) >= PTR_W'(cwr_valid_r) &&
      outstanding == PTR_W'(issue_ptr - free_ptr_r) - PTR_W'(cwr_valid_r));

  // Per entry
  for (genvar e = 0; e < JOBS; e++) begin : g_entry
    logic [JOB_W-1:0] offset;
    logic [JOB_W-1:0] age;
    logic in_queue;
    logic completing;

    assign offset = JOB_W'(e) - free_index;
    assign age = alloc_index - JOB_W'(e) - 1'b1;
    assign in_queue = {1'b0, offset} < queued;
    assign completing = {1'b0, offset} < PTR_W'(issue_ptr - free_ptr_r);

    a_occupied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_queue == (state_r[e] != JOB_EMPTY));

    a_completing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        completing == issued_r[e] && pending[e] == issued_r[e]);

    a_completing_decoded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issued_r[e] |-> state_r[e] == JOB_READY || state_r[e] == JOB_SKIP);

    a_done_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wpath_seen[e] == wpath_done_r[e] && stream_seen[e] == stream_done_r[e]);

    a_job_number :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_queue |-> jobnum_r[e] == alloc_count - JOBNUM_W'(age) - 1'b1);

    a_freed_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retire && free_index == JOB_W'(e) |=> state_r[e] == JOB_EMPTY);
  end

  // Read ports echo the tag and return its entry one cycle later
  logic read_live_r;
  logic [JOB_W-1:0] fetch_tag_r;
  job_entry_t fetch_entry_r;
  logic [VIEW_PORTS-1:0][JOB_W-1:0] view_tag_r;
  job_view_t [VIEW_PORTS-1:0] view_entry_r;

  always_ff @(posedge i_clk) begin
    read_live_r <= i_rst_n;
    fetch_tag_r <= i_fetch_job;
    fetch_entry_r.view.state <= state_r[i_fetch_job];
    fetch_entry_r.view.cfg <= entry_cfg[i_fetch_job];
    fetch_entry_r.load <= load_r[i_fetch_job];
    fetch_entry_r.addr <= addr_r[i_fetch_job];
    view_tag_r <= i_view_job;
    for (int p = 0; p < VIEW_PORTS; p++) begin
      view_entry_r[p].state <= state_r[i_view_job[p]];
      view_entry_r[p].cfg   <= entry_cfg[i_view_job[p]];
    end
  end

  a_fetch_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_live_r |-> o_fetch.view.job == fetch_tag_r &&
      o_fetch.view.state == fetch_entry_r.view.state &&
      o_fetch.view.cfg === fetch_entry_r.view.cfg && o_fetch.load === fetch_entry_r.load &&
      o_fetch.addr === fetch_entry_r.addr);

  for (genvar p = 0; p < VIEW_PORTS; p++) begin : g_view
    a_view_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_live_r |-> o_view[p].job == view_tag_r[p] &&
        o_view[p].state == view_entry_r[p].state && o_view[p].cfg === view_entry_r[p].cfg);
  end

  // One retire pulse per freed entry, in the cycle after the free, naming an empty entry
  logic [JOBNUM_W-1:0] retire_pulses_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_pulses_r <= '0;
    end else if (o_retire_valid) begin
      retire_pulses_r <= retire_pulses_r + 1'b1;
    end
  end

  a_retire_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_retire_valid == $past(
      retire
  ) && (!o_retire_valid || o_retire_job == $past(
      free_index
  )));

  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_pulses_r + JOBNUM_W'(o_retire_valid) == free_count &&
      (!o_retire_valid || (o_retire_job == JOB_W'(free_count - 1'b1) &&
      state_r[o_retire_job] == JOB_EMPTY)));

  // Record port holds until taken
  a_record_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cwr_valid && !i_cwr_ready |=> o_cwr_valid && $stable(
      o_cwr_data
  ));

endmodule

bind lm_regs_jobq lm_regs_jobq_sva u_sva (.*);
