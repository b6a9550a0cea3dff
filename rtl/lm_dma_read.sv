// AXI4 read side of the DMA
//
// Descriptor requests go out as one two-beat burst each and take priority over H requests, which
// are cut into bursts of at most 16 beats that never cross a 4 KiB boundary, one burst per cycle.
// Every burst pushes a tag, and because all reads share one ID the data returns in burst order, so
// the tag at the head of the FIFO routes each beat. Up to 32 bursts are outstanding, which keeps
// several blocks of H in flight behind the memory latency.
module lm_dma_read
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 read address and data
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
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
    output logic                  o_hbeat_last
);

  localparam int BEAT_BYTES_LOG = 5;
  localparam int PAGE_BEATS = 4096 >> BEAT_BYTES_LOG;
  localparam int PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int BURST_W = $clog2(BURST_MAX);
  localparam int COUNT_W = 8;
  localparam int TAG_COUNT_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int R_W = AXI_DATA_W + 3;

  typedef struct packed {
    logic               desc;
    logic [JOB_W-1:0]   job;
    logic [HSLOT_W-1:0] slot;
    logic [HBEAT_W-1:0] first_index;
    logic [BURST_W-1:0] last_beat;
    logic               block_last;
  } tag_t;

  // H request, cut into bursts
  logic h_active_r;
  logic [AXI_ADDR_W-1:0] h_addr_r;
  logic [COUNT_W-1:0] h_left_r;
  logic [HBEAT_W-1:0] h_index_r;
  logic [HSLOT_W-1:0] h_slot_r;
  logic [COUNT_W-1:0] to_page_end;
  logic [COUNT_W-1:0] burst_beats;
  logic h_last_burst;

  assign to_page_end = COUNT_W'(PAGE_BEATS) - COUNT_W'(h_addr_r[BEAT_BYTES_LOG+:PAGE_BEAT_W]);

  always_comb begin
    burst_beats = COUNT_W'(BURST_MAX);
    if (h_left_r < burst_beats) burst_beats = h_left_r;
    if (to_page_end < burst_beats) burst_beats = to_page_end;
  end

  assign h_last_burst = burst_beats == h_left_r;

  // Address stage and tags
  // The request readies leave flops, so each one is set a cycle ahead from the state that the
  // address register and the tag FIFO will have then.
  logic ar_valid_r;
  logic ar_valid_nxt;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [AXI_LEN_W-1:0] ar_len_r;
  logic ar_free;
  logic tag_room;
  logic tag_room_nxt;
  logic take_desc;
  logic take_h;
  logic take_hreq;
  logic h_active_nxt;
  logic dreq_ready_r;
  logic hreq_ready_r;
  tag_t tag_in;
  tag_t tag_head;
  logic tag_valid;
  logic tag_pop;
  logic [TAG_COUNT_W-1:0] tag_count;
  logic [TAG_COUNT_W-1:0] tag_count_nxt;

  assign ar_free = !ar_valid_r || i_axi_arready;
  assign take_desc = i_dreq_valid && dreq_ready_r;
  assign take_h = !i_dreq_valid && h_active_r && ar_free && tag_room;
  assign take_hreq = i_hreq_valid && hreq_ready_r;

  always_comb begin
    tag_in = '0;
    if (take_desc) begin
      tag_in.desc = 1'b1;
      tag_in.job = i_dreq_job;
      tag_in.last_beat = BURST_W'(BEATS_PER_DESC - 1);
    end else begin
      tag_in.slot = h_slot_r;
      tag_in.first_index = h_index_r;
      tag_in.last_beat = BURST_W'(burst_beats - 1'b1);
      tag_in.block_last = h_last_burst;
    end
  end

  always_comb begin
    h_active_nxt = h_active_r;
    if (take_hreq) begin
      h_active_nxt = 1'b1;
    end else if (take_h && h_last_burst) begin
      h_active_nxt = 1'b0;
    end
  end

  always_comb begin
    ar_valid_nxt = ar_valid_r;
    if (take_desc || take_h) begin
      ar_valid_nxt = 1'b1;
    end else if (i_axi_arready) begin
      ar_valid_nxt = 1'b0;
    end
  end

  assign tag_count_nxt = tag_count + TAG_COUNT_W'(take_desc || take_h) - TAG_COUNT_W'(tag_pop);
  assign tag_room_nxt  = tag_count_nxt != TAG_COUNT_W'(OUTSTANDING_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_active_r   <= 1'b0;
      ar_valid_r   <= 1'b0;
      dreq_ready_r <= 1'b0;
      hreq_ready_r <= 1'b0;
    end else begin
      h_active_r   <= h_active_nxt;
      ar_valid_r   <= ar_valid_nxt;
      dreq_ready_r <= !ar_valid_nxt && tag_room_nxt;
      hreq_ready_r <= !h_active_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_hreq) begin
      h_addr_r  <= i_hreq_addr;
      h_left_r  <= i_hreq_beats;
      h_index_r <= '0;
      h_slot_r  <= i_hreq_slot;
    end else if (take_h) begin
      h_addr_r  <= h_addr_r + AXI_ADDR_W'({burst_beats, 5'b0});
      h_left_r  <= h_left_r - burst_beats;
      h_index_r <= h_index_r + HBEAT_W'(burst_beats);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_desc) begin
      ar_addr_r <= i_dreq_addr;
      ar_len_r  <= AXI_LEN_W'(BEATS_PER_DESC - 1);
    end else if (take_h) begin
      ar_addr_r <= h_addr_r;
      ar_len_r  <= AXI_LEN_W'(burst_beats - 1'b1);
    end
  end

  assign o_dreq_ready  = dreq_ready_r;
  assign o_hreq_ready  = hreq_ready_r;
  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_araddr  = ar_addr_r;
  assign o_axi_arlen   = ar_len_r;

  lm_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(OUTSTANDING_MAX)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take_desc || take_h),
      .o_ready(tag_room),
      .i_data (tag_in),
      .o_valid(tag_valid),
      .i_ready(tag_pop),
      .o_data (tag_head),
      .o_count(tag_count)
  );

  // Read data buffer of two entries. RREADY leaves a flop and promises room for the next cycle,
  // which two entries give at full rate.
  logic rready_r;
  logic r_push;
  logic [1:0] r_count_r;
  logic [1:0] r_count_nxt;
  logic r_write_r;
  logic r_read_r;
  logic [R_W-1:0] r_entry_r[2];
  logic r_valid;
  logic r_pop;
  logic [R_W-1:0] r_data;
  logic [AXI_DATA_W-1:0] r_beat;
  logic [1:0] r_resp;
  logic r_last;
  logic [BURST_W-1:0] beat_r;
  logic last_in_burst;

  assign r_push = i_axi_rvalid && rready_r;
  assign r_count_nxt = r_count_r + 2'(r_push) - 2'(r_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_count_r <= '0;
      r_write_r <= 1'b0;
      r_read_r  <= 1'b0;
    end else begin
      rready_r  <= r_count_nxt != 2'd2;
      r_count_r <= r_count_nxt;
      if (r_push) r_write_r <= !r_write_r;
      if (r_pop) r_read_r <= !r_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_push) begin
      r_entry_r[r_write_r] <= {i_axi_rdata, i_axi_rresp, i_axi_rlast};
    end
  end

  assign o_axi_rready = rready_r;
  assign r_valid = r_count_r != '0;
  assign r_data = r_entry_r[r_read_r];
  assign {r_beat, r_resp, r_last} = r_data;
  assign last_in_burst = beat_r == tag_head.last_beat;

  // Routing by the head tag; descriptor beats never wait
  logic hbeat_ready;
  logic hbeat_take;

  assign hbeat_take = r_valid && tag_valid && !tag_head.desc;
  assign r_pop = r_valid && tag_valid && (tag_head.desc || hbeat_ready);
  assign tag_pop = r_pop && last_in_burst;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (r_pop) begin
      beat_r <= last_in_burst ? '0 : beat_r + 1'b1;
    end
  end

  // Descriptor beats, registered
  logic dbeat_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbeat_valid_r <= 1'b0;
    end else begin
      dbeat_valid_r <= r_pop && tag_head.desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_pop && tag_head.desc) begin
      o_dbeat_job   <= tag_head.job;
      o_dbeat_index <= beat_r[0];
      o_dbeat_data  <= r_beat;
      o_dbeat_err   <= r_resp != 2'b00;
    end
  end

  assign o_dbeat_valid = dbeat_valid_r;

  // H beats, through a register slice
  typedef struct packed {
    logic [HSLOT_W-1:0]    slot;
    logic [HBEAT_W-1:0]    index;
    logic [AXI_DATA_W-1:0] data;
    logic                  err;
    logic                  last;
  } hbeat_t;

  hbeat_t hbeat_in;
  hbeat_t hbeat_out;

  assign hbeat_in = '{
          slot: tag_head.slot,
          index: tag_head.first_index + HBEAT_W'(beat_r),
          data: r_beat,
          err: r_resp != 2'b00,
          last: tag_head.block_last && last_in_burst
      };

  lm_skid #(
      .WIDTH($bits(hbeat_t))
  ) u_hbeat_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hbeat_take),
      .o_ready(hbeat_ready),
      .i_data (hbeat_in),
      .o_valid(o_hbeat_valid),
      .i_ready(i_hbeat_ready),
      .o_data (hbeat_out)
  );

  assign o_hbeat_slot  = hbeat_out.slot;
  assign o_hbeat_index = hbeat_out.index;
  assign o_hbeat_data  = hbeat_out.data;
  assign o_hbeat_err   = hbeat_out.err;
  assign o_hbeat_last  = hbeat_out.last;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{i_hreq_job, i_axi_rid, r_last};

  // Assertions
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));

  a_ar_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> o_axi_arlen < AXI_LEN_W'(BURST_MAX));

  a_ar_within_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> 13'(o_axi_araddr[11:0]) + 13'({o_axi_arlen[BURST_W-1:0], 5'b0}) + 13'd32
      <= 13'd4096);

  a_ar_beat_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> o_axi_araddr[BEAT_BYTES_LOG-1:0] == '0);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_count <= TAG_COUNT_W'(OUTSTANDING_MAX));

  a_beat_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid |-> tag_valid);

  a_read_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_push |-> r_count_r != 2'd2);

  a_desc_take_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_desc |-> ar_free && tag_room);

  a_rlast_matches_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid && tag_valid |-> r_last == last_in_burst);

  a_hreq_beats_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hreq_valid |-> i_hreq_beats != '0 && i_hreq_beats <= COUNT_W'(HBEATS_MAX));

  a_rid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> i_axi_rid == '0);
`endif

endmodule
