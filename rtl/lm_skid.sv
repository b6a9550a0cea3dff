// Register slice with registered valid and ready
//
// A two-entry skid buffer that cuts the timing paths of both valid and ready at full throughput.
// The main register drives the output. When the output stalls, the one beat that the upstream
// side may still send, because it saw o_ready high, is caught in the skid register. With
// READY_LOW_IN_RESET, o_ready has a flop of its own that holds it low in reset and in the first
// cycle after it, for a slice that faces a port of the chip.
module lm_skid #(
    parameter int WIDTH = 32,
    parameter bit READY_LOW_IN_RESET = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic push;
  logic main_free;
  logic main_valid_r;
  logic main_valid_nxt;
  logic [WIDTH-1:0] main_data_r;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;

  assign o_valid = main_valid_r;
  assign o_data = main_data_r;
  assign push = i_valid && o_ready;
  assign main_free = !main_valid_r || i_ready;

  // Control
  always_comb begin
    main_valid_nxt = main_valid_r;
    skid_valid_nxt = skid_valid_r;
    if (main_free) begin
      main_valid_nxt = skid_valid_r || push;
      skid_valid_nxt = 1'b0;
    end else if (push) begin
      skid_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      main_valid_r <= main_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  // Ready
  if (READY_LOW_IN_RESET) begin : g_ready_flop
    logic ready_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r <= 1'b0;
      end else begin
        ready_r <= !skid_valid_nxt;
      end
    end

    assign o_ready = ready_r;
  end else begin : g_ready_skid
    assign o_ready = !skid_valid_r;
  end

  // Data
  always_ff @(posedge i_clk) begin
    if (main_free) begin
      if (skid_valid_r) begin
        main_data_r <= skid_data_r;
      end else if (push) begin
        main_data_r <= i_data;
      end
    end else if (push) begin
      skid_data_r <= i_data;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_ready_is_skid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_ready == !skid_valid_r);

  a_no_push_into_full_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> !push);

  a_skid_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> main_valid_r);

  // A reset of one edge is released by the time disable iff looks, so the antecedent samples it
  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
