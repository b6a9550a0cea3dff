// lm_regs_jobq with an APB master, a descriptor memory behind a stand-in DMA port, a completion
// ring model and readers on the job table ports

module tb_lm_regs_jobq;
  import lm_pkg::*;
  import lm_regs_pkg::*;

  localparam int NSTAT = 5;
  localparam int CYCLE_LIMIT = 200000;
  localparam logic [AXI_ADDR_W-1:0] DESC_BASE = 40'h21_0000_1000;
  localparam logic [AXI_ADDR_W-1:0] CPL_BASE = 40'h33_0000_0200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // Descriptor and completion ports
  logic dreq_valid, dreq_ready;
  logic [AXI_ADDR_W-1:0] dreq_addr;
  logic [JOB_W-1:0] dreq_job;
  logic dbeat_valid, dbeat_index, dbeat_err;
  logic [JOB_W-1:0] dbeat_job;
  logic [AXI_DATA_W-1:0] dbeat_data;
  logic cwr_valid, cwr_ready, cwr_done_valid, cwr_done_err;
  logic [AXI_ADDR_W-1:0] cwr_addr;
  logic [AXI_DATA_W-1:0] cwr_data;

  // Job table read ports and events
  logic [JOB_W-1:0] fetch_job = '0;
  job_entry_t fetch_entry;
  logic [VIEW_PORTS-1:0][JOB_W-1:0] view_job = '0;
  job_view_t [VIEW_PORTS-1:0] view;
  logic retire_valid;
  logic [JOB_W-1:0] retire_job;
  logic [JOBS-1:0] job_cancel, job_drop;
  logic [NSTAT-1:0] stat_valid = '0;
  logic [NSTAT-1:0][JOB_W-1:0] stat_job = '0;
  stat_flags_t [NSTAT-1:0] stat_flags = '0;
  logic wpath_done_valid = 1'b0;
  logic [JOB_W-1:0] wpath_done_job = '0;
  logic stream_done_valid = 1'b0;
  logic [JOB_W-1:0] stream_done_job = '0;
  logic stream_short_valid = 1'b0;
  logic [JOB_W-1:0] stream_short_job = '0;
  logic tb_full_valid = 1'b0;
  logic [JOB_W-1:0] tb_full_job = '0;
  logic [TB_W-1:0] tb_full_t = '0;
  logic ingress_activity_valid = 1'b0;
  logic [JOB_W-1:0] ingress_activity_job = '0;
  logic egress_activity_valid = 1'b0;
  logic [JOB_W-1:0] egress_activity_job = '0;
  logic blk_done_valid = 1'b0;
  logic [JOB_W-1:0] blk_done_job = '0;
  logic mat_valid = 1'b0;
  logic mat_ready = 1'b0;
  logic mat_first = 1'b0;
  logic [JOB_W-1:0] mat_job = '0;
  logic cnt_clip = 1'b0;
  logic cnt_drop = 1'b0;
  logic cnt_retry = 1'b0;
  logic cnt_fail = 1'b0;
  logic [K_MAX-1:0] cnt_sat = '0;
  logic [5:0] cnt_dl_sat = '0;
  logic irq;

  lm_regs_jobq #(
      .NSTAT(NSTAT)
  ) u_dut (
      .i_clk                   (clk),
      .i_rst_n                 (rst_n),
      .i_psel                  (psel),
      .i_penable               (penable),
      .i_pwrite                (pwrite),
      .i_paddr                 (paddr),
      .i_pwdata                (pwdata),
      .i_pstrb                 (pstrb),
      .i_pprot                 (3'b000),
      .o_prdata                (prdata),
      .o_pready                (pready),
      .o_pslverr               (pslverr),
      .o_dreq_valid            (dreq_valid),
      .i_dreq_ready            (dreq_ready),
      .o_dreq_addr             (dreq_addr),
      .o_dreq_job              (dreq_job),
      .i_dbeat_valid           (dbeat_valid),
      .i_dbeat_job             (dbeat_job),
      .i_dbeat_index           (dbeat_index),
      .i_dbeat_data            (dbeat_data),
      .i_dbeat_err             (dbeat_err),
      .o_cwr_valid             (cwr_valid),
      .i_cwr_ready             (cwr_ready),
      .o_cwr_addr              (cwr_addr),
      .o_cwr_data              (cwr_data),
      .i_cwr_done_valid        (cwr_done_valid),
      .i_cwr_done_err          (cwr_done_err),
      .i_fetch_job             (fetch_job),
      .o_fetch                 (fetch_entry),
      .i_view_job              (view_job),
      .o_view                  (view),
      .o_retire_valid          (retire_valid),
      .o_retire_job            (retire_job),
      .o_job_cancel            (job_cancel),
      .o_job_drop              (job_drop),
      .i_stat_valid            (stat_valid),
      .i_stat_job              (stat_job),
      .i_stat_flags            (stat_flags),
      .i_wpath_done_valid      (wpath_done_valid),
      .i_wpath_done_job        (wpath_done_job),
      .i_stream_done_valid     (stream_done_valid),
      .i_stream_done_job       (stream_done_job),
      .i_stream_short_valid    (stream_short_valid),
      .i_stream_short_job      (stream_short_job),
      .i_tb_full_valid         (tb_full_valid),
      .i_tb_full_job           (tb_full_job),
      .i_tb_full_t             (tb_full_t),
      .i_ingress_activity_valid(ingress_activity_valid),
      .i_ingress_activity_job  (ingress_activity_job),
      .i_egress_activity_valid (egress_activity_valid),
      .i_egress_activity_job   (egress_activity_job),
      .i_blk_done_valid        (blk_done_valid),
      .i_blk_done_job          (blk_done_job),
      .i_mat_valid             (mat_valid),
      .i_mat_ready             (mat_ready),
      .i_mat_first             (mat_first),
      .i_mat_job               (mat_job),
      .i_cnt_clip              (cnt_clip),
      .i_cnt_drop              (cnt_drop),
      .i_cnt_retry             (cnt_retry),
      .i_cnt_fail              (cnt_fail),
      .i_cnt_sat               (cnt_sat),
      .i_cnt_dl_sat            (cnt_dl_sat),
      .o_irq                   (irq)
  );

  int cycle = 0;
  int errors = 0;
  string name = "regs_jobq";

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
  end

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= 5) $fatal(1, "too many mismatches");
  endtask

  task automatic check(input logic [31:0] got, input logic [31:0] expected, input string what);
    if (got !== expected) fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, expected));
  endtask

  // APB master; every task starts and ends right after a rising edge, with one idle cycle after
  // each access
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    if (err) fail($sformatf("write to 0x%03h gave PSLVERR", addr));
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    if (err) fail($sformatf("read of 0x%03h gave PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    check(data, expected, $sformatf("register 0x%03h", addr));
  endtask

  // Descriptors
  typedef struct {
    logic dir;
    logic [1:0] alg;
    int m;
    int k;
    int nb;
    int nsc;
    int nsym;
    int nt;
    logic [31:0] noise;
    logic [31:0] reg_term;
    logic [7:0] shift;
    logic [AXI_ADDR_W-1:0] h_base;
    logic [23:0] h_stride;
    logic [AXI_ADDR_W-1:0] rec_base;
    logic [31:0] cookie;
  } desc_t;

  function automatic desc_t good_desc(input int seed);
    desc_t d;
    d.dir = seed[0];
    d.alg = 2'(seed % 3);
    d.m = 8 * (1 + seed % 8);
    d.k = 1 + (seed * 7) % (d.m < 16 ? d.m : 16);
    d.nb = 1 + (seed * 5) % 16;
    d.nsc = d.nb * 10 + seed % 7;
    d.nsym = 1 + (seed * 3) % 14;
    d.nt = 1 + (seed * 11) % 14;
    d.noise = 32'h1000 + seed;
    d.reg_term = 32'h2000 + seed;
    d.shift = 8'(seed - 3);
    d.h_base = 40'h40_0000_0000 + 40'(seed * 4096);
    d.h_stride = 24'(4 * d.k * d.m + 32 * (seed % 3));
    d.rec_base = 40'h50_0000_0000 + 40'(seed * 128 * 256);
    d.cookie = 32'hC00C_0000 + seed;
    return d;
  endfunction

  function automatic logic [511:0] pack(input desc_t d);
    logic [15:0][31:0] w;
    w = '0;
    w[0] = {3'b0, 5'(d.nb), 3'b0, 5'(d.k), 1'b0, 7'(d.m), 5'b0, d.alg, d.dir};
    w[1] = {4'b0, 4'(d.nt), 4'b0, 4'(d.nsym), 4'b0, 12'(d.nsc)};
    w[2] = d.noise;
    w[3] = d.reg_term;
    w[4] = {24'hABCDEF, d.shift};
    w[5] = 32'hFFFF_FFFF;
    w[6] = d.h_base[31:0];
    w[7] = {24'hFFFFFF, d.h_base[39:32]};
    w[8] = {8'hEE, d.h_stride};
    w[9] = 32'h5555_AAAA;
    w[10] = d.rec_base[31:0];
    w[11] = {24'h777777, d.rec_base[39:32]};
    w[12] = d.cookie;
    w[15] = 32'hDEAD_BEEF;
    return w;
  endfunction

  function automatic bit malformed(input desc_t d);
    int nfb;
    nfb = d.nb == 0 ? 0 : (d.nsc + d.nb - 1) / d.nb;
    return d.alg == 3 || d.m % 8 != 0 || d.m < 8 || d.m > 64 || d.k < 1 || d.k > 16 ||
        d.k > d.m || d.nb < 1 || d.nb > 16 || d.nt < 1 || d.nt > 14 || d.nsym < 1 ||
        d.nsym > 14 || d.nsc == 0 || nfb > 207 || d.h_base[4:0] != 0 || d.h_stride[4:0] != 0 ||
        int'(d.h_stride) < 4 * d.k * d.m || d.rec_base[6:0] != 0;
  endfunction

  // Descriptor memory behind a stand-in DMA port
  logic [511:0] desc_mem[logic [AXI_ADDR_W-1:0]];
  logic [  1:0] desc_err[logic [AXI_ADDR_W-1:0]];
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [JOB_W-1:0] job;
    int due;
  } dreq_t;
  dreq_t dreqs[$];
  int dbeat_next = 0;
  int dreq_ready_percent = 60;
  int desc_latency_max = 20;
  int desc_fetches = 0;
  int max_desc_outstanding = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dreq_ready  <= 1'b0;
      dbeat_valid <= 1'b0;
      dreqs.delete();
      dbeat_next = 0;
    end else begin
      if (dreq_valid && dreq_ready) begin
        dreq_t r;
        r.addr = dreq_addr;
        r.job  = dreq_job;
        r.due  = cycle + $urandom_range(desc_latency_max, 2);
        dreqs.push_back(r);
        desc_fetches++;
        if (dreqs.size() > max_desc_outstanding) max_desc_outstanding = dreqs.size();
      end
      dbeat_valid <= 1'b0;
      if (dreqs.size() != 0 && dreqs[0].due <= cycle && $urandom_range(3) != 0) begin
        logic [511:0] d;
        logic [  1:0] e;
        d = desc_mem.exists(dreqs[0].addr) ? desc_mem[dreqs[0].addr] : '0;
        e = desc_err.exists(dreqs[0].addr) ? desc_err[dreqs[0].addr] : '0;
        dbeat_valid <= 1'b1;
        dbeat_job   <= dreqs[0].job;
        dbeat_index <= dbeat_next[0];
        dbeat_data  <= d[256*dbeat_next+:256];
        dbeat_err   <= e[dbeat_next];
        if (dbeat_next == 1) begin
          void'(dreqs.pop_front());
          dbeat_next = 0;
        end else begin
          dbeat_next = 1;
        end
      end
      dreq_ready <= $urandom_range(99) < dreq_ready_percent;
    end
  end

  // Completion ring model, which also checks order and that done events came first
  logic [AXI_DATA_W-1:0] cpl_log[$];
  int cpl_due[$];
  logic cpl_resp_err[$];
  int cwr_ready_percent = 70;
  bit cpl_inject_err = 1'b0;
  int cpl_expected_index = 0;
  int cpl_log2 = 4;
  logic [JOBS-1:0] sent_wpath_done = '0;
  logic [JOBS-1:0] sent_stream_done = '0;

  // The fetch port sweeps the tags and reads a freed entry in the cycle of its write response and
  // again in the next. The view ports read random tags, often the fetch port's own.
  typedef enum logic [1:0] {
    PROBE_NONE,
    PROBE_FREEING,
    PROBE_FREED
  } probe_e;
  logic [JOBNUM_W-1:0] cpl_jobnums[$];
  logic [JOB_W-1:0] done_tag = '0;
  probe_e probe = PROBE_NONE;
  bit watching = 1'b0;
  logic [JOB_W-1:0] watch_tag = '0;
  logic [JOBNUM_W-1:0] probe_jobnum = '0;

  always @(posedge clk) begin
    logic [JOB_W-1:0] next_fetch;
    if (!rst_n) begin
      cwr_ready <= 1'b0;
      cwr_done_valid <= 1'b0;
      cpl_due.delete();
      cpl_resp_err.delete();
      cpl_jobnums.delete();
      probe <= PROBE_NONE;
      fetch_job <= '0;
    end else begin
      if (cwr_valid && cwr_ready) begin
        int index;
        int slot;
        int code;
        int tag;
        index = int'(cwr_data[32+:16]);
        slot  = index % (1 << cpl_log2);
        code  = int'(cwr_data[8+:4]);
        tag   = int'(cwr_data[4:0]);
        if (index != cpl_expected_index) begin
          fail($sformatf("completion for ring index %0d, expected %0d", index, cpl_expected_index));
        end
        if (cwr_addr != CPL_BASE + AXI_ADDR_W'(32 * slot)) begin
          fail($sformatf("completion %0d written at %h", index, cwr_addr));
        end
        if (cwr_data[7:0] != 8'(index)) fail("completion job number is not the ring index");
        if (cwr_data[255:96] != '0 || cwr_data[15:12] != '0) fail("completion padding not 0");
        if ((code == int'(ST_OK) || code == int'(ST_ABORTED) || code == int'(ST_TIMEOUT)) &&
            !(sent_wpath_done[tag] && sent_stream_done[tag])) begin
          fail($sformatf("completion of job %0d before its done events", index));
        end
        sent_wpath_done[tag] = 1'b0;
        sent_stream_done[tag] = 1'b0;
        cpl_expected_index = (cpl_expected_index + 1) % 65536;
        cpl_log.push_back(cwr_data);
        cpl_due.push_back(cycle + $urandom_range(15, 1));
        cpl_resp_err.push_back(cpl_inject_err);
        cpl_jobnums.push_back(cwr_data[7:0]);
      end
      cwr_done_valid <= 1'b0;
      next_fetch = watching ? watch_tag : fetch_job + 1'b1;
      if (probe == PROBE_FREEING) begin
        next_fetch = fetch_job;
        probe <= PROBE_FREED;
      end else begin
        probe <= PROBE_NONE;
      end
      if (cpl_due.size() != 0 && cpl_due[0] <= cycle) begin
        cwr_done_valid <= 1'b1;
        cwr_done_err   <= cpl_resp_err.pop_front();
        void'(cpl_due.pop_front());
        probe_jobnum <= cpl_jobnums[0];
        done_tag <= JOB_W'(cpl_jobnums[0]);
        next_fetch = JOB_W'(cpl_jobnums.pop_front());
        probe <= PROBE_FREEING;
      end
      fetch_job <= next_fetch;
      for (int p = 0; p < VIEW_PORTS; p++) begin
        view_job[p] <= $urandom_range(1) != 0 ? next_fetch : JOB_W'($urandom_range(JOBS - 1));
      end
      cwr_ready <= $urandom_range(99) < cwr_ready_percent;
    end
  end

  // Read port monitor: echo after one cycle, agreement of ports that read one tag, the retire pulse,
  // and the copy of the table that the tests read
  job_state_e job_state[JOBS];
  job_cfg_t job_cfg[JOBS];
  job_load_t job_load[JOBS];
  job_addr_t job_addr[JOBS];
  logic read_live_q = 1'b0;
  logic [JOB_W-1:0] fetch_job_q;
  logic [VIEW_PORTS-1:0][JOB_W-1:0] view_job_q;
  probe_e probe_q;
  logic [JOBNUM_W-1:0] probe_jobnum_q;
  logic done_q;
  logic [JOB_W-1:0] done_tag_q;
  int probes_freeing = 0;
  int probes_freed = 0;
  int retires = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_live_q <= 1'b0;
      done_q <= 1'b0;
      probe_q <= PROBE_NONE;
      for (int e = 0; e < JOBS; e++) job_state[e] = JOB_EMPTY;
    end else begin
      if (read_live_q) begin
        // Ports
        if (fetch_entry.view.job != fetch_job_q) begin
          fail($sformatf("fetch port echoed tag %0d for %0d", fetch_entry.view.job, fetch_job_q));
        end
        for (int p = 0; p < VIEW_PORTS; p++) begin
          if (view[p].job != view_job_q[p]) begin
            fail($sformatf("view port %0d echoed tag %0d for %0d", p, view[p].job, view_job_q[p]));
          end
          if (view[p].job == fetch_entry.view.job &&
              (view[p].state != fetch_entry.view.state || view[p].cfg !== fetch_entry.view.cfg)) begin
            fail($sformatf("view port %0d and the fetch port differ on tag %0d", p, view[p].job));
          end
        end

        // Retire pulse one cycle after each write response
        if (retire_valid != done_q || (done_q && retire_job != done_tag_q)) begin
          fail($sformatf(
               "retire %0b job %0d, expected %0b job %0d",
               retire_valid,
               retire_job,
               done_q,
               done_tag_q
               ));
        end
        if (retire_valid) retires++;

        // Entry read in the cycle that it is freed, and in the next
        if (probe_q == PROBE_FREEING) begin
          probes_freeing++;
          if (!(fetch_entry.view.state inside {JOB_READY, JOB_SKIP}) ||
              fetch_entry.view.cfg.jobnum != probe_jobnum_q) begin
            fail($sformatf(
                 "entry %0d read in its freeing cycle: state %0d job number %0d",
                 fetch_entry.view.job,
                 fetch_entry.view.state,
                 fetch_entry.view.cfg.jobnum
                 ));
          end
        end
        if (probe_q == PROBE_FREED) begin
          probes_freed++;
          if (fetch_entry.view.state != JOB_EMPTY) begin
            fail($sformatf("entry %0d not empty after its retire pulse", fetch_entry.view.job));
          end
        end

        // Copy of the table
        job_state[fetch_entry.view.job] = fetch_entry.view.state;
        job_cfg[fetch_entry.view.job]   = fetch_entry.view.cfg;
        job_load[fetch_entry.view.job]  = fetch_entry.load;
        job_addr[fetch_entry.view.job]  = fetch_entry.addr;
      end
      read_live_q <= 1'b1;
      fetch_job_q <= fetch_job;
      view_job_q <= view_job;
      probe_q <= probe;
      probe_jobnum_q <= probe_jobnum;
      done_q <= cwr_done_valid;
      done_tag_q <= done_tag;
    end
  end

  // Software ring state
  int desc_tail = 0;
  int cpl_tail = 0;
  int desc_log2 = 4;

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    desc_tail = 0;
    cpl_tail = 0;
    cpl_expected_index = 0;
    cpl_log.delete();
    desc_mem.delete();
    desc_err.delete();
    sent_wpath_done  = '0;
    sent_stream_done = '0;
  endtask

  task automatic setup_rings(input int dlog2, input int clog2);
    desc_log2 = dlog2;
    cpl_log2  = clog2;
    write_reg(REG_DESC_BASE_LO, DESC_BASE[31:0]);
    write_reg(REG_DESC_BASE_HI, 32'(DESC_BASE[39:32]));
    write_reg(REG_DESC_SIZE, dlog2);
    write_reg(REG_CPL_BASE_LO, CPL_BASE[31:0]);
    write_reg(REG_CPL_BASE_HI, 32'(CPL_BASE[39:32]));
    write_reg(REG_CPL_SIZE, clog2);
    write_reg(REG_CTRL, 32'h1);
  endtask

  // Place a descriptor at the tail; the doorbell is rung separately
  task automatic place(input desc_t d, input logic [1:0] err = 2'b00);
    logic [AXI_ADDR_W-1:0] a;
    int slot;
    slot = desc_tail % (1 << desc_log2);
    a = DESC_BASE + AXI_ADDR_W'(64 * slot);
    desc_mem[a] = pack(d);
    if (err != 0) desc_err[a] = err;
    else if (desc_err.exists(a)) desc_err.delete(a);
    desc_tail++;
  endtask

  task automatic doorbell();
    write_reg(REG_DESC_TAIL, 32'(desc_tail % 65536));
  endtask

  // The fetch port reads the awaited tag in every cycle, so the decode is seen two cycles late at most
  task automatic wait_decoded(input int index, input int limit = 500);
    int tag;
    int waited;
    tag = index % JOBS;
    waited = 0;
    watch_tag = JOB_W'(tag);
    watching = 1'b1;
    while (!(job_state[tag] == JOB_READY || job_state[tag] == JOB_SKIP) ||
           job_cfg[tag].jobnum != 8'(index)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("job %0d not decoded", index));
        break;
      end
    end
    watching = 1'b0;
  endtask

  // Job events, one cycle each. Every task ends with an idle cycle, so that no signal takes two
  // nonblocking assignments in one time step, whose order Verilator's timing mode does not keep.
  task automatic wpath_done(input int tag);
    wpath_done_valid <= 1'b1;
    wpath_done_job   <= JOB_W'(tag);
    sent_wpath_done[tag] = 1'b1;
    @(posedge clk);
    wpath_done_valid <= 1'b0;
    @(posedge clk);
  endtask

  // One activity event: RE in, RE out, block done, first matrix beat taken, then two matrix beats
  // that are no progress, one not taken and one not the first
  task automatic activity(input int kind, input int tag);
    unique case (kind)
      0: begin
        ingress_activity_valid <= 1'b1;
        ingress_activity_job   <= JOB_W'(tag);
      end
      1: begin
        egress_activity_valid <= 1'b1;
        egress_activity_job   <= JOB_W'(tag);
      end
      2: begin
        blk_done_valid <= 1'b1;
        blk_done_job   <= JOB_W'(tag);
      end
      default: begin
        mat_valid <= 1'b1;
        mat_ready <= kind != 4;
        mat_first <= kind != 5;
        mat_job   <= JOB_W'(tag);
      end
    endcase
    @(posedge clk);
    ingress_activity_valid <= 1'b0;
    egress_activity_valid <= 1'b0;
    blk_done_valid <= 1'b0;
    mat_valid <= 1'b0;
    mat_ready <= 1'b0;
    mat_first <= 1'b0;
  endtask

  task automatic stream_done(input int tag);
    stream_done_valid <= 1'b1;
    stream_done_job   <= JOB_W'(tag);
    sent_stream_done[tag] = 1'b1;
    @(posedge clk);
    stream_done_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic stat(input int source, input int tag, input stat_flags_t flags);
    stat_valid[source] <= 1'b1;
    stat_job[source]   <= JOB_W'(tag);
    stat_flags[source] <= flags;
    @(posedge clk);
    stat_valid[source] <= 1'b0;
    @(posedge clk);
  endtask

  task automatic tb_full(input int tag, input int t);
    tb_full_valid <= 1'b1;
    tb_full_job <= JOB_W'(tag);
    tb_full_t <= TB_W'(t);
    @(posedge clk);
    tb_full_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Wait for a completion record and check it
  task automatic expect_completion(input int index, input status_code_e code,
                                   input logic [15:0] flags, input logic [31:0] cookie,
                                   input int limit = 2000);
    int waited;
    logic [AXI_DATA_W-1:0] r;
    waited = 0;
    while (cpl_log.size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("no completion for job %0d", index));
        return;
      end
    end
    r = cpl_log.pop_front();
    if (r[7:0] != 8'(index) || r[11:8] != code || r[31:16] != flags ||
        r[47:32] != 16'(index) || r[95:64] != cookie) begin
      fail($sformatf(
           {
             "completion: job %0d code %0d flags %04h index %0d cookie %08h, ",
             "expected %0d %0d %04h %0d %08h"
           },
           r[7:0],
           r[11:8],
           r[31:16],
           r[47:32],
           r[95:64],
           index % 256,
           code,
           flags,
           index,
           cookie
           ));
    end
  endtask

  task automatic consume_completions(input int count);
    cpl_tail += count;
    write_reg(REG_CPL_TAIL, 32'(cpl_tail % 65536));
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    int tries;
    tries = 0;
    do begin
      repeat (20) @(posedge clk);
      read_reg(REG_STATUS, status);
      tries++;
    end while (!status[STATUS_IDLE] && tries < 100);
    if (!status[STATUS_IDLE]) fail("queue did not drain");
  endtask

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  // Register reset values, access types and PSLVERR
  task automatic test_registers();
    logic [31:0] data;
    logic err;
    logic [APB_ADDR_W-1:0] outside[$] = '{
        12'h024,
        12'h028,
        12'h02C,
        12'h044,
        12'h04C,
        12'h068,
        12'h06C,
        12'h074,
        12'h07C,
        12'h0D4,
        12'h0F8,
        12'h100,
        12'h400,
        12'hFFC
    };
    expect_reg(REG_ID, ID_VALUE);
    expect_reg(REG_CONFIG, CONFIG_VALUE);
    expect_reg(REG_CTRL, 0);
    expect_reg(REG_STATUS, 32'h100);
    expect_reg(REG_DESC_BASE_LO, 0);
    expect_reg(REG_DESC_BASE_HI, 0);
    expect_reg(REG_DESC_SIZE, 0);
    expect_reg(REG_DESC_HEAD, 0);
    expect_reg(REG_DESC_TAIL, 0);
    expect_reg(REG_CPL_BASE_LO, 0);
    expect_reg(REG_CPL_BASE_HI, 0);
    expect_reg(REG_CPL_SIZE, 0);
    expect_reg(REG_CPL_HEAD, 0);
    expect_reg(REG_CPL_TAIL, 0);
    expect_reg(REG_IRQ_STATUS, 0);
    expect_reg(REG_IRQ_ENABLE, 0);
    expect_reg(REG_IRQ_COAL_COUNT, 1);
    expect_reg(REG_IRQ_COAL_TIMER, 0);
    expect_reg(REG_ABORT, 0);
    expect_reg(REG_WDOG_LIMIT, 0);
    expect_reg(REG_PROGRESS, 0);
    for (int c = 0; c < COUNTERS; c++) expect_reg(REG_SAT_COUNT0 + 12'(4 * c), 0);
    expect_reg(REG_COUNTER_CLEAR, 0);

    // Writable bits
    write_reg(REG_DESC_BASE_LO, '1);
    expect_reg(REG_DESC_BASE_LO, 32'hFFFF_FFC0);
    write_reg(REG_DESC_BASE_HI, '1);
    expect_reg(REG_DESC_BASE_HI, 32'hFF);
    write_reg(REG_DESC_SIZE, '1);
    expect_reg(REG_DESC_SIZE, 32'hF);
    write_reg(REG_CPL_BASE_LO, '1);
    expect_reg(REG_CPL_BASE_LO, 32'hFFFF_FFE0);
    write_reg(REG_CPL_BASE_HI, '1);
    expect_reg(REG_CPL_BASE_HI, 32'hFF);
    write_reg(REG_CPL_SIZE, '1);
    expect_reg(REG_CPL_SIZE, 32'hF);
    write_reg(REG_CPL_TAIL, '1);
    expect_reg(REG_CPL_TAIL, 32'hFFFF);
    write_reg(REG_IRQ_ENABLE, '1);
    expect_reg(REG_IRQ_ENABLE, 32'h7);
    write_reg(REG_IRQ_COAL_COUNT, '1);
    expect_reg(REG_IRQ_COAL_COUNT, 32'hFF);
    write_reg(REG_IRQ_COAL_TIMER, '1);
    expect_reg(REG_IRQ_COAL_TIMER, 32'hFF_FFFF);
    write_reg(REG_WDOG_LIMIT, 32'h1234_5678);
    expect_reg(REG_WDOG_LIMIT, 32'h1234_5678);

    // Byte strobes
    apb(1'b1, REG_WDOG_LIMIT, 32'hAABB_CCDD, 4'b0101, data, err);
    expect_reg(REG_WDOG_LIMIT, 32'h12BB_56DD);

    // Read-only and write-only registers
    write_reg(REG_ID, 0);
    expect_reg(REG_ID, ID_VALUE);
    write_reg(REG_CONFIG, 0);
    expect_reg(REG_CONFIG, CONFIG_VALUE);
    write_reg(REG_STATUS, 0);
    expect_reg(REG_STATUS, 32'h100);
    write_reg(REG_DESC_HEAD, '1);
    expect_reg(REG_DESC_HEAD, 0);
    write_reg(REG_CPL_HEAD, '1);
    expect_reg(REG_CPL_HEAD, 0);
    write_reg(REG_PROGRESS, '1);
    expect_reg(REG_PROGRESS, 0);
    write_reg(REG_CLIP_COUNT, '1);
    expect_reg(REG_CLIP_COUNT, 0);
    write_reg(REG_IRQ_STATUS, '1);
    expect_reg(REG_IRQ_STATUS, 0);
    write_reg(REG_ABORT, 32'h8000_0005);
    expect_reg(REG_ABORT, 0);
    if (job_cancel != '0) fail("abort of an empty queue set cancel");

    // Outside the map
    foreach (outside[i]) begin
      apb(1'b0, outside[i], '0, 4'h0, data, err);
      if (!err || data != 0)
        fail($sformatf("read of 0x%03h: err %0b data %h", outside[i], err, data));
      apb(1'b1, outside[i], '1, 4'hF, data, err);
      if (!err) fail($sformatf("write to 0x%03h without PSLVERR", outside[i]));
    end
    apb(1'b0, REG_ID, '0, 4'h0, data, err);
    if (err) fail("PSLVERR stuck after an access outside the map");
  endtask

  // One job through fetch, decode and completion, with the table checked
  task automatic test_fetch();
    desc_t d[8];
    int order[8];
    setup_rings(3, 4);
    for (int i = 0; i < 8; i++) begin
      d[i] = good_desc(i + 1);
      place(d[i]);
    end
    doorbell();
    for (int i = 0; i < 8; i++) begin
      wait_decoded(i);
      if (job_state[i] != JOB_READY) fail($sformatf("job %0d not ready", i));
      if (job_cfg[i].dir != dir_e'(d[i].dir) || job_cfg[i].alg != alg_e'(d[i].alg) ||
          int'(job_cfg[i].m) != d[i].m || int'(job_cfg[i].k) != d[i].k ||
          int'(job_cfg[i].nb) != d[i].nb || int'(job_cfg[i].nt) != d[i].nt ||
          int'(job_cfg[i].nsc) != d[i].nsc || int'(job_cfg[i].nsym) != d[i].nsym ||
          int'(job_cfg[i].nfb) != ceil_div(
              d[i].nsc, d[i].nb
          ) || int'(job_cfg[i].ntb) != ceil_div(
              d[i].nsym, d[i].nt
          ) || job_cfg[i].out_shift != d[i].shift || job_cfg[i].jobnum != 8'(i)) begin
        fail($sformatf("decoded shape of job %0d", i));
      end
      if (job_load[i].noise_var != d[i].noise || job_load[i].reg_term != d[i].reg_term ||
          job_addr[i].h_base != d[i].h_base || job_addr[i].h_stride != d[i].h_stride ||
          job_addr[i].rec_base != d[i].rec_base) begin
        fail($sformatf("terms or addresses of job %0d", i));
      end
    end
    expect_reg(REG_DESC_HEAD, 8);
    expect_reg(REG_STATUS, 8);
    expect_reg(REG_PROGRESS, 32'h100);

    // Progress of the oldest job
    tb_full(1, 0);
    tb_full(0, 1);
    tb_full(0, 0);
    expect_reg(REG_PROGRESS, 32'h0002_0300);

    // Done events out of order; completions must still come in ring order
    for (int i = 7; i >= 0; i--) begin
      stream_done(i);
      repeat ($urandom_range(5)) @(posedge clk);
    end
    for (int i = 0; i < 8; i++) begin
      if (i % 2 == 0) stat(i % NSTAT, i, stat_flags_t'(16'(1 << (i + 4))));
      wpath_done((i * 5) % 8);
    end
    for (int i = 0; i < 8; i++) begin
      expect_completion(i, ST_OK, i % 2 == 0 ? 16'(1 << (i + 4)) : 16'h0, d[i].cookie);
    end
    consume_completions(8);
    wait_idle();
    expect_reg(REG_CPL_HEAD, 8);
    expect_reg(REG_PROGRESS, 0);

    // A longer random run through the wrap of both rings
    for (int round = 0; round < 6; round++) begin
      int count;
      int first;
      count = $urandom_range(8, 1);
      first = desc_tail;
      for (int i = 0; i < count; i++) begin
        d[i] = good_desc(first + i + 40);
        place(d[i]);
      end
      // The second doorbell lands while the first reads are under way
      write_reg(REG_DESC_TAIL, 32'((first + (count + 1) / 2) % 65536));
      doorbell();
      for (int i = 0; i < count; i++) wait_decoded(first + i);
      for (int i = 0; i < count; i++) order[i] = i;
      for (int i = count - 1; i > 0; i--) begin
        int j;
        int t;
        j = $urandom_range(i);
        t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      for (int i = 0; i < count; i++) begin
        wpath_done((first + order[i]) % JOBS);
        stream_done((first + order[count-1-i]) % JOBS);
      end
      for (int i = 0; i < count; i++) expect_completion(first + i, ST_OK, 16'h0, d[i].cookie);
      consume_completions(count);
    end
    wait_idle();
    if (max_desc_outstanding < 2) fail("descriptor fetches never overlapped");
  endtask

  // Every malformed rule, its boundary, and descriptor read errors
  task automatic test_malformed();
    desc_t d[$];
    desc_t base;
    logic [1:0] errs[$];
    setup_rings(4, 4);
    base = good_desc(9);
    base.m = 16;
    base.k = 4;
    base.h_stride = 24'(4 * 4 * 16);
    for (int rule = 0; rule < 40; rule++) begin
      desc_t x;
      x = base;
      case (rule)
        0: x.alg = 2'd3;
        1: x.m = 12;
        2: x.m = 0;
        3: x.m = 72;
        4: x.k = 0;
        5: x.k = 17;
        6: begin
          x.m = 8;
          x.k = 9;
        end
        7: x.nb = 0;
        8: x.nb = 17;
        9: x.nt = 0;
        10: x.nt = 15;
        11: x.nsym = 0;
        12: x.nsym = 15;
        13: x.nsc = 0;
        14: begin
          x.nb  = 1;
          x.nsc = 208;
        end
        15: begin
          x.nb  = 16;
          x.nsc = 16 * 207 + 1;
        end
        16: x.h_base[4] = 1'b1;
        17: x.h_stride[3] = 1'b1;
        18: x.h_stride = 24'(4 * 4 * 16 - 32);
        19: x.rec_base[6] = 1'b1;
        20: x.rec_base[0] = 1'b1;
        // Boundaries that are legal
        21: begin
          x.nb  = 1;
          x.nsc = 207;
        end
        22: begin
          x.nb  = 16;
          x.nsc = 16 * 207;
        end
        23: begin
          x.m = 64;
          x.k = 16;
          x.h_stride = 24'(4096);
        end
        24: begin
          x.m = 8;
          x.k = 8;
          x.h_stride = 24'(256);
        end
        25: x.nt = 14;
        26: x.nsym = 14;
        27: x.nb = 16;
        28: begin
          x.nsc = 4095;
          x.nb  = 16;
        end
        29: begin
          x.nsc = 4095;
          x.nb  = 1;
        end
        30: x.alg = 2'd2;
        31: x.k = 16;
        32: x.m = 127;
        33: x.k = 31;
        34: x.nb = 31;
        35: x.h_stride = 24'hFF_FFE0;
        default: ;
      endcase
      d.push_back(x);
      errs.push_back(2'b00);
    end
    // Read errors on either beat, also of a malformed descriptor
    begin
      desc_t x;
      x = base;
      d[36] = x;
      errs[36] = 2'b01;
      d[37] = x;
      errs[37] = 2'b10;
      x.alg = 2'd3;
      d[38] = x;
      errs[38] = 2'b11;
    end
    for (int i = 0; i < d.size(); i++) begin
      int index;
      index = desc_tail;
      place(d[i], errs[i]);
      doorbell();
      wait_decoded(index);
      if (errs[i] != 0) begin
        if (job_state[index%JOBS] != JOB_SKIP)
          fail($sformatf("case %0d: read error not skipped", i));
        expect_completion(index, ST_DESC_ERR, 16'h0, d[i].cookie);
      end else if (malformed(d[i])) begin
        if (job_state[index%JOBS] != JOB_SKIP)
          fail($sformatf("case %0d: malformed not skipped", i));
        expect_completion(index, ST_MALFORMED, 16'h0, d[i].cookie);
      end else begin
        if (job_state[index%JOBS] != JOB_READY) fail($sformatf("case %0d: legal not ready", i));
        if (int'(job_cfg[index%JOBS].nfb) != ceil_div(d[i].nsc, d[i].nb)) begin
          fail($sformatf("case %0d: nfb %0d", i, job_cfg[index%JOBS].nfb));
        end
        wpath_done(index % JOBS);
        stream_done(index % JOBS);
        expect_completion(index, ST_OK, 16'h0, d[i].cookie);
      end
      consume_completions(1);
    end
    wait_idle();
  endtask

  // A ring of two completions that software does not consume
  task automatic test_ring_full();
    desc_t d[6];
    logic [31:0] head;
    setup_rings(4, 1);
    for (int i = 0; i < 6; i++) begin
      d[i] = good_desc(i + 20);
      place(d[i]);
    end
    doorbell();
    for (int i = 0; i < 6; i++) wait_decoded(i);
    for (int i = 0; i < 6; i++) begin
      wpath_done(i);
      stream_done(i);
    end
    repeat (200) @(posedge clk);
    read_reg(REG_CPL_HEAD, head);
    check(head, 2, "CPL_HEAD with a full ring");
    if (cpl_log.size() != 2)
      fail($sformatf("%0d completions written into a ring of 2", cpl_log.size()));
    expect_reg(REG_STATUS, 4);
    for (int i = 0; i < 6; i++) begin
      expect_completion(i, ST_OK, 16'h0, d[i].cookie);
      consume_completions(1);
    end
    wait_idle();
    expect_reg(REG_CPL_HEAD, 6);
  endtask

  // Abort, short stream and the abort races
  task automatic test_abort();
    desc_t d[4];
    setup_rings(4, 4);
    for (int i = 0; i < 4; i++) begin
      d[i] = good_desc(i + 30);
      place(d[i]);
    end
    doorbell();
    for (int i = 0; i < 4; i++) wait_decoded(i);

    // Job 1 aborted, a job number that is not in the queue ignored
    write_reg(REG_ABORT, 32'h8000_0001);
    write_reg(REG_ABORT, 32'h8000_0021);
    write_reg(REG_ABORT, 32'h0000_0002);
    @(posedge clk);
    if (job_cancel != 32'h2 || job_drop != 0) fail($sformatf("cancel %h after abort", job_cancel));

    // Job 2 ends its stream short: cancel without a status change
    stream_short_valid <= 1'b1;
    stream_short_job   <= 5'd2;
    @(posedge clk);
    stream_short_valid <= 1'b0;
    @(posedge clk);
    if (job_cancel != 32'h6) fail("short stream did not cancel");

    // Job 3 finishes its work, then an abort comes too late and is ignored
    wpath_done(3);
    stream_done(3);
    write_reg(REG_ABORT, 32'h8000_0003);

    for (int i = 0; i < 3; i++) begin
      wpath_done(i);
      stream_done(i);
    end
    expect_completion(0, ST_OK, 16'h0, d[0].cookie);
    expect_completion(1, ST_ABORTED, 16'h0, d[1].cookie);
    expect_completion(2, ST_OK, 16'h0, d[2].cookie);
    expect_completion(3, ST_OK, 16'h0, d[3].cookie);
    consume_completions(4);
    wait_idle();
    if (job_cancel != 0) fail("cancel left set on a freed entry");
  endtask

  // Watchdog: the oldest job times out, a queued job and a job that waits for ring space do not
  task automatic test_watchdog();
    desc_t d[4];
    int start;
    setup_rings(4, 0);
    write_reg(REG_WDOG_LIMIT, 100);
    for (int i = 0; i < 2; i++) begin
      d[i] = good_desc(i + 50);
      place(d[i]);
    end
    doorbell();
    wait_decoded(0, 1000);
    start = cycle;
    // Events of the queued job and matrix beats that are not progress do not hold the count
    while (!job_cancel[0] && cycle - start < 1000) begin
      unique case ((cycle - start) % 8)
        1: activity(4, 0);
        3: activity(5, 0);
        5: activity((cycle - start) / 8 % 4, 1);
        default: @(posedge clk);
      endcase
    end
    if (!job_cancel[0] || !job_drop[0]) fail("oldest job did not time out");
    if (cycle - start < 95 || cycle - start > 105) begin
      fail($sformatf("timeout after %0d cycles", cycle - start));
    end
    wait_decoded(1);
    repeat (300) @(posedge clk);
    if (job_cancel[1] || job_drop[1]) fail("queued job timed out");
    wpath_done(0);
    stream_done(0);
    expect_completion(0, ST_TIMEOUT, 16'h0, d[0].cookie);

    // Job 1 is now the oldest and keeps moving, by each kind of activity in turn
    for (int i = 0; i < 12; i++) begin
      repeat (90) @(posedge clk);
      activity(i % 4, 1);
    end
    if (job_cancel[1]) fail("job with progress timed out");
    wpath_done(1);
    stream_done(1);
    repeat (20) @(posedge clk);

    // Ring of one entry still holds job 0: job 1 waits for room well past the limit
    repeat (400) @(posedge clk);
    if (job_cancel[1]) fail("job waiting for ring space timed out");
    if (cpl_log.size() != 0) fail("completion written into a full ring");
    consume_completions(1);
    expect_completion(1, ST_OK, 16'h0, d[1].cookie);
    consume_completions(1);
    wait_idle();
    write_reg(REG_WDOG_LIMIT, 0);
  endtask

  // Interrupts: coalescing by count and by timer, ERROR, TB_READY and the W1C race
  task automatic test_irq();
    desc_t d;
    desc_t bad;
    desc_t last;
    logic [31:0] status;
    int start;
    int first;
    setup_rings(4, 4);
    write_reg(REG_IRQ_ENABLE, 32'h1);
    write_reg(REG_IRQ_COAL_COUNT, 3);
    for (int i = 0; i < 3; i++) begin
      d = good_desc(i + 60);
      place(d);
    end
    doorbell();
    for (int i = 0; i < 3; i++) wait_decoded(i);
    for (int i = 0; i < 2; i++) begin
      wpath_done(i);
      stream_done(i);
    end
    repeat (50) @(posedge clk);
    if (irq) fail("interrupt before the coalescing count");
    wpath_done(2);
    stream_done(2);
    repeat (50) @(posedge clk);
    if (!irq) fail("no interrupt at the coalescing count");
    write_reg(REG_IRQ_STATUS, 32'h1);
    @(posedge clk);
    if (irq) fail("interrupt stays after W1C");
    for (int i = 0; i < 3; i++) void'(cpl_log.pop_front());
    consume_completions(3);

    // Timer
    write_reg(REG_IRQ_COAL_COUNT, 100);
    write_reg(REG_IRQ_COAL_TIMER, 80);
    d = good_desc(70);
    first = desc_tail;
    place(d);
    doorbell();
    wait_decoded(first);
    wpath_done(first % JOBS);
    stream_done(first % JOBS);
    while (cpl_log.size() == 0) @(posedge clk);
    repeat (20) @(posedge clk);
    start = cycle;
    while (!irq && cycle - start < 500) @(posedge clk);
    if (cycle - start < 55 || cycle - start > 85) begin
      fail($sformatf("timer interrupt %0d cycles after the completion was seen", cycle - start + 20
           ));
    end
    write_reg(REG_IRQ_STATUS, 32'h1);
    void'(cpl_log.pop_front());
    consume_completions(1);

    // ERROR for a flagged completion, a malformed one and a failed completion write
    write_reg(REG_IRQ_COAL_COUNT, 1);
    write_reg(REG_IRQ_COAL_TIMER, 0);
    write_reg(REG_IRQ_ENABLE, 32'h2);
    first = desc_tail;
    d = good_desc(71);
    place(d);
    doorbell();
    wait_decoded(first);
    stat(4, first % JOBS, stat_flags_t'(16'h0010));
    stat(1, first % JOBS, stat_flags_t'(16'h0004));
    wpath_done(first % JOBS);
    stream_done(first % JOBS);
    expect_completion(first, ST_OK, 16'h0014, d.cookie);
    repeat (20) @(posedge clk);
    if (!irq) fail("no ERROR for H_ERR");
    write_reg(REG_IRQ_STATUS, 32'h2);
    bad = good_desc(73);
    bad.alg = 2'd3;
    place(bad);
    doorbell();
    expect_completion(first + 1, ST_MALFORMED, 16'h0, bad.cookie);
    repeat (20) @(posedge clk);
    if (!irq) fail("no ERROR for MALFORMED");
    write_reg(REG_IRQ_STATUS, 32'h2);
    repeat (2) @(posedge clk);
    if (irq) fail("ERROR not cleared");
    last = good_desc(72);
    place(last);
    doorbell();
    wait_decoded(first + 2);
    cpl_inject_err = 1'b1;
    wpath_done((first + 2) % JOBS);
    stream_done((first + 2) % JOBS);
    expect_completion(first + 2, ST_OK, 16'h0, last.cookie);
    repeat (20) @(posedge clk);
    cpl_inject_err = 1'b0;
    read_reg(REG_IRQ_STATUS, status);
    if (!status[IRQ_ERROR]) fail("no ERROR for a completion write error");
    expect_reg(REG_CPL_HEAD, 32'(desc_tail));
    write_reg(REG_IRQ_STATUS, 32'h7);
    consume_completions(3);

    // TB_READY on every bank turning full, and the W1C race: the new event wins
    write_reg(REG_IRQ_ENABLE, 32'h4);
    tb_full(3, 0);
    if (!irq) begin
      @(posedge clk);
      if (!irq) fail("no TB_READY");
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= REG_IRQ_STATUS;
    pwdata <= 32'h4;
    pstrb <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    tb_full_valid <= 1'b1;
    tb_full_job <= 5'd3;
    tb_full_t <= 4'd1;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    tb_full_valid <= 1'b0;
    @(posedge clk);
    read_reg(REG_IRQ_STATUS, status);
    if (!status[IRQ_TB_READY]) fail("W1C in the cycle of a new event cleared it");
    write_reg(REG_IRQ_STATUS, 32'h4);
    read_reg(REG_IRQ_STATUS, status);
    if (status[IRQ_TB_READY]) fail("W1C did not clear TB_READY");
    write_reg(REG_IRQ_ENABLE, 0);
    wait_idle();
  endtask

  // Counters, the read race and the clear race
  task automatic test_counters();
    logic [31:0] data;
    logic err;
    for (int i = 0; i < 3; i++) begin
      cnt_clip <= 1'b1;
      cnt_sat <= 16'h0021;
      cnt_dl_sat <= 6'd7;
      @(posedge clk);
      cnt_clip <= 1'b0;
      cnt_sat <= '0;
      cnt_dl_sat <= '0;
      @(posedge clk);
    end
    cnt_drop  <= 1'b1;
    cnt_retry <= 1'b1;
    cnt_fail  <= 1'b1;
    @(posedge clk);
    cnt_drop  <= 1'b0;
    cnt_retry <= 1'b0;
    cnt_fail  <= 1'b0;
    @(posedge clk);
    expect_reg(REG_CLIP_COUNT, 3);
    expect_reg(REG_SAT_COUNT0, 3);
    expect_reg(REG_SAT_COUNT0 + 12'd20, 3);
    expect_reg(REG_SAT_COUNT0 + 12'd4, 0);
    expect_reg(REG_DL_SAT_COUNT, 21);
    expect_reg(REG_DROP_COUNT, 1);
    expect_reg(REG_RETRY_COUNT, 1);
    expect_reg(REG_FAIL_COUNT, 1);

    // A read in the setup cycle of an increment returns the old value
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= REG_CLIP_COUNT;
    pstrb <= 4'h0;
    cnt_clip <= 1'b1;
    @(posedge clk);
    penable  <= 1'b1;
    cnt_clip <= 1'b0;
    @(posedge clk);
    data = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
    check(data, 3, "counter read in the cycle of its increment");
    expect_reg(REG_CLIP_COUNT, 4);

    // A clear in the cycle of an increment wins
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= REG_COUNTER_CLEAR;
    pwdata <= 0;
    pstrb <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    cnt_clip <= 1'b1;
    cnt_dl_sat <= 6'd5;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    cnt_clip <= 1'b0;
    cnt_dl_sat <= '0;
    @(posedge clk);
    for (int c = 0; c < COUNTERS; c++) expect_reg(REG_SAT_COUNT0 + 12'(4 * c), 0);
    apb(1'b0, REG_COUNTER_CLEAR, '0, 4'h0, data, err);
    if (err || data != 0) fail("COUNTER_CLEAR read");
  endtask

  initial begin
    int seed;
    logic [31:0] data;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "regs_jobq";
    void'($urandom(seed));

    // An access that starts in the first cycle after reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= REG_ID;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    data = prdata;
    if (!pready || pslverr) fail("first access after reset did not complete");
    check(data, ID_VALUE, "ID read in the first cycle after reset");
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);

    test_registers();
    do_reset();
    test_fetch();
    do_reset();
    test_malformed();
    do_reset();
    test_ring_full();
    do_reset();
    test_abort();
    do_reset();
    test_watchdog();
    do_reset();
    test_irq();
    test_counters();

    if (probes_freeing == 0 || probes_freed == 0 || retires == 0) begin
      fail($sformatf(
           "read port probes: %0d in the freeing cycle, %0d after, %0d retire pulses",
           probes_freeing,
           probes_freed,
           retires
           ));
    end
    $display("read port probes: %0d in the freeing cycle, %0d after, %0d retire pulses",
             probes_freeing, probes_freed, retires);
    if (errors == 0) $display("TEST PASSED %s", name);
    $finish;
  end

  // PREADY is low from the second cycle of reset, as it leaves a flop
  logic rst_n_q = 1'b1;
  always @(posedge clk) begin
    if (!rst_n && !rst_n_q && pready) fail("PREADY high in reset");
    rst_n_q <= rst_n;
  end

endmodule
