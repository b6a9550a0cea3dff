// AXI4 master shared by descriptor, H, record and completion traffic
//
// The read side serves descriptor and H reads, the write side record and completion writes.
// Every read uses ARID 0 and every write AWID 0, so both sides route returns in order from a tag
// FIFO. The burst attributes are fixed: INCR of 32-byte beats, cacheable bufferable, all strobes.
module lm_dma
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awlock,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic [           3:0] o_axi_awqos,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arlock,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic [           3:0] o_axi_arqos,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // Descriptor reads
    input  logic                  i_dreq_valid,
    output logic                  o_dreq_ready,
    input  logic [AXI_ADDR_W-1:0] i_dreq_addr,
    input  logic [     JOB_W-1:0] i_dreq_job,
    output logic                  o_dbeat_valid,
    output logic [     JOB_W-1:0] o_dbeat_job,
    output logic                  o_dbeat_index,
    output logic [AXI_DATA_W-1:0] o_dbeat_data,
    output logic                  o_dbeat_err,

    // H reads
    input  logic                  i_hreq_valid,
    output logic                  o_hreq_ready,
    input  logic [AXI_ADDR_W-1:0] i_hreq_addr,
    input  logic [           7:0] i_hreq_beats,
    input  logic [   HSLOT_W-1:0] i_hreq_slot,
    input  logic [     JOB_W-1:0] i_hreq_job,
    output logic                  o_hbeat_valid,
    input  logic                  i_hbeat_ready,
    output logic [   HSLOT_W-1:0] o_hbeat_slot,
    output logic [   HBEAT_W-1:0] o_hbeat_index,
    output logic [AXI_DATA_W-1:0] o_hbeat_data,
    output logic                  o_hbeat_err,
    output logic                  o_hbeat_last,

    // Record writes
    input  logic                                   i_rwr_valid,
    output logic                                   o_rwr_ready,
    input  logic [                 AXI_ADDR_W-1:0] i_rwr_addr,
    input  logic [                      JOB_W-1:0] i_rwr_job,
    input  logic [BEATS_PER_RECORD*AXI_DATA_W-1:0] i_rwr_data,
    output logic                                   o_rwr_done_valid,
    output logic [                      JOB_W-1:0] o_rwr_done_job,
    output logic                                   o_rwr_done_err,

    // Completion writes
    input  logic                  i_cwr_valid,
    output logic                  o_cwr_ready,
    input  logic [AXI_ADDR_W-1:0] i_cwr_addr,
    input  logic [AXI_DATA_W-1:0] i_cwr_data,
    output logic                  o_cwr_done_valid,
    output logic                  o_cwr_done_err
);

  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  // Fixed burst attributes
  assign o_axi_arid = '0;
  assign o_axi_arsize = AXI_SIZE_32B;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE_BUFFERABLE;
  assign o_axi_arprot = '0;
  assign o_axi_arqos = '0;
  assign o_axi_awid = '0;
  assign o_axi_awsize = AXI_SIZE_32B;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE_BUFFERABLE;
  assign o_axi_awprot = '0;
  assign o_axi_awqos = '0;
  assign o_axi_wstrb = '1;

  lm_dma_read u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_dreq_valid (i_dreq_valid),
      .o_dreq_ready (o_dreq_ready),
      .i_dreq_addr  (i_dreq_addr),
      .i_dreq_job   (i_dreq_job),
      .o_dbeat_valid(o_dbeat_valid),
      .o_dbeat_job  (o_dbeat_job),
      .o_dbeat_index(o_dbeat_index),
      .o_dbeat_data (o_dbeat_data),
      .o_dbeat_err  (o_dbeat_err),
      .i_hreq_valid (i_hreq_valid),
      .o_hreq_ready (o_hreq_ready),
      .i_hreq_addr  (i_hreq_addr),
      .i_hreq_beats (i_hreq_beats),
      .i_hreq_slot  (i_hreq_slot),
      .i_hreq_job   (i_hreq_job),
      .o_hbeat_valid(o_hbeat_valid),
      .i_hbeat_ready(i_hbeat_ready),
      .o_hbeat_slot (o_hbeat_slot),
      .o_hbeat_index(o_hbeat_index),
      .o_hbeat_data (o_hbeat_data),
      .o_hbeat_err  (o_hbeat_err),
      .o_hbeat_last (o_hbeat_last)
  );

  lm_dma_write u_write (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (o_axi_bready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp),
      .i_rwr_valid     (i_rwr_valid),
      .o_rwr_ready     (o_rwr_ready),
      .i_rwr_addr      (i_rwr_addr),
      .i_rwr_job       (i_rwr_job),
      .i_rwr_data      (i_rwr_data),
      .o_rwr_done_valid(o_rwr_done_valid),
      .o_rwr_done_job  (o_rwr_done_job),
      .o_rwr_done_err  (o_rwr_done_err),
      .i_cwr_valid     (i_cwr_valid),
      .o_cwr_ready     (o_cwr_ready),
      .i_cwr_addr      (i_cwr_addr),
      .i_cwr_data      (i_cwr_data),
      .o_cwr_done_valid(o_cwr_done_valid),
      .o_cwr_done_err  (o_cwr_done_err)
  );

  // Assertions
`ifndef SYNTHESIS
  a_no_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |->
      !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid && !o_axi_rready && !o_axi_bready);
`endif

endmodule
