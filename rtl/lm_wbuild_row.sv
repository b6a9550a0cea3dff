// Held accumulator word to filter row t, sat16(RHU(acc, Z_k)) per component, two register stages
module lm_wbuild_row
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,

    input dir_e                                 i_dir,
    input logic      [KIDX_W-1:0]               i_layer,
    input logic      [ K_MAX-1:0][ZSHIFT_W-1:0] i_z,
    input cplx_acc_t [ LANES-1:0]               i_data,

    output cplx16_t [LANES-1:0] o_data
);

  localparam int PARTS = 2 * LANES;

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic wide_t half_unit(input logic [ZSHIFT_W-1:0] shift);
    return shift == '0 ? '0 : WIDE_W'(1) <<< (shift - 1'b1);
  endfunction

  function automatic logic [SAMPLE_W-1:0] sat16(input wide_t x);
    if (x > wide_t'(32767)) return 16'h7fff;
    if (x < -wide_t'(32768)) return 16'h8000;
    return x[SAMPLE_W-1:0];
  endfunction

  // Shift of each lane: the word's layer on the uplink, the lane's layer on the downlink
  logic [LANES-1:0][ZSHIFT_W-1:0] lane_z;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      lane_z[n] = i_dir == DIR_UL ? i_z[i_layer] : i_z[n%K_MAX];
    end
  end

  // Bias
  wide_t biased_r[PARTS];
  logic [LANES-1:0][ZSHIFT_W-1:0] lane_z_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      biased_r[2*n]   <= WIDE_W'(i_data[n].re) + half_unit(lane_z[n]);
      biased_r[2*n+1] <= WIDE_W'(i_data[n].im) + half_unit(lane_z[n]);
    end
    lane_z_r <= lane_z;
  end

  // Shift and saturate
  cplx16_t [LANES-1:0] data_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      data_r[n].re <= sat16(biased_r[2*n] >>> lane_z_r[n]);
      data_r[n].im <= sat16(biased_r[2*n+1] >>> lane_z_r[n]);
    end
  end

  assign o_data = data_r;

endmodule
