// Uplink gain and exponent of lm_wbuild_pkg against the reference model's store, every significand

module tb_lm_wbuild_gain;
  import lm_pkg::*;
  import lm_wbuild_pkg::*;

  localparam int FRAC_W = FMANT_W - 1;
  localparam int MAX_REPORTS = 10;

  import "DPI-C" function void tb_wbg_model(
    input int unsigned factor[K_MAX],
    output int unsigned gain[K_MAX],
    output int base_exp[K_MAX]
  );

  // Random numbers, xorshift with a fixed seed
  int unsigned rng = 32'h2545_f491;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  string name;
  int seed;
  int errors = 0;
  int checked = 0;
  int carries = 0;
  int zeros = 0;

  // One batch of 16 factors; a significand of 0 stands for a zero factor
  task automatic check_batch(input int unsigned mant[K_MAX], input int expo[K_MAX]);
    int unsigned factor[K_MAX];
    int unsigned model_gain[K_MAX];
    int model_base[K_MAX];
    logic [FMANT_W-1:0] significand;
    logic [GAIN_W-1:0] got_gain;
    logic [EXP_W-1:0] got_base;

    for (int k = 0; k < K_MAX; k++) begin
      factor[k] = mant[k] == 0 ? 0 : {1'b0, 8'(127 + expo[k]), mant[k][FRAC_W-1:0]};
    end
    tb_wbg_model(factor, model_gain, model_base);

    for (int k = 0; k < K_MAX; k++) begin
      significand = FMANT_W'(mant[k]);
      got_gain = gain_of(significand[FMANT_W-1-:HEAD_W]);
      got_base = gain_base_exp(significand[FMANT_W-1-:HEAD_W], FEXP_W'(expo[k]));
      checked++;
      if (&significand[FMANT_W-1-:HEAD_W]) carries++;
      if (mant[k] == 0) zeros++;
      if (int'(got_gain) != model_gain[k] || int'($signed(got_base)) != model_base[k]) begin
        if (errors < MAX_REPORTS) begin
          $display("m %h x %0d: gain %h base_exp %0d, model gain %h base_exp %0d", mant[k],
                   expo[k], got_gain, $signed(got_base), model_gain[k], model_base[k]);
        end
        errors++;
      end
    end
  endtask

  initial begin
    int unsigned mant[K_MAX];
    int expo[K_MAX];

    if (!$value$plusargs("name=%s", name)) name = "wbgain_random";
    if ($value$plusargs("seed=%d", seed)) rng = 32'h2545_f491 ^ (seed * 32'h9e37_79b9);

    // Every significand 2^23 to 2^24 - 1 at a random reachable exponent, and zero factors
    for (int base = 0; base < (1 << FRAC_W); base += K_MAX) begin
      for (int k = 0; k < K_MAX; k++) begin
        mant[k] = (1 << FRAC_W) + base + k;
        expo[k] = -int'(rnd() % 39);
      end
      if (base % (1 << 16) == 0) mant[rnd()%K_MAX] = 0;
      check_batch(mant, expo);
    end

    if (carries != 128 || zeros == 0) begin
      $error("expected 128 carries and some zero factors, saw %0d and %0d", carries, zeros);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors in %0d gains", errors, checked);
    $display("wbgain: %0d gains checked, %0d carries, %0d zero factors", checked, carries, zeros);
    $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
