// Replay of a port trace of the C++ testbench on the lm_top netlist
`timescale 1ns / 1ps
module tb_lm_top_gate;

  localparam realtime CLK_HALF = 1.389ns;
  localparam int MAX_REPORTS = 20;

  // Inputs
  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic awready;
  logic wready;
  logic bvalid;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [3:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic sant_tvalid;
  logic [1023:0] sant_tdata;
  logic sant_tlast;
  logic [15:0] sant_tuser;
  logic slyr_tvalid;
  logic [511:0] slyr_tdata;
  logic slyr_tlast;
  logic [15:0] slyr_tuser;
  logic mant_tready;
  logic mlyr_tready;

  // Outputs of the netlist
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic awvalid;
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic bready;
  logic arvalid;
  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic rready;
  logic sant_tready;
  logic slyr_tready;
  logic mant_tvalid;
  logic [1023:0] mant_tdata;
  logic mant_tlast;
  logic [15:0] mant_tuser;
  logic mlyr_tvalid;
  logic [511:0] mlyr_tdata;
  logic mlyr_tlast;
  logic [15:0] mlyr_tuser;
  logic irq;

  // Outputs of the trace
  logic [31:0] x_prdata;
  logic x_pready;
  logic x_pslverr;
  logic x_awvalid;
  logic [3:0] x_awid;
  logic [39:0] x_awaddr;
  logic [7:0] x_awlen;
  logic [2:0] x_awsize;
  logic [1:0] x_awburst;
  logic x_awlock;
  logic [3:0] x_awcache;
  logic [2:0] x_awprot;
  logic [3:0] x_awqos;
  logic x_wvalid;
  logic [255:0] x_wdata;
  logic [31:0] x_wstrb;
  logic x_wlast;
  logic x_bready;
  logic x_arvalid;
  logic [3:0] x_arid;
  logic [39:0] x_araddr;
  logic [7:0] x_arlen;
  logic [2:0] x_arsize;
  logic [1:0] x_arburst;
  logic x_arlock;
  logic [3:0] x_arcache;
  logic [2:0] x_arprot;
  logic [3:0] x_arqos;
  logic x_rready;
  logic x_sant_tready;
  logic x_slyr_tready;
  logic x_mant_tvalid;
  logic [1023:0] x_mant_tdata;
  logic x_mant_tlast;
  logic [15:0] x_mant_tuser;
  logic x_mlyr_tvalid;
  logic [511:0] x_mlyr_tdata;
  logic x_mlyr_tlast;
  logic [15:0] x_mlyr_tuser;
  logic x_irq;

  lm_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock (awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awqos  (awqos),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock (arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arqos  (arqos),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_sant_tvalid(sant_tvalid),
      .o_sant_tready(sant_tready),
      .i_sant_tdata (sant_tdata),
      .i_sant_tlast (sant_tlast),
      .i_sant_tuser (sant_tuser),
      .i_slyr_tvalid(slyr_tvalid),
      .o_slyr_tready(slyr_tready),
      .i_slyr_tdata (slyr_tdata),
      .i_slyr_tlast (slyr_tlast),
      .i_slyr_tuser (slyr_tuser),
      .o_mant_tvalid(mant_tvalid),
      .i_mant_tready(mant_tready),
      .o_mant_tdata (mant_tdata),
      .o_mant_tlast (mant_tlast),
      .o_mant_tuser (mant_tuser),
      .o_mlyr_tvalid(mlyr_tvalid),
      .i_mlyr_tready(mlyr_tready),
      .o_mlyr_tdata (mlyr_tdata),
      .o_mlyr_tlast (mlyr_tlast),
      .o_mlyr_tuser (mlyr_tuser),
      .o_irq        (irq)
  );

  // Checks
  int cycle;
  int mismatches;

  task automatic check(input string name, input logic [1023:0] got, input logic [1023:0] want,
                       input int bits);
    if (got !== want) begin
      mismatches++;
      if (mismatches <= MAX_REPORTS) begin
        $display("cycle %0d: %s is %0h, expected %0h (%0d bits)", cycle, name, got, want, bits);
      end
    end
  endtask

  // Outputs with an X after the first reset edge, compared or not
  int unknown[string];

  task automatic tally(input string name, input logic [1023:0] value);
    if ($isunknown(value)) begin
      if (unknown.exists(name)) unknown[name]++;
      else unknown[name] = 1;
    end
  endtask

  task automatic tally_outputs();
    tally("o_prdata", prdata);
    tally("o_pready", pready);
    tally("o_pslverr", pslverr);
    tally("o_axi_awvalid", awvalid);
    tally("o_axi_awid", awid);
    tally("o_axi_awaddr", awaddr);
    tally("o_axi_awlen", awlen);
    tally("o_axi_awsize", awsize);
    tally("o_axi_awburst", awburst);
    tally("o_axi_awlock", awlock);
    tally("o_axi_awcache", awcache);
    tally("o_axi_awprot", awprot);
    tally("o_axi_awqos", awqos);
    tally("o_axi_wvalid", wvalid);
    tally("o_axi_wdata", wdata);
    tally("o_axi_wstrb", wstrb);
    tally("o_axi_wlast", wlast);
    tally("o_axi_bready", bready);
    tally("o_axi_arvalid", arvalid);
    tally("o_axi_arid", arid);
    tally("o_axi_araddr", araddr);
    tally("o_axi_arlen", arlen);
    tally("o_axi_arsize", arsize);
    tally("o_axi_arburst", arburst);
    tally("o_axi_arlock", arlock);
    tally("o_axi_arcache", arcache);
    tally("o_axi_arprot", arprot);
    tally("o_axi_arqos", arqos);
    tally("o_axi_rready", rready);
    tally("o_sant_tready", sant_tready);
    tally("o_slyr_tready", slyr_tready);
    tally("o_mant_tvalid", mant_tvalid);
    tally("o_mant_tdata", mant_tdata);
    tally("o_mant_tlast", mant_tlast);
    tally("o_mant_tuser", mant_tuser);
    tally("o_mlyr_tvalid", mlyr_tvalid);
    tally("o_mlyr_tdata", mlyr_tdata);
    tally("o_mlyr_tlast", mlyr_tlast);
    tally("o_mlyr_tuser", mlyr_tuser);
    tally("o_irq", irq);
  endtask

  // Replay
  string name;
  string path;
  int trace;
  int fields;
  bit armed;
  int apb_reads;
  int aw_beats;
  int w_beats;
  int ar_beats;
  int antenna_beats;
  int layer_beats;

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "gate_top";
    if (!$value$plusargs("trace=%s", path)) $fatal(1, "no +trace=FILE");
    trace = $fopen(path, "r");
    if (trace == 0) $fatal(1, "cannot read %s", path);

    clk = 1'b0;
    cycle = 0;
    mismatches = 0;
    armed = 1'b0;
    apb_reads = 0;
    aw_beats = 0;
    w_beats = 0;
    ar_beats = 0;
    antenna_beats = 0;
    layer_beats = 0;

    while (!$feof(
        trace
    )) begin
      fields = $fscanf(
          trace,
          "i %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h o %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst_n,
          psel,
          penable,
          pwrite,
          paddr,
          pwdata,
          pstrb,
          pprot,
          awready,
          wready,
          bvalid,
          bid,
          bresp,
          arready,
          rvalid,
          rid,
          rdata,
          rresp,
          rlast,
          sant_tvalid,
          sant_tdata,
          sant_tlast,
          sant_tuser,
          slyr_tvalid,
          slyr_tdata,
          slyr_tlast,
          slyr_tuser,
          mant_tready,
          mlyr_tready,
          x_prdata,
          x_pready,
          x_pslverr,
          x_awvalid,
          x_awid,
          x_awaddr,
          x_awlen,
          x_awsize,
          x_awburst,
          x_awlock,
          x_awcache,
          x_awprot,
          x_awqos,
          x_wvalid,
          x_wdata,
          x_wstrb,
          x_wlast,
          x_bready,
          x_arvalid,
          x_arid,
          x_araddr,
          x_arlen,
          x_arsize,
          x_arburst,
          x_arlock,
          x_arcache,
          x_arprot,
          x_arqos,
          x_rready,
          x_sant_tready,
          x_slyr_tready,
          x_mant_tvalid,
          x_mant_tdata,
          x_mant_tlast,
          x_mant_tuser,
          x_mlyr_tvalid,
          x_mlyr_tdata,
          x_mlyr_tlast,
          x_mlyr_tuser,
          x_irq
      );
      if (fields <= 0) break;
      if (fields != 69)
        $fatal(1, "%s: line %0d holds %0d fields, expected 69", path, cycle + 1, fields);

      // Outputs settle with the inputs of this cycle, just before the rising edge
      #(CLK_HALF);
      if (armed) tally_outputs();

      // We compare handshakes and the interrupt in every cycle from the first reset edge on, and
      // payloads only where the trace asserts their valid. An X where a bit is compared fails.
      if (armed) begin
        check("o_pready", pready, x_pready, 1);
        check("o_axi_awvalid", awvalid, x_awvalid, 1);
        check("o_axi_wvalid", wvalid, x_wvalid, 1);
        check("o_axi_bready", bready, x_bready, 1);
        check("o_axi_arvalid", arvalid, x_arvalid, 1);
        check("o_axi_rready", rready, x_rready, 1);
        check("o_sant_tready", sant_tready, x_sant_tready, 1);
        check("o_slyr_tready", slyr_tready, x_slyr_tready, 1);
        check("o_mant_tvalid", mant_tvalid, x_mant_tvalid, 1);
        check("o_mlyr_tvalid", mlyr_tvalid, x_mlyr_tvalid, 1);
        check("o_irq", irq, x_irq, 1);

        if (psel && penable && x_pready) begin
          check("o_pslverr", pslverr, x_pslverr, 1);
          if (!pwrite) begin
            check("o_prdata", prdata, x_prdata, 32);
            apb_reads++;
          end
        end

        if (x_awvalid) begin
          check("o_axi_awid", awid, x_awid, 4);
          check("o_axi_awaddr", awaddr, x_awaddr, 40);
          check("o_axi_awlen", awlen, x_awlen, 8);
          check("o_axi_awsize", awsize, x_awsize, 3);
          check("o_axi_awburst", awburst, x_awburst, 2);
          check("o_axi_awlock", awlock, x_awlock, 1);
          check("o_axi_awcache", awcache, x_awcache, 4);
          check("o_axi_awprot", awprot, x_awprot, 3);
          check("o_axi_awqos", awqos, x_awqos, 4);
          if (awready) aw_beats++;
        end

        if (x_wvalid) begin
          check("o_axi_wdata", wdata, x_wdata, 256);
          check("o_axi_wstrb", wstrb, x_wstrb, 32);
          check("o_axi_wlast", wlast, x_wlast, 1);
          if (wready) w_beats++;
        end

        if (x_arvalid) begin
          check("o_axi_arid", arid, x_arid, 4);
          check("o_axi_araddr", araddr, x_araddr, 40);
          check("o_axi_arlen", arlen, x_arlen, 8);
          check("o_axi_arsize", arsize, x_arsize, 3);
          check("o_axi_arburst", arburst, x_arburst, 2);
          check("o_axi_arlock", arlock, x_arlock, 1);
          check("o_axi_arcache", arcache, x_arcache, 4);
          check("o_axi_arprot", arprot, x_arprot, 3);
          check("o_axi_arqos", arqos, x_arqos, 4);
          if (arready) ar_beats++;
        end

        if (x_mant_tvalid) begin
          check("o_mant_tdata", mant_tdata, x_mant_tdata, 1024);
          check("o_mant_tlast", mant_tlast, x_mant_tlast, 1);
          check("o_mant_tuser", mant_tuser, x_mant_tuser, 16);
          if (mant_tready) antenna_beats++;
        end

        if (x_mlyr_tvalid) begin
          check("o_mlyr_tdata", mlyr_tdata, x_mlyr_tdata, 512);
          check("o_mlyr_tlast", mlyr_tlast, x_mlyr_tlast, 1);
          check("o_mlyr_tuser", mlyr_tuser, x_mlyr_tuser, 16);
          if (mlyr_tready) layer_beats++;
        end
      end

      // Rising edge
      clk = 1'b1;
      if (!rst_n) armed = 1'b1;
      cycle++;
      if (cycle % 500 == 0) $display("[%0d] %0d mismatches so far", cycle, mismatches);
      #(CLK_HALF);
      clk = 1'b0;
    end
    $fclose(trace);

    $display(
        "%s: %0d cycles, %0d APB reads, AXI %0d AW %0d W %0d AR, %0d antenna and %0d layer beats",
        name, cycle, apb_reads, aw_beats, w_beats, ar_beats, antenna_beats, layer_beats);
    foreach (unknown[port]) begin
      $display("%s: X on %s in %0d cycles", name, port, unknown[port]);
    end
    if (cycle == 0) $error("%s: the trace %s is empty", name, path);
    else if (!armed) $error("%s: reset was never asserted in the trace", name);
    else if (mismatches != 0) $error("%s: %0d mismatches", name, mismatches);
    else $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
