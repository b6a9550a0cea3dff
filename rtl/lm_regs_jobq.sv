// Registers, descriptor queue and completions
//
// Software rings the doorbell and we fetch its descriptors in ring order into a 32-entry queue,
// whose entry number is the job tag that every unit uses. Units read decoded entries through
// registered read ports, one tag per port and cycle, and learn of freed entries from a retire
// pulse. The oldest entry completes once its weight path and its stream have reported done, or at
// once when its descriptor was malformed or unreadable: we write its completion record, free the
// entry on the write response and coalesce the interrupt. Abort, short streams and the watchdog
// raise cancel on an entry; the entry still completes through the normal path.
module lm_regs_jobq
  import lm_pkg::*;
  import lm_regs_pkg::*;
#(
    parameter int NSTAT = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Descriptor reads
    output logic                  o_dreq_valid,
    input  logic                  i_dreq_ready,
    output logic [AXI_ADDR_W-1:0] o_dreq_addr,
    output logic [     JOB_W-1:0] o_dreq_job,
    input  logic                  i_dbeat_valid,
    input  logic [     JOB_W-1:0] i_dbeat_job,
    input  logic                  i_dbeat_index,
    input  logic [AXI_DATA_W-1:0] i_dbeat_data,
    input  logic                  i_dbeat_err,

    // Completion writes
    output logic                  o_cwr_valid,
    input  logic                  i_cwr_ready,
    output logic [AXI_ADDR_W-1:0] o_cwr_addr,
    output logic [AXI_DATA_W-1:0] o_cwr_data,
    input  logic                  i_cwr_done_valid,
    input  logic                  i_cwr_done_err,

    // Job table read ports
    input  logic       [     JOB_W-1:0]            i_fetch_job,
    output job_entry_t                             o_fetch,
    input  logic       [VIEW_PORTS-1:0][JOB_W-1:0] i_view_job,
    output job_view_t  [VIEW_PORTS-1:0]            o_view,
    output logic                                   o_retire_valid,
    output logic       [     JOB_W-1:0]            o_retire_job,
    output logic       [      JOBS-1:0]            o_job_cancel,
    output logic       [      JOBS-1:0]            o_job_drop,

    // Job events
    input logic        [NSTAT-1:0]            i_stat_valid,
    input logic        [NSTAT-1:0][JOB_W-1:0] i_stat_job,
    input stat_flags_t [NSTAT-1:0]            i_stat_flags,
    input logic                               i_wpath_done_valid,
    input logic        [JOB_W-1:0]            i_wpath_done_job,
    input logic                               i_stream_done_valid,
    input logic        [JOB_W-1:0]            i_stream_done_job,
    input logic                               i_stream_short_valid,
    input logic        [JOB_W-1:0]            i_stream_short_job,
    input logic                               i_tb_full_valid,
    input logic        [JOB_W-1:0]            i_tb_full_job,
    input logic        [ TB_W-1:0]            i_tb_full_t,

    // Watchdog activity
    input logic             i_ingress_activity_valid,
    input logic [JOB_W-1:0] i_ingress_activity_job,
    input logic             i_egress_activity_valid,
    input logic [JOB_W-1:0] i_egress_activity_job,
    input logic             i_blk_done_valid,
    input logic [JOB_W-1:0] i_blk_done_job,
    input logic             i_mat_valid,
    input logic             i_mat_ready,
    input logic             i_mat_first,
    input logic [JOB_W-1:0] i_mat_job,

    // Counter increments
    input logic             i_cnt_clip,
    input logic             i_cnt_drop,
    input logic             i_cnt_retry,
    input logic             i_cnt_fail,
    input logic [K_MAX-1:0] i_cnt_sat,
    input logic [      5:0] i_cnt_dl_sat,

    output logic o_irq
);

  localparam int PTR_W = JOB_W + 1;
  localparam int RING_ADDR_W = RING_PTR_W + 6;
  localparam int FLAGS_W = $bits(stat_flags_t);
  localparam int CODE_W = $bits(status_code_e);

  // Software registers, kept in the APB register file
  logic ctrl_enable;
  logic [APB_DATA_W-1:0] desc_base_lo;
  logic [BASE_HI_W-1:0] desc_base_hi;
  logic [RING_SIZE_W-1:0] desc_size;
  logic [RING_PTR_W-1:0] desc_tail;
  logic [APB_DATA_W-1:0] cpl_base_lo;
  logic [BASE_HI_W-1:0] cpl_base_hi;
  logic [RING_SIZE_W-1:0] cpl_size;
  logic [RING_PTR_W-1:0] cpl_tail;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [COAL_COUNT_W-1:0] coal_count;
  logic [COAL_TIMER_W-1:0] coal_timer;
  logic [WDOG_W-1:0] wdog_limit;
  logic abort_valid;
  logic [JOBNUM_W-1:0] abort_jobnum;
  logic [IRQ_BITS-1:0] irq_clear;
  logic counter_clear;

  // Queue pointers: allocation, completion issue and free, each with a wrap bit
  logic [RING_PTR_W-1:0] fetch_count_r;
  logic [RING_PTR_W-1:0] cpl_next_r;
  logic [PTR_W-1:0] alloc_ptr;
  logic [PTR_W-1:0] issue_ptr;
  logic [PTR_W-1:0] free_ptr_r;
  logic [PTR_W-1:0] queued;
  logic [JOB_W-1:0] alloc_index;
  logic [JOB_W-1:0] issue_index;
  logic [JOB_W-1:0] free_index;
  logic queue_full;
  logic issue_pending;

  // Queue pointers are the low bits of the ring counts, which move with them
  assign alloc_ptr = fetch_count_r[PTR_W-1:0];
  assign issue_ptr = cpl_next_r[PTR_W-1:0];
  assign queued = alloc_ptr - free_ptr_r;
  assign alloc_index = alloc_ptr[JOB_W-1:0];
  assign issue_index = issue_ptr[JOB_W-1:0];
  assign free_index = free_ptr_r[JOB_W-1:0];
  assign queue_full = queued == PTR_W'(JOBS);
  assign issue_pending = issue_ptr != alloc_ptr;

  // Per-entry state
  job_state_e state_r[JOBS];
  logic [JOBNUM_W-1:0] jobnum_r[JOBS];
  job_cfg_t cfg_r[JOBS];
  job_load_t load_r[JOBS];
  job_addr_t addr_r[JOBS];
  logic [31:0] cookie_r[JOBS];
  status_code_e status_r[JOBS];
  stat_flags_t flags_r[JOBS];
  logic [JOBS-1:0] cancel_r;
  logic [JOBS-1:0] drop_r;
  logic [JOBS-1:0] wpath_done_r;
  logic [JOBS-1:0] stream_done_r;
  logic [JOBS-1:0] issued_r;
  logic [JOBS-1:0] cpl_error_r;
  logic [JOBS-1:0] tb_first_r;
  logic [PROGRESS_TBS_W-1:0] tb_count_r[JOBS];
  job_cfg_t entry_cfg[JOBS];

  // Descriptor fetch
  logic [RING_PTR_W-1:0] desc_head_r;
  logic [RING_PTR_W-1:0] desc_mask;
  logic [RING_ADDR_W-1:0] desc_offset;
  logic fetch;
  logic dreq_valid_r;
  logic [AXI_ADDR_W-1:0] dreq_addr_r;
  logic [JOB_W-1:0] dreq_job_r;

  assign desc_mask = ~({RING_PTR_W{1'b1}} << desc_size);
  assign desc_offset = {fetch_count_r & desc_mask, 6'b0};
  assign fetch = ctrl_enable && fetch_count_r != desc_tail && !queue_full &&
      (!dreq_valid_r || i_dreq_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dreq_valid_r  <= 1'b0;
      fetch_count_r <= '0;
    end else if (fetch) begin
      dreq_valid_r  <= 1'b1;
      fetch_count_r <= fetch_count_r + 1'b1;
    end else if (i_dreq_ready) begin
      dreq_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      dreq_addr_r <= {desc_base_hi, desc_base_lo} + AXI_ADDR_W'(desc_offset);
      dreq_job_r  <= alloc_index;
    end
  end

  assign o_dreq_valid = dreq_valid_r;
  assign o_dreq_addr  = dreq_addr_r;
  assign o_dreq_job   = dreq_job_r;

  // Decode
  logic fields_valid;
  logic [JOB_W-1:0] fields_job;
  job_load_t fields_load;
  job_addr_t fields_addr;
  logic [31:0] fields_cookie;
  logic decoded_valid;
  logic [JOB_W-1:0] decoded_job;
  job_cfg_t decoded_cfg;
  logic decoded_skip;
  status_code_e decoded_code;

  lm_regs_jobq_decode u_decode (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_beat_valid   (i_dbeat_valid),
      .i_beat_job     (i_dbeat_job),
      .i_beat_index   (i_dbeat_index),
      .i_beat_data    (i_dbeat_data),
      .i_beat_err     (i_dbeat_err),
      .o_fields_valid (fields_valid),
      .o_fields_job   (fields_job),
      .o_fields_load  (fields_load),
      .o_fields_addr  (fields_addr),
      .o_fields_cookie(fields_cookie),
      .o_done_valid   (decoded_valid),
      .o_done_job     (decoded_job),
      .o_done_cfg     (decoded_cfg),
      .o_done_skip    (decoded_skip),
      .o_done_code    (decoded_code)
  );

  // Descriptors read back count as taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_head_r <= '0;
    end else if (fields_valid) begin
      desc_head_r <= desc_head_r + 1'b1;
    end
  end

  // Completion issue
  logic [RING_PTR_W-1:0] cpl_head_r;
  logic [RING_PTR_W-1:0] cpl_mask;
  logic [RING_PTR_W-1:0] cpl_used;
  logic [RING_PTR_W:0] cpl_size_entries;
  logic [RING_ADDR_W-1:0] cpl_offset;
  logic cpl_room;
  job_state_e issue_state;
  logic issue_work_done;
  logic issue_ready;
  logic issue;
  logic issue_error;
  stat_flags_t issue_flags;
  status_code_e issue_code;
  logic cwr_valid_r;
  logic [AXI_ADDR_W-1:0] cwr_addr_r;
  logic [AXI_DATA_W-1:0] cwr_data_r;
  logic [AXI_DATA_W-1:0] cwr_record;
  logic retire;

  assign cpl_mask = ~({RING_PTR_W{1'b1}} << cpl_size);
  assign cpl_used = cpl_next_r - cpl_tail;
  assign cpl_size_entries = (RING_PTR_W + 1)'(1) << cpl_size;
  assign cpl_room = {1'b0, cpl_used} < cpl_size_entries;
  assign cpl_offset = RING_ADDR_W'({cpl_next_r & cpl_mask, 5'b0});

  assign issue_state = state_r[issue_index];
  assign issue_work_done = wpath_done_r[issue_index] && stream_done_r[issue_index];
  assign issue_ready = issue_pending &&
      (issue_state == JOB_SKIP || (issue_state == JOB_READY && issue_work_done));
  assign issue = issue_ready && cpl_room && (!cwr_valid_r || i_cwr_ready);
  assign issue_flags = flags_r[issue_index];
  assign issue_code = status_r[issue_index];
  assign issue_error = issue_code != ST_OK || issue_flags.h_err || issue_flags.rec_err ||
      issue_flags.pivot_fail;

  always_comb begin
    cwr_record = '0;
    cwr_record[CPL_JOBNUM_LSB+:JOBNUM_W] = jobnum_r[issue_index];
    cwr_record[CPL_CODE_LSB+:CODE_W] = issue_code;
    cwr_record[CPL_FLAGS_LSB+:FLAGS_W] = issue_flags;
    cwr_record[32*CPL_WORD_INDEX+:RING_PTR_W] = cpl_next_r;
    cwr_record[32*CPL_WORD_COOKIE+:32] = cookie_r[issue_index];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cwr_valid_r <= 1'b0;
      cpl_next_r  <= '0;
    end else if (issue) begin
      cwr_valid_r <= 1'b1;
      cpl_next_r  <= cpl_next_r + 1'b1;
    end else if (i_cwr_ready) begin
      cwr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      cwr_addr_r <= {cpl_base_hi, cpl_base_lo} + AXI_ADDR_W'(cpl_offset);
      cwr_data_r <= cwr_record;
    end
  end

  assign o_cwr_valid = cwr_valid_r;
  assign o_cwr_addr = cwr_addr_r;
  assign o_cwr_data = cwr_data_r;

  // Write responses retire entries in issue order
  assign retire = i_cwr_done_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_ptr_r <= '0;
      cpl_head_r <= '0;
    end else if (retire) begin
      free_ptr_r <= free_ptr_r + 1'b1;
      cpl_head_r <= cpl_head_r + 1'b1;
    end
  end

  // Abort by job number, whose low bits name the entry
  logic [JOB_W-1:0] abort_index;
  job_state_e abort_state;
  logic abort;

  assign abort_index = abort_jobnum[JOB_W-1:0];
  assign abort_state = state_r[abort_index];
  assign abort = abort_valid && jobnum_r[abort_index] == abort_jobnum &&
      (abort_state == JOB_FETCH || abort_state == JOB_READY) &&
      !(wpath_done_r[abort_index] && stream_done_r[abort_index]);

  // Watchdog activity
  // The events come from far units, so they are registered here before the decode. A matrix counts
  // once its first beat is taken.
  logic ingress_activity_r;
  logic [JOB_W-1:0] ingress_activity_job_r;
  logic egress_activity_r;
  logic [JOB_W-1:0] egress_activity_job_r;
  logic blk_done_r;
  logic [JOB_W-1:0] blk_done_job_r;
  logic mat_valid_r;
  logic mat_ready_r;
  logic mat_first_r;
  logic [JOB_W-1:0] mat_job_r;
  logic [JOBS-1:0] job_activity;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ingress_activity_r <= 1'b0;
      egress_activity_r <= 1'b0;
      blk_done_r <= 1'b0;
      mat_valid_r <= 1'b0;
      mat_ready_r <= 1'b0;
      mat_first_r <= 1'b0;
    end else begin
      ingress_activity_r <= i_ingress_activity_valid;
      egress_activity_r <= i_egress_activity_valid;
      blk_done_r <= i_blk_done_valid;
      mat_valid_r <= i_mat_valid;
      mat_ready_r <= i_mat_ready;
      mat_first_r <= i_mat_first;
    end
  end

  always_ff @(posedge i_clk) begin
    ingress_activity_job_r <= i_ingress_activity_job;
    egress_activity_job_r <= i_egress_activity_job;
    blk_done_job_r <= i_blk_done_job;
    mat_job_r <= i_mat_job;
  end

  always_comb begin
    job_activity = '0;
    if (ingress_activity_r) job_activity[ingress_activity_job_r] = 1'b1;
    if (egress_activity_r) job_activity[egress_activity_job_r] = 1'b1;
    if (blk_done_r) job_activity[blk_done_job_r] = 1'b1;
    if (mat_valid_r && mat_ready_r && mat_first_r) job_activity[mat_job_r] = 1'b1;
  end

  // Watchdog on the oldest entry that has not started to complete
  logic [WDOG_W-1:0] wdog_count_r;
  logic wdog_armed;
  logic wdog_active;
  logic wdog_progress;
  logic timeout;

  assign wdog_armed = wdog_limit != '0 && issue_pending && issue_state == JOB_READY &&
      !drop_r[issue_index];
  assign wdog_active = wdog_armed && !issue_work_done;
  assign wdog_progress = job_activity[issue_index] ||
      (i_wpath_done_valid && i_wpath_done_job == issue_index) ||
      (i_stream_done_valid && i_stream_done_job == issue_index);
  assign timeout = wdog_active && !wdog_progress && wdog_count_r >= wdog_limit - 1'b1;

  // The count holds while the job only waits for room in the completion ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || issue || timeout || wdog_limit == '0) begin
      wdog_count_r <= '0;
    end else if (wdog_active) begin
      wdog_count_r <= wdog_progress ? '0 : wdog_count_r + 1'b1;
    end
  end

  // Entry updates
  for (genvar e = 0; e < JOBS; e++) begin : g_entry
    logic allocate;
    logic decoded;
    logic take_fields;
    logic freed;
    logic aborted;
    logic timed_out;
    logic short_stream;
    logic wpath_done;
    logic stream_done;
    logic tb_full;
    stat_flags_t events;

    assign allocate = fetch && alloc_index == JOB_W'(e);
    assign decoded = decoded_valid && decoded_job == JOB_W'(e);
    assign take_fields = fields_valid && fields_job == JOB_W'(e);
    assign freed = retire && free_index == JOB_W'(e);
    assign aborted = abort && abort_index == JOB_W'(e);
    assign timed_out = timeout && issue_index == JOB_W'(e);
    assign short_stream = i_stream_short_valid && i_stream_short_job == JOB_W'(e);
    assign wpath_done = i_wpath_done_valid && i_wpath_done_job == JOB_W'(e);
    assign stream_done = i_stream_done_valid && i_stream_done_job == JOB_W'(e);
    assign tb_full = i_tb_full_valid && i_tb_full_job == JOB_W'(e);

    // Status events of an entry whose record is on its way are not reported
    always_comb begin
      events = '0;
      for (int s = 0; s < NSTAT; s++) begin
        if (i_stat_valid[s] && i_stat_job[s] == JOB_W'(e)) begin
          events = events | i_stat_flags[s];
        end
      end
      if (issued_r[e]) begin
        events = '0;
      end
    end

    // Control
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[e] <= JOB_EMPTY;
        cancel_r[e] <= 1'b0;
        drop_r[e] <= 1'b0;
        wpath_done_r[e] <= 1'b0;
        stream_done_r[e] <= 1'b0;
        issued_r[e] <= 1'b0;
        cpl_error_r[e] <= 1'b0;
        tb_first_r[e] <= 1'b0;
        tb_count_r[e] <= '0;
        status_r[e] <= ST_OK;
        flags_r[e] <= '0;
      end else if (allocate) begin
        state_r[e] <= JOB_FETCH;
        cancel_r[e] <= 1'b0;
        drop_r[e] <= 1'b0;
        wpath_done_r[e] <= 1'b0;
        stream_done_r[e] <= 1'b0;
        issued_r[e] <= 1'b0;
        cpl_error_r[e] <= 1'b0;
        tb_first_r[e] <= 1'b0;
        tb_count_r[e] <= '0;
        status_r[e] <= ST_OK;
        flags_r[e] <= '0;
      end else begin
        if (decoded) begin
          state_r[e] <= decoded_skip ? JOB_SKIP : JOB_READY;
        end else if (freed) begin
          state_r[e] <= JOB_EMPTY;
        end

        // A malformed or unreadable descriptor reports that, even after an abort
        if (decoded && decoded_skip) begin
          status_r[e] <= decoded_code;
        end else if (aborted && status_r[e] == ST_OK) begin
          status_r[e] <= ST_ABORTED;
        end else if (timed_out && status_r[e] == ST_OK) begin
          status_r[e] <= ST_TIMEOUT;
        end

        if (freed) begin
          cancel_r[e] <= 1'b0;
          drop_r[e]   <= 1'b0;
        end else begin
          if (aborted || timed_out || short_stream) cancel_r[e] <= 1'b1;
          if (timed_out) drop_r[e] <= 1'b1;
        end
        if (wpath_done) wpath_done_r[e] <= 1'b1;
        if (stream_done) stream_done_r[e] <= 1'b1;
        flags_r[e] <= flags_r[e] | events;

        if (issue && issue_index == JOB_W'(e)) begin
          issued_r[e] <= 1'b1;
          cpl_error_r[e] <= issue_error;
        end else if (freed) begin
          issued_r[e] <= 1'b0;
        end

        if (tb_full) begin
          if (i_tb_full_t == '0) tb_first_r[e] <= 1'b1;
          if (tb_count_r[e] != '1) tb_count_r[e] <= tb_count_r[e] + 1'b1;
        end
      end
    end

    // Data
    always_ff @(posedge i_clk) begin
      if (allocate) begin
        jobnum_r[e] <= fetch_count_r[JOBNUM_W-1:0];
      end
      if (take_fields) begin
        load_r[e]   <= fields_load;
        addr_r[e]   <= fields_addr;
        cookie_r[e] <= fields_cookie;
      end
      if (decoded) begin
        cfg_r[e] <= decoded_cfg;
      end
    end

    // Entry as the read ports show it
    always_comb begin
      entry_cfg[e] = cfg_r[e];
      entry_cfg[e].jobnum = jobnum_r[e];
    end
  end

  // Read ports, one cycle behind their tags
  job_entry_t fetch_r;
  job_view_t [VIEW_PORTS-1:0] view_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r.view.job   <= '0;
      fetch_r.view.state <= JOB_EMPTY;
    end else begin
      fetch_r.view.job   <= i_fetch_job;
      fetch_r.view.state <= state_r[i_fetch_job];
    end
    fetch_r.view.cfg <= entry_cfg[i_fetch_job];
    fetch_r.load     <= load_r[i_fetch_job];
    fetch_r.addr     <= addr_r[i_fetch_job];
  end

  for (genvar p = 0; p < VIEW_PORTS; p++) begin : g_view
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        view_r[p].job   <= '0;
        view_r[p].state <= JOB_EMPTY;
      end else begin
        view_r[p].job   <= i_view_job[p];
        view_r[p].state <= state_r[i_view_job[p]];
      end
      view_r[p].cfg <= entry_cfg[i_view_job[p]];
    end
  end

  assign o_fetch = fetch_r;
  assign o_view  = view_r;

  // Retire pulse, in the first cycle that the entry is empty
  logic retire_valid_r;
  logic [JOB_W-1:0] retire_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
    end else begin
      retire_valid_r <= retire;
    end
    retire_job_r <= free_index;
  end

  assign o_retire_valid = retire_valid_r;
  assign o_retire_job = retire_job_r;
  assign o_job_cancel = cancel_r;
  assign o_job_drop = drop_r;

  // Counters
  logic [COUNTER_W-1:0] counts[COUNTERS];

  lm_regs_jobq_counters u_counters (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (counter_clear),
      .i_clip  (i_cnt_clip),
      .i_drop  (i_cnt_drop),
      .i_retry (i_cnt_retry),
      .i_fail  (i_cnt_fail),
      .i_sat   (i_cnt_sat),
      .i_dl_sat(i_cnt_dl_sat),
      .o_count (counts)
  );

  // Interrupt
  logic [IRQ_BITS-1:0] irq_status;

  lm_regs_jobq_irq u_irq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_coal_count(coal_count),
      .i_coal_timer(coal_timer),
      .i_enable    (irq_enable),
      .i_clear     (irq_clear),
      .i_complete  (retire),
      .i_error     (retire && (cpl_error_r[free_index] || i_cwr_done_err)),
      .i_tb_ready  (i_tb_full_valid),
      .o_status    (irq_status),
      .o_irq       (o_irq)
  );

  // Register file
  lm_regs_jobq_apb u_apb (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_prdata           (o_prdata),
      .o_pready           (o_pready),
      .o_pslverr          (o_pslverr),
      .o_ctrl_enable      (ctrl_enable),
      .o_desc_base_lo     (desc_base_lo),
      .o_desc_base_hi     (desc_base_hi),
      .o_desc_size        (desc_size),
      .o_desc_tail        (desc_tail),
      .o_cpl_base_lo      (cpl_base_lo),
      .o_cpl_base_hi      (cpl_base_hi),
      .o_cpl_size         (cpl_size),
      .o_cpl_tail         (cpl_tail),
      .o_irq_enable       (irq_enable),
      .o_coal_count       (coal_count),
      .o_coal_timer       (coal_timer),
      .o_wdog_limit       (wdog_limit),
      .o_abort_valid      (abort_valid),
      .o_abort_jobnum     (abort_jobnum),
      .o_irq_clear        (irq_clear),
      .o_counter_clear    (counter_clear),
      .i_queued           (queued),
      .i_desc_head        (desc_head_r),
      .i_cpl_head         (cpl_head_r),
      .i_irq_status       (irq_status),
      .i_progress_valid   (issue_pending),
      .i_progress_jobnum  (jobnum_r[issue_index]),
      .i_progress_first_tb(tb_first_r[issue_index]),
      .i_progress_tbs     (tb_count_r[issue_index]),
      .i_count            (counts)
  );

  // Assertions
`ifndef SYNTHESIS
  // Queue ordering: every entry between the free and allocation pointers is in use, every other
  // entry is empty, and exactly the entries between the free and issue pointers are completing
  for (genvar e = 0; e < JOBS; e++) begin : g_entry_check
    logic [JOB_W-1:0] offset;
    logic in_queue;
    logic completing;
    assign offset = JOB_W'(e) - free_index;
    assign in_queue = {1'b0, offset} < queued;
    assign completing = {1'b0, offset} < PTR_W'(issue_ptr - free_ptr_r);

    a_queue_occupancy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_queue == (state_r[e] != JOB_EMPTY));

    a_queue_occupancy_formal :
    assert property (@(posedge i_clk) !i_rst_n || in_queue == (state_r[e] != JOB_EMPTY));

    a_completing_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) completing == issued_r[e]);

    a_completing_in_order_formal :
    assert property (@(posedge i_clk) !i_rst_n || completing == issued_r[e]);
  end

  a_pointers_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queued <= PTR_W'(JOBS) && PTR_W'(issue_ptr - free_ptr_r) <= queued);

  a_pointers_ordered_formal :
  assert property (@(posedge i_clk) !i_rst_n ||
      (queued <= PTR_W'(JOBS) && PTR_W'(issue_ptr - free_ptr_r) <= queued));

  a_allocate_empty_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch |-> state_r[alloc_index] == JOB_EMPTY);

  a_allocate_empty_entry_formal :
  assert property (@(posedge i_clk) !i_rst_n || !fetch || state_r[alloc_index] == JOB_EMPTY);

  a_complete_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && issue_state == JOB_READY |-> issue_work_done);

  a_complete_after_done_formal :
  assert property (@(posedge i_clk) !i_rst_n || !issue || issue_state != JOB_READY ||
      issue_work_done);

  a_complete_decoded_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> issue_state == JOB_READY || issue_state == JOB_SKIP);

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> issue_ptr != free_ptr_r && issued_r[free_index]);

  a_free_once_formal :
  assert property (@(posedge i_clk) !i_rst_n || !retire ||
      (issue_ptr != free_ptr_r && issued_r[free_index]));

  a_record_index_matches_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> cpl_next_r[JOBNUM_W-1:0] == jobnum_r[issue_index]);

  a_decode_of_fetching_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decoded_valid |-> state_r[decoded_job] == JOB_FETCH);

  a_done_for_ready_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wpath_done_valid |-> state_r[i_wpath_done_job] == JOB_READY &&
      !wpath_done_r[i_wpath_done_job]);

  a_stream_done_for_ready_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stream_done_valid |-> state_r[i_stream_done_job] == JOB_READY &&
      !stream_done_r[i_stream_done_job]);

  a_dreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dreq_valid && !i_dreq_ready |=> o_dreq_valid && $stable(
      o_dreq_addr
  ) && $stable(
      o_dreq_job
  ));

  a_cwr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cwr_valid && !i_cwr_ready |=> o_cwr_valid && $stable(
      o_cwr_addr
  ) && $stable(
      o_cwr_data
  ));
`endif

endmodule
