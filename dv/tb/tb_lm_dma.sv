// lm_dma against an AXI memory model with random latency, back-pressure and injected errors

module tb_lm_dma;
  import lm_pkg::*;

  localparam int CYCLE_LIMIT = 400000;
  localparam int RECORD_W = BEATS_PER_RECORD * AXI_DATA_W;
  localparam logic [AXI_ADDR_W-1:0] H_REGION = 40'h12_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] DESC_REGION = 40'h03_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] REC_REGION = 40'h05_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] CPL_REGION = 40'h07_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  logic awvalid, awready, awlock, wvalid, wready, wlast, bvalid, bready;
  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [AXI_LEN_W-1:0] awlen, arlen;
  logic [2:0] awsize, awprot, arsize, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, awqos, arcache, arqos;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic arvalid, arready, arlock, rvalid, rready, rlast;

  logic dreq_valid, dreq_ready;
  logic [AXI_ADDR_W-1:0] dreq_addr;
  logic [JOB_W-1:0] dreq_job;
  logic dbeat_valid, dbeat_index, dbeat_err;
  logic [JOB_W-1:0] dbeat_job;
  logic [AXI_DATA_W-1:0] dbeat_data;

  logic hreq_valid, hreq_ready;
  logic [AXI_ADDR_W-1:0] hreq_addr;
  logic [7:0] hreq_beats;
  logic [HSLOT_W-1:0] hreq_slot;
  logic [JOB_W-1:0] hreq_job;
  logic hbeat_valid, hbeat_ready, hbeat_err, hbeat_last;
  logic [HSLOT_W-1:0] hbeat_slot;
  logic [HBEAT_W-1:0] hbeat_index;
  logic [AXI_DATA_W-1:0] hbeat_data;

  logic rwr_valid, rwr_ready, rwr_done_valid, rwr_done_err;
  logic [AXI_ADDR_W-1:0] rwr_addr;
  logic [JOB_W-1:0] rwr_job, rwr_done_job;
  logic [RECORD_W-1:0] rwr_data;
  logic cwr_valid, cwr_ready, cwr_done_valid, cwr_done_err;
  logic [AXI_ADDR_W-1:0] cwr_addr;
  logic [AXI_DATA_W-1:0] cwr_data;

  lm_dma u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awlock    (awlock),
      .o_axi_awcache   (awcache),
      .o_axi_awprot    (awprot),
      .o_axi_awqos     (awqos),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (wready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_axi_bid       (bid),
      .i_axi_bresp     (bresp),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (araddr),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (arsize),
      .o_axi_arburst   (arburst),
      .o_axi_arlock    (arlock),
      .o_axi_arcache   (arcache),
      .o_axi_arprot    (arprot),
      .o_axi_arqos     (arqos),
      .i_axi_rvalid    (rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       (rid),
      .i_axi_rdata     (rdata),
      .i_axi_rresp     (rresp),
      .i_axi_rlast     (rlast),
      .i_dreq_valid    (dreq_valid),
      .o_dreq_ready    (dreq_ready),
      .i_dreq_addr     (dreq_addr),
      .i_dreq_job      (dreq_job),
      .o_dbeat_valid   (dbeat_valid),
      .o_dbeat_job     (dbeat_job),
      .o_dbeat_index   (dbeat_index),
      .o_dbeat_data    (dbeat_data),
      .o_dbeat_err     (dbeat_err),
      .i_hreq_valid    (hreq_valid),
      .o_hreq_ready    (hreq_ready),
      .i_hreq_addr     (hreq_addr),
      .i_hreq_beats    (hreq_beats),
      .i_hreq_slot     (hreq_slot),
      .i_hreq_job      (hreq_job),
      .o_hbeat_valid   (hbeat_valid),
      .i_hbeat_ready   (hbeat_ready),
      .o_hbeat_slot    (hbeat_slot),
      .o_hbeat_index   (hbeat_index),
      .o_hbeat_data    (hbeat_data),
      .o_hbeat_err     (hbeat_err),
      .o_hbeat_last    (hbeat_last),
      .i_rwr_valid     (rwr_valid),
      .o_rwr_ready     (rwr_ready),
      .i_rwr_addr      (rwr_addr),
      .i_rwr_job       (rwr_job),
      .i_rwr_data      (rwr_data),
      .o_rwr_done_valid(rwr_done_valid),
      .o_rwr_done_job  (rwr_done_job),
      .o_rwr_done_err  (rwr_done_err),
      .i_cwr_valid     (cwr_valid),
      .o_cwr_ready     (cwr_ready),
      .i_cwr_addr      (cwr_addr),
      .i_cwr_data      (cwr_data),
      .o_cwr_done_valid(cwr_done_valid),
      .o_cwr_done_err  (cwr_done_err)
  );

  // Test knobs, changed per phase
  int cycle = 0;
  int errors = 0;
  int latency_min = 1;
  int latency_max = 40;
  int ready_percent = 70;
  int rvalid_percent = 80;
  int hready_percent = 80;
  bit inject_errors = 1'b0;
  bit run_desc = 1'b0;
  bit run_h = 1'b0;
  bit run_writes = 1'b0;
  int max_outstanding = 0;
  string name = "dma";

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= 5) $fatal(1, "too many mismatches");
  endtask

  function automatic logic [AXI_DATA_W-1:0] pattern(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] data;
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      data[32*w+:32] = addr[31:0] ^ (32'h9E37_79B9 * (w + 1)) ^ {24'h0, addr[39:32]};
    end
    return data;
  endfunction

  // Beats and writes whose address hashes to this pattern get SLVERR while errors are on
  function automatic bit error_at(input logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] h;
    h = addr[36:5] * 32'h2545_F491;
    return inject_errors && h[31:27] == 5'd3;
  endfunction

  // Memory: read side
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    int due;
  } burst_t;

  burst_t read_bursts[$];
  int read_beat = 0;
  int outstanding = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      read_bursts.delete();
      read_beat   = 0;
      outstanding = 0;
    end else begin
      // Address
      if (arvalid && arready) begin
        burst_t b;
        if (arlen > 8'd15) fail($sformatf("read burst of %0d beats", arlen + 1));
        if (int'(araddr[11:0]) + 32 * (int'(arlen) + 1) > 4096) begin
          fail($sformatf("read burst at %h of %0d beats crosses 4 KiB", araddr, arlen + 1));
        end
        if (araddr[4:0] != 0) fail("unaligned read");
        if (arsize != 3'd5 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 0 ||
            arlock != 0 || arqos != 0 || arid != 0) begin
          fail("read burst attributes");
        end
        b.addr  = araddr;
        b.beats = int'(arlen) + 1;
        b.due   = cycle + $urandom_range(latency_max, latency_min);
        read_bursts.push_back(b);
        outstanding++;
      end

      // Data
      if (rvalid && rready) begin
        read_beat++;
        if (read_beat == read_bursts[0].beats) begin
          void'(read_bursts.pop_front());
          read_beat = 0;
          outstanding--;
        end
      end
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > OUTSTANDING_MAX)
        fail($sformatf("%0d read bursts outstanding", outstanding));

      if (!(rvalid && !rready)) begin
        rvalid <= 1'b0;
        if (read_bursts.size() != 0 && read_bursts[0].due <= cycle && $urandom_range(
                99
            ) < rvalid_percent) begin
          logic [AXI_ADDR_W-1:0] a;
          a = read_bursts[0].addr + AXI_ADDR_W'(32 * read_beat);
          rvalid <= 1'b1;
          rdata <= pattern(a);
          rresp <= error_at(a) ? 2'b10 : 2'b00;
          rlast <= read_beat == read_bursts[0].beats - 1;
          rid <= '0;
        end
      end
      arready <= $urandom_range(99) < ready_percent;
    end
  end

  // Memory: write side, which takes data ahead of its address as AXI allows
  logic [AXI_DATA_W-1:0] write_mem[logic [AXI_ADDR_W-1:0]];
  burst_t write_bursts[$];
  logic [AXI_DATA_W-1:0] write_data_q[$];
  logic write_last_q[$];
  int write_beat = 0;
  int responses_due[$];
  logic [1:0] responses[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      write_bursts.delete();
      write_data_q.delete();
      write_last_q.delete();
      responses.delete();
      responses_due.delete();
      write_beat = 0;
    end else begin
      if (awvalid && awready) begin
        burst_t b;
        if (awlen > 8'd15) fail("write burst too long");
        if (int'(awaddr[11:0]) + 32 * (int'(awlen) + 1) > 4096) fail("write crosses 4 KiB");
        if (awsize != 3'd5 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 0 ||
            awlock != 0 || awqos != 0 || awid != 0) begin
          fail("write burst attributes");
        end
        b.addr  = awaddr;
        b.beats = int'(awlen) + 1;
        b.due   = 0;
        write_bursts.push_back(b);
      end
      if (wvalid && wready) begin
        if (wstrb != '1) fail("write strobes not all set");
        write_data_q.push_back(wdata);
        write_last_q.push_back(wlast);
      end
      while (write_bursts.size() != 0 && write_data_q.size() != 0) begin
        logic [AXI_ADDR_W-1:0] a;
        logic last;
        a = write_bursts[0].addr + AXI_ADDR_W'(32 * write_beat);
        write_mem[a] = write_data_q.pop_front();
        last = write_last_q.pop_front();
        write_beat++;
        if (last != (write_beat == write_bursts[0].beats)) fail("wlast misplaced");
        if (write_beat == write_bursts[0].beats) begin
          responses.push_back(error_at(write_bursts[0].addr) ? 2'b10 : 2'b00);
          responses_due.push_back(cycle + $urandom_range(latency_max, latency_min));
          void'(write_bursts.pop_front());
          write_beat = 0;
        end
      end
      if (bvalid && bready) begin
        void'(responses.pop_front());
        void'(responses_due.pop_front());
      end
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (responses.size() != 0 && responses_due[0] <= cycle) begin
          bvalid <= 1'b1;
          bresp <= responses[0];
          bid <= '0;
        end
      end
      awready <= $urandom_range(99) < ready_percent;
      wready  <= $urandom_range(99) < ready_percent;
    end
  end

  // Descriptor requester and checker
  typedef struct {
    logic [JOB_W-1:0] job;
    logic index;
    logic [AXI_DATA_W-1:0] data;
    logic err;
  } dbeat_t;

  dbeat_t desc_expected[$];
  int desc_beats_seen = 0;
  int desc_errors_seen = 0;
  logic [JOB_W-1:0] desc_job_next = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dreq_valid <= 1'b0;
    end else begin
      if (dreq_valid && dreq_ready) begin
        for (int b = 0; b < BEATS_PER_DESC; b++) begin
          dbeat_t e;
          e.job   = dreq_job;
          e.index = b[0];
          e.data  = pattern(dreq_addr + AXI_ADDR_W'(32 * b));
          e.err   = error_at(dreq_addr + AXI_ADDR_W'(32 * b));
          desc_expected.push_back(e);
        end
      end
      if (dbeat_valid) begin
        dbeat_t e;
        desc_beats_seen++;
        if (dbeat_err) desc_errors_seen++;
        if (desc_expected.size() == 0) begin
          fail("unexpected descriptor beat");
        end else begin
          e = desc_expected.pop_front();
          if (dbeat_job != e.job || dbeat_index != e.index || dbeat_data != e.data ||
              dbeat_err != e.err) begin
            fail($sformatf(
                 "descriptor beat: job %0d index %0d err %0b, expected %0d %0d %0b",
                 dbeat_job,
                 dbeat_index,
                 dbeat_err,
                 e.job,
                 e.index,
                 e.err
                 ));
          end
        end
      end
      if (!(dreq_valid && !dreq_ready)) begin
        dreq_valid <= 1'b0;
        if (run_desc && $urandom_range(99) < 10) begin
          dreq_valid <= 1'b1;
          dreq_addr <= DESC_REGION + AXI_ADDR_W'({$urandom_range(4095), 6'b0});
          dreq_job <= desc_job_next;
          desc_job_next <= desc_job_next + 1'b1;
        end
      end
    end
  end

  // H requester and checker
  typedef struct {
    logic [HSLOT_W-1:0] slot;
    logic [HBEAT_W-1:0] index;
    logic [AXI_DATA_W-1:0] data;
    logic err;
    logic last;
  } hbeat_t;

  hbeat_t h_expected[$];
  int h_beats_seen = 0;
  int h_errors_seen = 0;
  int h_requests = 0;
  logic [HSLOT_W-1:0] h_slot_next = '0;
  int h_mode = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      hreq_valid  <= 1'b0;
      hbeat_ready <= 1'b0;
    end else begin
      if (hreq_valid && hreq_ready) begin
        h_requests++;
        for (int b = 0; b < int'(hreq_beats); b++) begin
          hbeat_t e;
          e.slot  = hreq_slot;
          e.index = HBEAT_W'(b);
          e.data  = pattern(hreq_addr + AXI_ADDR_W'(32 * b));
          e.err   = error_at(hreq_addr + AXI_ADDR_W'(32 * b));
          e.last  = b == int'(hreq_beats) - 1;
          h_expected.push_back(e);
        end
      end
      if (hbeat_valid && hbeat_ready) begin
        hbeat_t e;
        h_beats_seen++;
        if (hbeat_err) h_errors_seen++;
        if (h_expected.size() == 0) begin
          fail("unexpected H beat");
        end else begin
          e = h_expected.pop_front();
          if (hbeat_slot != e.slot || hbeat_index != e.index || hbeat_data != e.data ||
              hbeat_err != e.err || hbeat_last != e.last) begin
            fail($sformatf(
                 {
                   "H beat: slot %0d index %0d err %0b last %0b, ", "expected %0d %0d %0b %0b"
                 },
                 hbeat_slot,
                 hbeat_index,
                 hbeat_err,
                 hbeat_last,
                 e.slot,
                 e.index,
                 e.err,
                 e.last
                 ));
          end
        end
      end
      if (!(hreq_valid && !hreq_ready)) begin
        hreq_valid <= 1'b0;
        if (run_h) begin
          logic [AXI_ADDR_W-1:0] a;
          int beats;
          // Mode 0 random blocks, mode 1 full 4 KiB blocks on page boundaries, mode 2 blocks
          // that start a few beats before a page end
          case (h_mode)
            1: begin
              a = H_REGION + AXI_ADDR_W'({$urandom_range(1023), 12'h000});
              beats = HBEATS_MAX;
            end
            2: begin
              a = H_REGION + AXI_ADDR_W'({$urandom_range(1023), 12'h000}) -
                  AXI_ADDR_W'(32 * $urandom_range(17, 1));
              beats = $urandom_range(HBEATS_MAX, 1);
            end
            default: begin
              a = H_REGION + AXI_ADDR_W'({$urandom_range(1 << 20), 5'b0});
              beats = $urandom_range(3) == 0 ? HBEATS_MAX : $urandom_range(HBEATS_MAX, 1);
            end
          endcase
          hreq_valid <= 1'b1;
          hreq_addr <= a;
          hreq_beats <= 8'(beats);
          hreq_slot <= h_slot_next;
          hreq_job <= JOB_W'($urandom_range(31));
          h_slot_next <= h_slot_next + 1'b1;
        end
      end
      hbeat_ready <= $urandom_range(99) < hready_percent;
    end
  end

  // Record and completion writers and the response checker
  typedef struct {
    logic completion;
    logic [JOB_W-1:0] job;
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    logic [RECORD_W-1:0] data;
  } write_t;

  write_t writes_expected[$];
  int records_done = 0;
  int completions_done = 0;
  int write_errors_seen = 0;

  task automatic check_response(input logic completion, input logic [JOB_W-1:0] job,
                                input logic err);
    write_t w;
    if (writes_expected.size() == 0) begin
      fail("unexpected write response");
      return;
    end
    w = writes_expected.pop_front();
    if (w.completion != completion || (!completion && w.job != job) || err != error_at(
            w.addr
        )) begin
      fail($sformatf(
           "write response: completion %0b job %0d err %0b, expected %0b %0d %0b",
           completion,
           job,
           err,
           w.completion,
           w.job,
           error_at(
               w.addr
           )
           ));
    end
    for (int b = 0; b < w.beats; b++) begin
      if (!write_mem.exists(
              w.addr + AXI_ADDR_W'(32 * b)
          ) || write_mem[w.addr+AXI_ADDR_W'(32*b)] != w.data[AXI_DATA_W*b+:AXI_DATA_W]) begin
        fail($sformatf("memory at %h after write", w.addr + AXI_ADDR_W'(32 * b)));
      end
    end
    if (err) write_errors_seen++;
  endtask

  // A new write never reuses the address of one still in flight, whose check would then read the
  // newer data
  function automatic logic [AXI_ADDR_W-1:0] free_write_addr(input bit completion);
    logic [AXI_ADDR_W-1:0] addr;
    bit busy;
    do begin
      if (completion) addr = CPL_REGION + AXI_ADDR_W'({$urandom_range(1 << 16), 5'b0});
      else addr = REC_REGION + AXI_ADDR_W'({$urandom_range(1 << 16), 7'b0});
      busy = 1'b0;
      foreach (writes_expected[i]) busy |= writes_expected[i].addr == addr;
    end while (busy);
    return addr;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rwr_valid <= 1'b0;
      cwr_valid <= 1'b0;
    end else begin
      if (rwr_valid && rwr_ready && cwr_valid && cwr_ready) fail("two writes taken at once");
      if (cwr_valid && cwr_ready) begin
        write_t w;
        w.completion = 1'b1;
        w.job = '0;
        w.addr = cwr_addr;
        w.beats = 1;
        w.data = RECORD_W'(cwr_data);
        writes_expected.push_back(w);
      end else if (rwr_valid && rwr_ready) begin
        write_t w;
        w.completion = 1'b0;
        w.job = rwr_job;
        w.addr = rwr_addr;
        w.beats = BEATS_PER_RECORD;
        w.data = rwr_data;
        writes_expected.push_back(w);
      end
      if (rwr_done_valid) begin
        records_done++;
        check_response(1'b0, rwr_done_job, rwr_done_err);
      end
      if (cwr_done_valid) begin
        completions_done++;
        check_response(1'b1, '0, cwr_done_err);
      end
      if (!(rwr_valid && !rwr_ready)) begin
        rwr_valid <= 1'b0;
        if (run_writes && $urandom_range(99) < 30) begin
          rwr_valid <= 1'b1;
          rwr_addr  <= free_write_addr(1'b0);
          rwr_job   <= JOB_W'($urandom_range(31));
          for (int w = 0; w < RECORD_W / 32; w++) rwr_data[32*w+:32] <= $urandom;
        end
      end
      if (!(cwr_valid && !cwr_ready)) begin
        cwr_valid <= 1'b0;
        if (run_writes && $urandom_range(99) < 10) begin
          cwr_valid <= 1'b1;
          cwr_addr  <= free_write_addr(1'b1);
          for (int w = 0; w < AXI_DATA_W / 32; w++) cwr_data[32*w+:32] <= $urandom;
        end
      end
    end
  end

  // Reset behaviour: every valid and ready leaves a flop, so they are low from the second cycle
  // of reset
  logic rst_n_q = 1'b1;
  always @(posedge clk) begin
    if (!rst_n && !rst_n_q) begin
      if (arvalid || awvalid || wvalid || rready || bready || dreq_ready || hreq_ready ||
          rwr_ready || cwr_ready || hbeat_valid || dbeat_valid) begin
        fail("a valid or ready is high in reset");
      end
    end
    rst_n_q <= rst_n;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle limit reached");
  end

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (desc_expected.size() == 0 && h_expected.size() == 0 && writes_expected.size() == 0 &&
          !dreq_valid && !hreq_valid && !rwr_valid && !cwr_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic stop_traffic();
    run_desc = 1'b0;
    run_h = 1'b0;
    run_writes = 1'b0;
    wait_idle();
  endtask

  initial begin
    int seed;
    int start_cycle;
    int beats_before;
    int throughput_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "dma";
    void'($urandom(seed));

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Mixed traffic with random latency and back-pressure, no errors
    run_desc = 1'b1;
    run_h = 1'b1;
    run_writes = 1'b1;
    h_mode = 0;
    repeat (30000) @(posedge clk);
    h_mode = 2;
    repeat (20000) @(posedge clk);
    stop_traffic();
    if (h_errors_seen != 0 || desc_errors_seen != 0 || write_errors_seen != 0) begin
      fail("error responses without injection");
    end

    // Injected SLVERR on chosen beats and writes
    inject_errors = 1'b1;
    run_desc = 1'b1;
    run_h = 1'b1;
    run_writes = 1'b1;
    h_mode = 0;
    repeat (30000) @(posedge clk);
    stop_traffic();
    inject_errors = 1'b0;
    if (h_errors_seen == 0 || desc_errors_seen == 0 || write_errors_seen == 0) begin
      fail($sformatf(
           "errors not exercised: H %0d, descriptor %0d, write %0d",
           h_errors_seen,
           desc_errors_seen,
           write_errors_seen
           ));
    end

    // Outstanding limit: long latency and a slow H consumer
    max_outstanding = 0;
    latency_min = 200;
    latency_max = 400;
    hready_percent = 20;
    run_h = 1'b1;
    h_mode = 1;
    repeat (20000) @(posedge clk);
    stop_traffic();
    if (max_outstanding != OUTSTANDING_MAX) begin
      fail($sformatf(
           "at most %0d bursts were outstanding, expected %0d", max_outstanding, OUTSTANDING_MAX));
    end

    // Throughput: 4 KiB blocks back to back behind a 60-cycle memory
    latency_min = 60;
    latency_max = 60;
    ready_percent = 100;
    rvalid_percent = 100;
    hready_percent = 100;
    run_h = 1'b1;
    h_mode = 1;
    repeat (500) @(posedge clk);
    beats_before = h_beats_seen;
    start_cycle  = cycle;
    repeat (4096) @(posedge clk);
    throughput_cycles = cycle - start_cycle;
    if ((h_beats_seen - beats_before) * 100 < throughput_cycles * 98) begin
      fail($sformatf("%0d H beats in %0d cycles", h_beats_seen - beats_before, throughput_cycles));
    end

    // Reset in the middle of traffic, then a clean run
    latency_min = 1;
    latency_max = 20;
    ready_percent = 70;
    rvalid_percent = 80;
    hready_percent = 80;
    run_desc = 1'b1;
    run_writes = 1'b1;
    h_mode = 0;
    repeat (1000) @(posedge clk);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    desc_expected.delete();
    h_expected.delete();
    writes_expected.delete();
    rst_n = 1'b1;
    repeat (5000) @(posedge clk);
    stop_traffic();

    $display("descriptor beats %0d, H requests %0d, H beats %0d, records %0d, completions %0d",
             desc_beats_seen, h_requests, h_beats_seen, records_done, completions_done);
    $display("errors seen: H %0d, descriptor %0d, writes %0d; most bursts outstanding %0d",
             h_errors_seen, desc_errors_seen, write_errors_seen, max_outstanding);
    if (desc_beats_seen == 0 || h_beats_seen == 0 || records_done == 0 || completions_done == 0)
    begin
      fail("some traffic never ran");
    end
    if (errors == 0) $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
