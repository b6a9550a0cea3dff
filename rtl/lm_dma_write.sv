// AXI4 write side of the DMA
//
// One write at a time is staged: the address goes to the AW register and the data, four beats of
// a record or one of a completion, to a buffer that shifts out a beat per W handshake, so W
// follows AW order. Completions take priority. A FIFO of the writes in flight routes every B
// response back to the requester.
module lm_dma_write
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 write address, data and response
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,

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

  localparam int BUFFER_W = BEATS_PER_RECORD * AXI_DATA_W;
  localparam int BEAT_W = $clog2(BEATS_PER_RECORD);
  localparam int ROUTE_COUNT_W = $clog2(OUTSTANDING_MAX + 1);

  typedef struct packed {
    logic             completion;
    logic [JOB_W-1:0] job;
  } route_t;

  // Acceptance
  // The readies leave flops and are granted a cycle ahead to one requester at a time, from the
  // state the write side will be in. Completions keep priority: with no request pending the grant
  // goes to them, so a record waits one extra cycle.
  logic   aw_valid_r;
  logic   aw_valid_nxt;
  logic   w_busy_r;
  logic   w_busy_nxt;
  logic   route_room_nxt;
  logic   idle_nxt;
  logic   cwr_ready_r;
  logic   rwr_ready_r;
  logic   take_cwr;
  logic   take_rwr;
  logic   take;
  route_t route_in;

  assign take_cwr = i_cwr_valid && cwr_ready_r;
  assign take_rwr = i_rwr_valid && rwr_ready_r;
  assign take = take_cwr || take_rwr;
  assign idle_nxt = !aw_valid_nxt && !w_busy_nxt && route_room_nxt;
  assign route_in = '{completion: take_cwr, job: take_cwr ? '0 : i_rwr_job};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cwr_ready_r <= 1'b0;
      rwr_ready_r <= 1'b0;
    end else begin
      cwr_ready_r <= idle_nxt && (i_cwr_valid && !take_cwr || !(i_rwr_valid && !take_rwr));
      rwr_ready_r <= idle_nxt && !(i_cwr_valid && !take_cwr) && i_rwr_valid && !take_rwr;
    end
  end

  assign o_cwr_ready = cwr_ready_r;
  assign o_rwr_ready = rwr_ready_r;

  // Address
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [ AXI_LEN_W-1:0] aw_len_r;

  always_comb begin
    aw_valid_nxt = aw_valid_r;
    if (take) begin
      aw_valid_nxt = 1'b1;
    end else if (i_axi_awready) begin
      aw_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else begin
      aw_valid_r <= aw_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_cwr) begin
      aw_addr_r <= i_cwr_addr;
      aw_len_r  <= '0;
    end else if (take_rwr) begin
      aw_addr_r <= i_rwr_addr;
      aw_len_r  <= AXI_LEN_W'(BEATS_PER_RECORD - 1);
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awaddr  = aw_addr_r;
  assign o_axi_awlen   = aw_len_r;

  // Data, byte 0 of a record in the low byte of the first beat
  logic [BUFFER_W-1:0] buffer_r;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] last_beat_r;
  logic wlast_r;
  logic w_fire;

  assign w_fire = w_busy_r && i_axi_wready;

  always_comb begin
    w_busy_nxt = w_busy_r;
    if (take) begin
      w_busy_nxt = 1'b1;
    end else if (w_fire && wlast_r) begin
      w_busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_busy_r <= 1'b0;
    end else begin
      w_busy_r <= w_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_cwr) begin
      buffer_r <= BUFFER_W'(i_cwr_data);
      beat_r <= '0;
      last_beat_r <= '0;
      wlast_r <= 1'b1;
    end else if (take_rwr) begin
      buffer_r <= i_rwr_data;
      beat_r <= '0;
      last_beat_r <= BEAT_W'(BEATS_PER_RECORD - 1);
      wlast_r <= 1'b0;
    end else if (w_fire) begin
      buffer_r <= buffer_r >> AXI_DATA_W;
      beat_r   <= beat_r + 1'b1;
      wlast_r  <= beat_r + 1'b1 == last_beat_r;
    end
  end

  assign o_axi_wvalid = w_busy_r;
  assign o_axi_wdata  = buffer_r[AXI_DATA_W-1:0];
  assign o_axi_wlast  = wlast_r;

  // Responses
  route_t route_head;
  logic route_valid;
  logic route_room;
  logic b_fire;
  logic bready_r;
  logic [ROUTE_COUNT_W-1:0] route_count;
  logic [ROUTE_COUNT_W-1:0] route_count_nxt;

  lm_fifo #(
      .WIDTH($bits(route_t)),
      .DEPTH(OUTSTANDING_MAX)
  ) u_routes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take),
      .o_ready(route_room),
      .i_data (route_in),
      .o_valid(route_valid),
      .i_ready(b_fire),
      .o_data (route_head),
      .o_count(route_count)
  );

  // BREADY leaves a flop, high while a write will be in flight
  assign b_fire = i_axi_bvalid && bready_r;
  assign route_count_nxt = route_count + ROUTE_COUNT_W'(take) - ROUTE_COUNT_W'(b_fire);
  assign route_room_nxt = route_count_nxt != ROUTE_COUNT_W'(OUTSTANDING_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
    end else begin
      bready_r <= route_count_nxt != '0;
    end
  end

  assign o_axi_bready = bready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rwr_done_valid <= 1'b0;
      o_cwr_done_valid <= 1'b0;
    end else begin
      o_rwr_done_valid <= b_fire && !route_head.completion;
      o_cwr_done_valid <= b_fire && route_head.completion;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_fire) begin
      o_rwr_done_job <= route_head.job;
      o_rwr_done_err <= i_axi_bresp != 2'b00;
      o_cwr_done_err <= i_axi_bresp != 2'b00;
    end
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^i_axi_bid;

  // Assertions
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));

  a_aw_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> o_axi_awlen < AXI_LEN_W'(BURST_MAX));

  a_aw_within_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> 13'(o_axi_awaddr[11:0]) + 13'({o_axi_awlen[3:0], 5'b0}) + 13'd32 <= 13'd4096);

  a_record_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_rwr |-> i_rwr_addr[6:0] == '0);

  a_completion_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_cwr |-> i_cwr_addr[4:0] == '0);

  a_response_has_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> route_valid);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      route_count <= ROUTE_COUNT_W'(OUTSTANDING_MAX));

  a_take_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> !aw_valid_r && !w_busy_r && route_room);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cwr_ready_r && rwr_ready_r));

  a_bready_with_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_bready == route_valid);

  a_bid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> i_axi_bid == '0);
`endif

endmodule
