// Rounding of scaled words into one store word
//
// A scaled word passes six register stages: masking, the downlink realignment of each layer to
// the largest factor exponent (round half up, then shift), the shift that fits each antenna in
// int16, and the final round half up with saturation. Lanes 0 to 15 and 16 to 31 are two antennas
// with a shift each. An uplink word arrives as the row t itself, which already fits, so it leaves
// unchanged with both shifts 0.
module lm_wbuild_drain
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                i_valid,
    input dir_e                                i_dir,
    input logic      [WORD_W-1:0]              i_word,
    input logic      [ LANES-1:0]              i_keep,
    input logic      [ K_MAX-1:0][ALIGN_W-1:0] i_align,
    input cplx_acc_t [ LANES-1:0]              i_data,

    output logic                  o_valid,
    output logic    [ WORD_W-1:0] o_word,
    output logic    [SHIFT_W-1:0] o_shift_low,
    output logic    [SHIFT_W-1:0] o_shift_high,
    output cplx16_t [  LANES-1:0] o_data
);

  localparam int STAGES = 6;
  localparam int HALF_LANES = LANES / 2;
  localparam int PARTS = 2 * LANES;
  localparam int LEN_W = $clog2(ACC_W + 1);
  localparam int FIT_BITS = SAMPLE_W - 1;

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic wide_t half_unit(input logic [ALIGN_W-1:0] shift);
    return shift == '0 ? '0 : WIDE_W'(1) <<< (shift - 1'b1);
  endfunction

  function automatic logic [SAMPLE_W-1:0] sat16(input wide_t x);
    if (x > wide_t'(32767)) return 16'h7fff;
    if (x < -wide_t'(32768)) return 16'h8000;
    return x[SAMPLE_W-1:0];
  endfunction

  function automatic logic [LEN_W-1:0] bit_length(input logic [ACC_W-1:0] x);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int i = 0; i < ACC_W; i++) begin
      if (x[i]) length = LEN_W'(i + 1);
    end
    return length;
  endfunction

  // Control line
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0][WORD_W-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= {word_r[STAGES-2:0], i_word};
  end

  // Flattened components, lane n real at 2n and imaginary at 2n + 1
  wide_t masked_r[PARTS];
  logic [LANES-1:0][ALIGN_W-1:0] align_r;

  // Stage 1: masking
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      masked_r[2*n] <= i_keep[n] ? WIDE_W'(i_data[n].re) : '0;
      masked_r[2*n+1] <= i_keep[n] ? WIDE_W'(i_data[n].im) : '0;
      align_r[n] <= i_dir == DIR_DL ? i_align[n%K_MAX] : '0;
    end
  end

  // Stage 2 and 3: realignment
  wide_t biased_r[PARTS];
  logic [LANES-1:0][ALIGN_W-1:0] align_2_r;
  wide_t aligned_r[PARTS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PARTS; i++) begin
      biased_r[i] <= masked_r[i] + half_unit(align_r[i/2]);
    end
    align_2_r <= align_r;
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PARTS; i++) begin
      aligned_r[i] <= biased_r[i] >>> align_2_r[i/2];
    end
  end

  // Stage 4: fit of each antenna
  logic [ACC_W-1:0] magnitude_low, magnitude_high;
  logic [LEN_W-1:0] length_low, length_high;
  logic [SHIFT_W-1:0] fit_low, fit_high;
  wide_t fitted_r[PARTS];
  logic [SHIFT_W-1:0] shift_low_r, shift_high_r;

  always_comb begin
    magnitude_low  = '0;
    magnitude_high = '0;
    for (int i = 0; i < PARTS; i++) begin
      if (i < LANES) begin
        magnitude_low = magnitude_low | (aligned_r[i][ACC_W-1:0] ^ {ACC_W{aligned_r[i][WIDE_W-1]}});
      end else begin
        magnitude_high = magnitude_high | (aligned_r[i][ACC_W-1:0] ^ {ACC_W{aligned_r[i][WIDE_W-1]}});
      end
    end
  end

  assign length_low = bit_length(magnitude_low);
  assign length_high = bit_length(magnitude_high);
  assign fit_low = length_low > LEN_W'(FIT_BITS) ? SHIFT_W'(length_low - LEN_W'(FIT_BITS)) : '0;
  assign fit_high = length_high > LEN_W'(FIT_BITS) ? SHIFT_W'(length_high - LEN_W'(FIT_BITS)) : '0;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PARTS; i++) begin
      fitted_r[i] <= aligned_r[i];
    end
    shift_low_r  <= fit_low;
    shift_high_r <= fit_high;
  end

  // Stage 5 and 6: round half up and saturate
  wide_t rounded_r[PARTS];
  logic [SHIFT_W-1:0] shift_low_2_r, shift_high_2_r;
  cplx16_t [LANES-1:0] data_r;
  logic [SHIFT_W-1:0] shift_low_3_r, shift_high_3_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PARTS; i++) begin
      rounded_r[i] <= fitted_r[i] + half_unit(ALIGN_W'(i < LANES ? shift_low_r : shift_high_r));
    end
    shift_low_2_r  <= shift_low_r;
    shift_high_2_r <= shift_high_r;
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      data_r[n].re <= sat16(rounded_r[2*n] >>> (n < HALF_LANES ? shift_low_2_r : shift_high_2_r));
      data_r[n].im <= sat16(rounded_r[2*n+1] >>> (n < HALF_LANES ? shift_low_2_r : shift_high_2_r));
    end
    shift_low_3_r  <= shift_low_2_r;
    shift_high_3_r <= shift_high_2_r;
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_word = word_r[STAGES-1];
  assign o_shift_low = shift_low_3_r;
  assign o_shift_high = shift_high_3_r;
  assign o_data = data_r;

  // Assertions
`ifndef SYNTHESIS
  // Words in the line and the direction each entered with
  localparam int COUNT_W = $clog2(STAGES + 1);

  logic [COUNT_W-1:0] in_line_r;
  logic [STAGES-1:0] uplink_line_r;
  logic line_clash;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_line_r <= '0;
    end else begin
      in_line_r <= in_line_r + COUNT_W'(i_valid) - COUNT_W'(o_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    uplink_line_r <= {uplink_line_r[STAGES-2:0], i_dir == DIR_UL};
  end

  // A word may join words of its own block only: the same direction and a different index
  always_comb begin
    line_clash = 1'b0;
    for (int s = 0; s < STAGES; s++) begin
      if (i_valid && valid_r[s]
          && (word_r[s] == i_word || uplink_line_r[s] != (i_dir == DIR_UL))) begin
        line_clash = 1'b1;
      end
    end
  end

  a_word_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##STAGES o_valid)
  else $error("lm_wbuild_drain: scaled word did not come out");

  a_words_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_line_r == COUNT_W'($countones(
      valid_r
  )) && (o_valid -> in_line_r != '0))
  else $error("lm_wbuild_drain: words in and out of the line do not balance");

  a_one_block_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_clash)
  else $error("lm_wbuild_drain: words of two blocks in the rounding line");
`endif

endmodule
