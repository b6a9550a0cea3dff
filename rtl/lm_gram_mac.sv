// One Gram entry per clock, conj(column a) times column b over 64 antennas, exact
//
// The sum leaves 2 + log2(M_MAX) clocks after the columns arrive.
module lm_gram_mac
  import lm_pkg::*;
#(
    localparam int PRODUCT_W = 2 * SAMPLE_W,
    localparam int PAIR_W    = PRODUCT_W + 1,
    localparam int TREE_W    = PAIR_W + $clog2(M_MAX)
) (
    input  logic                     i_clk,
    input  cplx16_t     [ M_MAX-1:0] i_col_a,
    input  cplx16_t     [ M_MAX-1:0] i_col_b,
    output logic signed [GRAM_W-1:0] o_re,
    output logic signed [GRAM_W-1:0] o_im
);

  logic signed [PRODUCT_W-1:0] re_re_r[M_MAX];
  logic signed [PRODUCT_W-1:0] im_im_r[M_MAX];
  logic signed [PRODUCT_W-1:0] re_im_r[M_MAX];
  logic signed [PRODUCT_W-1:0] im_re_r[M_MAX];
  logic signed [PAIR_W-1:0] pair_re_r[M_MAX];
  logic signed [PAIR_W-1:0] pair_im_r[M_MAX];
  logic signed [TREE_W-1:0] sum_re;
  logic signed [TREE_W-1:0] sum_im;

  // Products
  for (genvar antenna = 0; antenna < M_MAX; antenna++) begin : g_antenna
    always_ff @(posedge i_clk) begin
      re_re_r[antenna] <= i_col_a[antenna].re * i_col_b[antenna].re;
      im_im_r[antenna] <= i_col_a[antenna].im * i_col_b[antenna].im;
      re_im_r[antenna] <= i_col_a[antenna].re * i_col_b[antenna].im;
      im_re_r[antenna] <= i_col_a[antenna].im * i_col_b[antenna].re;
    end

    // Conjugate pairs
    always_ff @(posedge i_clk) begin
      pair_re_r[antenna] <= PAIR_W'(re_re_r[antenna]) + PAIR_W'(im_im_r[antenna]);
      pair_im_r[antenna] <= PAIR_W'(re_im_r[antenna]) - PAIR_W'(im_re_r[antenna]);
    end
  end

  // Antenna sums
  lm_gram_tree #(
      .TERMS(M_MAX),
      .IN_W (PAIR_W)
  ) u_tree_re (
      .i_clk  (i_clk),
      .i_terms(pair_re_r),
      .o_sum  (sum_re)
  );

  lm_gram_tree #(
      .TERMS(M_MAX),
      .IN_W (PAIR_W)
  ) u_tree_im (
      .i_clk  (i_clk),
      .i_terms(pair_im_r),
      .o_sum  (sum_im)
  );

  assign o_re = GRAM_W'(sum_re);
  assign o_im = GRAM_W'(sum_im);

endmodule
