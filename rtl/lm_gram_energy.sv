// Column energies of a block from its H beats, for the dead mask and the normalization
//
// Every beat adds the squared magnitudes of its eight antennas to the running energy of its
// layer. When a layer's last beat has been summed, its energy marks the layer dead if it is zero
// and updates the largest energy of the block. The block result leaves one clock after its last
// layer has been summed, so the next block's beats can follow without a gap.
module lm_gram_energy
  import lm_pkg::*;
#(
    localparam int LANES_PER_BEAT = AXI_DATA_W / CPLX_W
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  cplx16_t [LANES_PER_BEAT-1:0] i_data,
    input  logic    [        KIDX_W-1:0] i_layer,
    input  logic                         i_layer_first,
    input  logic                         i_layer_last,
    input  logic                         i_block_last,
    output logic                         o_valid,
    output logic    [        GRAM_W-1:0] o_max,
    output logic    [         K_MAX-1:0] o_dead
);

  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int PAIR_W = SQUARE_W + 1;
  localparam int TREE_LAT = $clog2(LANES_PER_BEAT);
  localparam int SUM_W = PAIR_W + TREE_LAT;
  localparam int LAT = 2 + TREE_LAT;

  typedef struct packed {
    logic [KIDX_W-1:0] layer;
    logic              layer_first;
    logic              layer_last;
    logic              block_last;
  } beat_tag_t;

  logic signed [SQUARE_W-1:0] square_re_r[LANES_PER_BEAT];
  logic signed [SQUARE_W-1:0] square_im_r[LANES_PER_BEAT];
  logic signed [PAIR_W-1:0] pair_r[LANES_PER_BEAT];
  logic signed [SUM_W-1:0] beat_sum;
  logic [LAT-1:0] tag_valid_r;
  beat_tag_t tag_r[LAT];
  logic sum_valid;
  beat_tag_t sum_tag;

  logic signed [GRAM_W-1:0] layer_energy_r;
  logic layer_done_r;
  logic block_done_r;
  logic [KIDX_W-1:0] done_layer_r;

  logic block_open_r;
  logic [GRAM_W-1:0] max_r;
  logic [K_MAX-1:0] dead_r;
  logic [GRAM_W-1:0] max_nxt;
  logic [K_MAX-1:0] dead_nxt;
  logic valid_r;

  // Squares
  for (genvar lane = 0; lane < LANES_PER_BEAT; lane++) begin : g_lane
    always_ff @(posedge i_clk) begin
      square_re_r[lane] <= i_data[lane].re * i_data[lane].re;
      square_im_r[lane] <= i_data[lane].im * i_data[lane].im;
    end

    always_ff @(posedge i_clk) begin
      pair_r[lane] <= PAIR_W'(square_re_r[lane]) + PAIR_W'(square_im_r[lane]);
    end
  end

  // Beat sum
  lm_gram_tree #(
      .TERMS(LANES_PER_BEAT),
      .IN_W (PAIR_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_terms(pair_r),
      .o_sum  (beat_sum)
  );

  // Beat tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0].layer <= i_layer;
    tag_r[0].layer_first <= i_layer_first;
    tag_r[0].layer_last <= i_layer_last;
    tag_r[0].block_last <= i_block_last;
    for (int stage = 1; stage < LAT; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  assign sum_tag   = tag_r[LAT-1];
  assign sum_valid = tag_valid_r[LAT-1];

  // Layer energy
  always_ff @(posedge i_clk) begin
    if (sum_valid) begin
      layer_energy_r <= (sum_tag.layer_first ? '0 : layer_energy_r) + GRAM_W'(beat_sum);
      done_layer_r   <= sum_tag.layer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_done_r <= 1'b0;
      block_done_r <= 1'b0;
    end else begin
      layer_done_r <= sum_valid && sum_tag.layer_last;
      block_done_r <= sum_valid && sum_tag.layer_last && sum_tag.block_last;
    end
  end

  // Block maximum and dead mask
  always_comb begin
    max_nxt  = block_open_r ? max_r : '0;
    dead_nxt = block_open_r ? dead_r : '0;
    if (layer_energy_r > max_nxt) begin
      max_nxt = layer_energy_r;
    end
    dead_nxt[done_layer_r] = layer_energy_r == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_open_r <= 1'b0;
      valid_r <= 1'b0;
    end else begin
      valid_r <= layer_done_r && block_done_r;
      if (layer_done_r) begin
        block_open_r <= !block_done_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (layer_done_r) begin
      max_r  <= max_nxt;
      dead_r <= dead_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_max   = max_r;
  assign o_dead  = dead_r;

  // Assertions
`ifndef SYNTHESIS
  a_energy_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) layer_done_r |-> !layer_energy_r[GRAM_W-1]);

  a_block_done_on_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_done_r |-> layer_done_r);
`endif

endmodule
