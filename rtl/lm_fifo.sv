// Show-ahead FIFO with valid/ready on both sides
//
// The head entry is presented on o_data while o_valid is high, and a push and a pop can both
// happen in every cycle. With USE_RAM = 0 the entries are flops. With USE_RAM = 1 they are kept in
// lm_ram_1r1w, and a two-entry prefetch buffer in front of the output hides the read latency, so the
// output stays show-ahead at full rate. The capacity is DEPTH entries in both cases, because the
// prefetch buffer and the read in flight count against it. o_ready does not look at i_ready, so
// a full FIFO takes no push even in a cycle with a pop. Streaming without a stall therefore needs
// DEPTH of at least 2 with flops and 4 with the RAM.
module lm_fifo #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 4,
    parameter  bit USE_RAM     = 1'b0,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [      WIDTH-1:0] o_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_WIDTH-1:0] LAST = POINTER_WIDTH'(DEPTH - 1);

  logic push;
  logic pop;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic [POINTER_WIDTH-1:0] write_pointer_r;
  logic [POINTER_WIDTH-1:0] write_pointer_nxt;

  // Handshakes
  assign o_ready = count_r != COUNT_WIDTH'(DEPTH);
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_count = count_r;

  // Occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  assign write_pointer_nxt = write_pointer_r == LAST ? '0 : write_pointer_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      write_pointer_r <= '0;
    end else begin
      count_r <= count_nxt;
      if (push) begin
        write_pointer_r <= write_pointer_nxt;
      end
    end
  end

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] entries_r[DEPTH];
    logic [POINTER_WIDTH-1:0] read_pointer_r;

    always_ff @(posedge i_clk) begin
      if (push) begin
        entries_r[write_pointer_r] <= i_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_pointer_r <= '0;
      end else if (pop) begin
        read_pointer_r <= read_pointer_r == LAST ? '0 : read_pointer_r + 1'b1;
      end
    end

    assign o_valid = count_r != '0;
    assign o_data  = entries_r[read_pointer_r];

  end else begin : g_ram

    logic [POINTER_WIDTH-1:0] read_pointer_r;
    logic [COUNT_WIDTH-1:0] stored_r;
    logic read;
    logic read_pending_r;
    logic [WIDTH-1:0] read_data;
    logic [1:0] buffered_r;
    logic [1:0] buffered_after_pop;
    logic [WIDTH-1:0] head_r;
    logic [WIDTH-1:0] second_r;

    // Storage
    lm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_wen  (push),
        .i_waddr(write_pointer_r),
        .i_wdata(i_data),
        .i_ren  (read),
        .i_raddr(read_pointer_r),
        .o_rdata(read_data)
    );

    // Prefetch
    // A read is issued only when its data will find a free buffer entry in the next cycle, counting
    // the read already in flight and this cycle's pop.
    assign buffered_after_pop = buffered_r + 2'(read_pending_r) - 2'(pop);
    assign read = stored_r != '0 && buffered_after_pop < 2'd2;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stored_r <= '0;
        read_pointer_r <= '0;
        read_pending_r <= 1'b0;
      end else begin
        stored_r <= stored_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(read);
        read_pending_r <= read;
        if (read) begin
          read_pointer_r <= read_pointer_r == LAST ? '0 : read_pointer_r + 1'b1;
        end
      end
    end

    // Output buffer
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        buffered_r <= '0;
      end else begin
        buffered_r <= buffered_after_pop;
      end
    end

    // A read is only in flight while at most one entry is buffered, so arriving data goes to the
    // head, or behind it when the head stays.
    always_ff @(posedge i_clk) begin
      if (read_pending_r && (buffered_r == 2'd0 || pop)) begin
        head_r <= read_data;
      end else if (pop) begin
        head_r <= second_r;
      end
      if (read_pending_r && buffered_r == 2'd1 && !pop) begin
        second_r <= read_data;
      end
    end

    assign o_valid = buffered_r != '0;
    assign o_data  = head_r;

`ifndef SYNTHESIS
    a_buffer_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) buffered_r <= 2'd2);

    a_room_for_read_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> buffered_r <= 2'd1);

    a_occupancy_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == stored_r + COUNT_WIDTH'(read_pending_r) + COUNT_WIDTH'(buffered_r));
`endif

  end

  // Assertions
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < COUNT_WIDTH'(DEPTH));

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_count_tracks_handshakes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> count_r == $past(
      count_r
  ) + COUNT_WIDTH'($past(
      push
  )) - COUNT_WIDTH'($past(
      pop
  )));
`endif

endmodule
