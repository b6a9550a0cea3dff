// Register-only pipeline stage for a bundle between blocks
module lm_pipe #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 1
) (
    // A pipe with no stage leaves the clock and reset unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             i_clk,
    input  logic             i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  // Neighbours keep their pipe with no stage, so that a later floorplan only changes the count
  if (STAGES == 0) begin : g_wire
    assign o_data = i_data;
  end else begin : g_stages
    logic [WIDTH-1:0] stage_r[STAGES];

    // Every stage is reset, so an event bit never leaves a stage after reset
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int s = 0; s < STAGES; s++) stage_r[s] <= '0;
      end else begin
        stage_r[0] <= i_data;
        for (int s = 1; s < STAGES; s++) stage_r[s] <= stage_r[s-1];
      end
    end

    assign o_data = stage_r[STAGES-1];
  end

  // Assertions
  initial begin
    if (STAGES < 0) $fatal(1, "lm_pipe: STAGES must not be negative");
  end

endmodule
