// Skid buffer whose o_ready is a flop of its own, low in reset
module lm_ingress_slice #(
    parameter int WIDTH = 32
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
  logic ready_r;
  logic main_valid_r;
  logic main_valid_nxt;
  logic [WIDTH-1:0] main_data_r;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;

  assign o_ready = ready_r;
  assign o_valid = main_valid_r;
  assign o_data = main_data_r;
  assign push = i_valid && ready_r;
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
      ready_r <= 1'b0;
      main_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      ready_r <= !skid_valid_nxt;
      main_valid_r <= main_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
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
  ) |-> ready_r == !skid_valid_r);

  a_no_push_into_full_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> !push);

  a_skid_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> main_valid_r);

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
