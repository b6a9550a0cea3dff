// Testbench of lm_fp32_fma against SoftFloat vectors
module tb_lm_fp32_fma;
  import lm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_REPORTS = 10;

  logic            clk;
  logic            rst_n;
  logic            valid;
  logic [FP_W-1:0] a;
  logic [FP_W-1:0] b;
  logic [FP_W-1:0] c;
  logic            out_valid;
  logic [FP_W-1:0] result;

  lm_fp32_fma u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_a     (a),
      .i_b     (b),
      .i_c     (c),
      .o_valid (out_valid),
      .o_result(result)
  );

  initial clk = 1'b0;
  always #CLK_HALF clk = ~clk;

  // Vectors
  logic [FP_W-1:0] vec_a[$];
  logic [FP_W-1:0] vec_b[$];
  logic [FP_W-1:0] vec_c[$];
  logic [FP_W-1:0] vec_r[$];

  task automatic load_vectors(input string path);
    int fd;
    int got;
    logic [FP_W-1:0] va, vb, vc, vr;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    got = $fscanf(fd, "%h %h %h %h\n", va, vb, vc, vr);
    while (got == 4) begin
      vec_a.push_back(va);
      vec_b.push_back(vb);
      vec_c.push_back(vc);
      vec_r.push_back(vr);
      got = $fscanf(fd, "%h %h %h %h\n", va, vb, vc, vr);
    end
    if (got != -1) $fatal(1, "unparsed line %0d in %s", vec_a.size() + 1, path);
    $fclose(fd);
  endtask

  // Scoreboard
  // An operation sampled at edge k must be seen at edge k + FMA_LAT, because its result is
  // registered at the edge before. A reset edge clears the pipeline, so operations still in flight
  // then are forgotten.
  longint cycle;
  int     drive_index;
  int     issued_index[$];
  longint issued_cycle[$];
  int     checked;
  int     errors;
  int     dropped;

  always @(posedge clk) begin
    int     index;
    longint at;
    if (out_valid) begin
      if (issued_index.size() == 0) begin
        $error("o_valid without an operation in flight at cycle %0d", cycle);
        errors++;
      end else begin
        index = issued_index.pop_front();
        at = issued_cycle.pop_front();
        if (cycle - at != longint'(FMA_LAT)) begin
          $error("vector %0d: result after %0d cycles, expected %0d", index, cycle - at, FMA_LAT);
          errors++;
        end
        if (result !== vec_r[index]) begin
          if (errors < MAX_REPORTS) begin
            $error("vector %0d: fma(%08h, %08h, %08h) = %08h, expected %08h", index, vec_a[index],
                   vec_b[index], vec_c[index], result, vec_r[index]);
          end
          errors++;
        end
        checked++;
      end
    end
    if (!rst_n) begin
      dropped += issued_index.size();
      issued_index.delete();
      issued_cycle.delete();
    end else if (valid) begin
      issued_index.push_back(drive_index);
      issued_cycle.push_back(cycle);
    end
    cycle++;
  end

  // Driver
  int    sent;
  int    seed;
  int    gap_percent;
  bit    reset_done;
  string path;

  task automatic drive_idle();
    valid <= 1'b0;
    a <= 'x;
    b <= 'x;
    c <= 'x;
  endtask

  task automatic drive_next();
    valid <= 1'b1;
    a <= vec_a[sent];
    b <= vec_b[sent];
    c <= vec_c[sent];
    drive_index <= sent;
    sent++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    void'($urandom(seed));
    load_vectors(path);
    if (vec_a.size() < 100000) $fatal(1, "only %0d vectors in %s", vec_a.size(), path);

    cycle = 0;
    sent = 0;
    checked = 0;
    errors = 0;
    dropped = 0;
    reset_done = 1'b0;
    rst_n = 1'b0;
    drive_idle();
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // A third back to back, then random gaps, with a reset in mid-traffic and an operation in the
    // first cycle after it
    while (sent < vec_a.size()) begin
      @(posedge clk);
      gap_percent = sent < vec_a.size() / 3 ? 0 : 30;
      if (sent >= vec_a.size() / 2 && !reset_done) begin
        reset_done = 1'b1;
        rst_n <= 1'b0;
        drive_idle();
        repeat (RESET_CYCLES) @(posedge clk);
        rst_n <= 1'b1;
        drive_next();
      end else if ($urandom_range(99) >= gap_percent) begin
        drive_next();
      end else begin
        drive_idle();
      end
    end
    @(posedge clk);
    drive_idle();
    repeat (FMA_LAT + 2) @(posedge clk);

    if (issued_index.size() != 0) begin
      $error("%0d operations never completed", issued_index.size());
      errors++;
    end
    if (checked + dropped != vec_a.size()) begin
      $error("checked %0d and dropped %0d of %0d vectors", checked, dropped, vec_a.size());
      errors++;
    end
    if (dropped == 0) begin
      $error("the reset dropped no operation in flight");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("fma: %0d vectors checked, %0d dropped by the reset", checked, dropped);
    $display("TEST PASSED fma_vectors");
    $finish;
  end

  // Watchdog
  initial begin
    wait (vec_a.size() != 0);
    repeat (3 * vec_a.size() + 1000) @(posedge clk);
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
