// Pipelined adder tree, one level of adds per clock
module lm_gram_tree #(
    parameter  int TERMS  = 64,
    parameter  int IN_W   = 33,
    localparam int LEVELS = $clog2(TERMS),
    localparam int OUT_W  = IN_W + LEVELS
) (
    input  logic                    i_clk,
    input  logic signed [ IN_W-1:0] i_terms[TERMS],
    output logic signed [OUT_W-1:0] o_sum
);

  // Each level is one bit wider than the level before, so no sum can overflow.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int NODES = TERMS >> level;
    localparam int WIDTH = IN_W + level;

    logic signed [WIDTH-1:0] sum_r[NODES];

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 1) begin : g_leaf
        always_ff @(posedge i_clk) begin
          sum_r[node] <= WIDTH'(i_terms[2*node]) + WIDTH'(i_terms[2*node+1]);
        end
      end else begin : g_inner
        always_ff @(posedge i_clk) begin
          sum_r[node] <= WIDTH'(g_level[level-1].sum_r[2*node])
              + WIDTH'(g_level[level-1].sum_r[2*node+1]);
        end
      end
    end
  end

  assign o_sum = g_level[LEVELS].sum_r[0];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_terms_power_of_two :
    assert (TERMS >= 2 && (TERMS & (TERMS - 1)) == 0)
    else $fatal(1, "TERMS must be a power of two, got %0d", TERMS);
  end
`endif

endmodule
