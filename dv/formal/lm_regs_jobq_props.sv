// Queue order, ownership and progress of lm_regs_jobq as immediate assertions for the prover
//
// The module is bound into lm_regs_jobq and reads its internal nets by name. The proof script cuts
// the descriptor decoder, so a decode result is free apart from the assumption that it names an
// entry being fetched, in any order and at any time. Two-cycle properties keep the previous cycle
// in registers because the prover takes no sequences.
module lm_regs_jobq_props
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
    input logic       [      JOBS-1:0] cancel_r,
    input logic                        timeout,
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

  // Previous cycle, for the properties that span two cycles
  logic started_r = 1'b0;
  logic hold_r;
  logic [AXI_DATA_W-1:0] held_data_r;
  logic freed_r;
  logic [JOB_W-1:0] freed_index_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    hold_r <= i_rst_n && o_cwr_valid && !i_cwr_ready;
    held_data_r <= o_cwr_data;
    freed_r <= i_rst_n && retire;
    freed_index_r <= free_index;
  end

  // Read ports: last cycle's tags and the entries they named then
  logic read_live_r;
  logic [JOB_W-1:0] fetch_tag_r;
  job_state_e fetch_state_r;
  job_cfg_t fetch_cfg_r;
  job_load_t fetch_load_r;
  job_addr_t fetch_addr_r;
  logic [VIEW_PORTS-1:0][JOB_W-1:0] view_tag_r;
  job_state_e view_state_r[VIEW_PORTS];
  job_cfg_t view_cfg_r[VIEW_PORTS];
  logic [JOBNUM_W-1:0] retire_pulses_r;

  always_ff @(posedge i_clk) begin
    read_live_r   <= i_rst_n;
    fetch_tag_r   <= i_fetch_job;
    fetch_state_r <= state_r[i_fetch_job];
    fetch_cfg_r   <= entry_cfg[i_fetch_job];
    fetch_load_r  <= load_r[i_fetch_job];
    fetch_addr_r  <= addr_r[i_fetch_job];
    view_tag_r    <= i_view_job;
    for (int p = 0; p < VIEW_PORTS; p++) begin
      view_state_r[p] <= state_r[i_view_job[p]];
      view_cfg_r[p]   <= entry_cfg[i_view_job[p]];
    end
    if (!i_rst_n) begin
      retire_pulses_r <= '0;
    end else if (o_retire_valid) begin
      retire_pulses_r <= retire_pulses_r + 1'b1;
    end
  end

  // Environment
  always_comb m_reset_first : assume (started_r || !i_rst_n);

  always_comb
    m_decode_of_fetching_entry : assume (!decoded_valid || state_r[decoded_job] == JOB_FETCH);

  always_comb
    m_wpath_done_once :
    assume (!i_wpath_done_valid ||
        (state_r[i_wpath_done_job] == JOB_READY && !wpath_seen[i_wpath_done_job]));

  always_comb
    m_stream_done_once :
    assume (!i_stream_done_valid ||
        (state_r[i_stream_done_job] == JOB_READY && !stream_seen[i_stream_done_job]));

  always_comb m_response_after_write : assume (!i_cwr_done_valid || outstanding != '0);

  // Ring order
  always_comb
    a_allocate_in_order :
    assert (!i_rst_n || !fetch ||
        (state_r[alloc_index] == JOB_EMPTY && alloc_index == alloc_count[JOB_W-1:0]));

  always_comb
    a_issue_oldest :
    assert (!i_rst_n || !issue ||
        (issue_index == issue_count[JOB_W-1:0] && jobnum_r[issue_index] == issue_count));

  always_comb
    a_record_in_order :
    assert (!i_rst_n || !record_taken ||
        (record_jobnum == record_count[JOBNUM_W-1:0] && record_index == record_count));

  always_comb
    a_record_stable : assert (!i_rst_n || !hold_r || (o_cwr_valid && o_cwr_data == held_data_r));

  // Exclusive ownership
  always_comb a_issue_once : assert (!i_rst_n || !issue || !pending[issue_index]);

  always_comb
    a_free_once :
    assert (!i_rst_n || !retire || (pending[free_index] && free_index == free_count[JOB_W-1:0]));

  always_comb a_freed_empty : assert (!i_rst_n || !freed_r || state_r[freed_index_r] == JOB_EMPTY);

  always_comb
    a_issue_decoded :
    assert (!i_rst_n || !issue || head_state == JOB_READY || head_state == JOB_SKIP);

  always_comb
    a_ready_after_done : assert (!i_rst_n || !issue || head_state != JOB_READY || head_done);

  // Progress: the oldest job issues in the first cycle that it is complete and the ring has room
  always_comb
    a_head_progress :
    assert (!i_rst_n || !head_completable || !cpl_room || (cwr_valid_r && !i_cwr_ready) || issue);

  // Nothing lost: the allocated and unfreed jobs are exactly those between the pointers
  always_comb
    a_count_queued :
    assert (!i_rst_n ||
        (JOBNUM_W'(alloc_count - free_count) == JOBNUM_W'(queued) && queued <= PTR_W'(JOBS)));

  // Pointers and counts agree
  always_comb
    a_alloc_count :
    assert (!i_rst_n ||
        (alloc_count == fetch_count_r[JOBNUM_W-1:0] && alloc_ptr == alloc_count[PTR_W-1:0]));

  always_comb
    a_issue_count :
    assert (!i_rst_n || (issue_ptr == issue_count[PTR_W-1:0] &&
        JOBNUM_W'(alloc_count - issue_count) <= JOBNUM_W'(queued)));

  always_comb a_free_count : assert (!i_rst_n || free_ptr_r == free_count[PTR_W-1:0]);

  always_comb
    a_record_count :
    assert (!i_rst_n || (record_count == cpl_next_r - RING_PTR_W'(cwr_valid_r) &&
        record_count[JOBNUM_W-1:0] == issue_count - JOBNUM_W'(cwr_valid_r)));

  always_comb
    a_record_held :
    assert (!i_rst_n || !cwr_valid_r ||
        (record_jobnum == record_count[JOBNUM_W-1:0] && record_index == record_count));

  always_comb
    a_outstanding :
    assert (!i_rst_n || (PTR_W'(issue_ptr - free_ptr_r) >= PTR_W'(cwr_valid_r) &&
        outstanding == PTR_W'(issue_ptr - free_ptr_r) - PTR_W'(cwr_valid_r)));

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

    always_comb a_occupied : assert (!i_rst_n || in_queue == (state_r[e] != JOB_EMPTY));

    always_comb
      a_completing : assert (!i_rst_n || (completing == issued_r[e] && pending[e] == issued_r[e]));

    always_comb
      a_completing_decoded :
      assert (!i_rst_n || !issued_r[e] || state_r[e] == JOB_READY || state_r[e] == JOB_SKIP);

    always_comb
      a_done_flags :
      assert (!i_rst_n || (wpath_seen[e] == wpath_done_r[e] && stream_seen[e] == stream_done_r[e]));

    always_comb
      a_job_number :
      assert (!i_rst_n || !in_queue || jobnum_r[e] == alloc_count - JOBNUM_W'(age) - 1'b1);
  end

  // Read ports echo the tag and return its entry one cycle later
  always_comb
    a_fetch_port :
    assert (!i_rst_n || !read_live_r ||
        (o_fetch.view.job == fetch_tag_r && o_fetch.view.state == fetch_state_r &&
         o_fetch.view.cfg == fetch_cfg_r && o_fetch.load == fetch_load_r &&
         o_fetch.addr == fetch_addr_r));

  for (genvar p = 0; p < VIEW_PORTS; p++) begin : g_view
    always_comb
      a_view_port :
      assert (!i_rst_n || !read_live_r ||
          (o_view[p].job == view_tag_r[p] && o_view[p].state == view_state_r[p] &&
           o_view[p].cfg == view_cfg_r[p]));
  end

  // One retire pulse per freed entry, in the cycle after the free, naming an empty entry
  always_comb
    a_retire_pulse :
    assert (!i_rst_n || (o_retire_valid == freed_r && (!freed_r || o_retire_job == freed_index_r)));

  always_comb
    a_retire_once :
    assert (!i_rst_n || (retire_pulses_r + JOBNUM_W'(o_retire_valid) == free_count &&
        (!o_retire_valid || (o_retire_job == JOB_W'(free_count - 1'b1) &&
         state_r[o_retire_job] == JOB_EMPTY))));

  // Reachability
  always_comb c_second_record : cover (i_rst_n && record_taken && record_count == 1);

  always_comb c_skip_issued : cover (i_rst_n && issue && head_state == JOB_SKIP);

  always_comb
    c_cancelled_issued :
    cover (i_rst_n && issue && head_state == JOB_READY && cancel_r[issue_index]);

  always_comb c_timeout : cover (i_rst_n && timeout);

  always_comb c_second_free : cover (i_rst_n && freed_r && free_count == 2);

  always_comb c_second_retire_pulse : cover (i_rst_n && o_retire_valid && retire_pulses_r == 1);

endmodule

bind lm_regs_jobq lm_regs_jobq_props u_props (.*);
