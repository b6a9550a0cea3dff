// Random traffic test of lm_fifo in several sizes, with and without RAM storage

module tb_lm_fifo_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit USE_RAM = 1'b0,
    parameter bit SKID = 1'b0,
    parameter int CYCLES = 20000,
    parameter int SEED = 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_pops
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int STREAM_CYCLES = 200;
  // The first entry reaches the output one cycle after its push, or three through the RAM, and
  // the FIFO must hold that many entries plus one to stream without a stall.
  localparam int FILL_LATENCY = USE_RAM ? 3 : 1;
  localparam bit FULL_RATE = DEPTH > FILL_LATENCY;

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;
  logic [WIDTH-1:0] expected[$];

  // The register slice behaves as a FIFO of two entries without a count output
  if (SKID) begin : g_skid
    lm_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data)
    );
    assign count = COUNT_WIDTH'(expected.size());
  end else begin : g_fifo
    lm_fifo #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .USE_RAM(USE_RAM)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );
  end

  // Random source
  logic [31:0] state = 32'(SEED) * 32'h9e37_79b9 + 32'h1234_5677;

  function automatic logic [31:0] draw();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] draw_data();
    logic [WIDTH-1:0] value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'(draw());
    end
    return value;
  endfunction

  int cycle;
  int seed;
  bit after_reset;
  int in_percent;
  int out_percent;
  int stream_pops;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      state = state ^ (32'(seed) * 32'h85eb_ca6b);
    end
    o_done = 1'b0;
    o_pops = 0;
    after_reset = 1'b1;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    repeat (3) @(posedge i_clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // Traffic phases
      case ((cycle / 500) % 5)
        0: begin
          in_percent  = 100;
          out_percent = 100;
        end
        1: begin
          in_percent  = 90;
          out_percent = 30;
        end
        2: begin
          in_percent  = 30;
          out_percent = 90;
        end
        3: begin
          in_percent  = 60;
          out_percent = 60;
        end
        default: begin
          in_percent  = 100;
          out_percent = 0;
        end
      endcase

      // Reset in mid-traffic, then a push in the first cycle after it
      if (cycle == CYCLES / 2) begin
        rst_n <= 1'b0;
        in_valid <= 1'b0;
        @(posedge i_clk);
        @(posedge i_clk);
        expected.delete();
        if ((!SKID && count != '0) || out_valid) begin
          $fatal(1, "FIFO %0dx%0d ram %0d: count %0d, o_valid %0b in reset", DEPTH, WIDTH, USE_RAM,
                 count, out_valid);
        end
        rst_n <= 1'b1;
        after_reset = 1'b1;
      end

      in_valid <= after_reset || int'(draw() % 100) < in_percent;
      after_reset = 1'b0;
      in_data   <= draw_data();
      out_ready <= int'(draw() % 100) < out_percent;
      @(posedge i_clk);

      // Checks at the edge
      if (count != COUNT_WIDTH'(expected.size())) begin
        $fatal(1, "FIFO %0dx%0d ram %0d cycle %0d: count %0d, expected %0d", DEPTH, WIDTH, USE_RAM,
               cycle, count, expected.size());
      end
      if (in_ready != (expected.size() < DEPTH)) begin
        $fatal(1, "FIFO %0dx%0d ram %0d cycle %0d: o_ready %0b with %0d entries", DEPTH, WIDTH,
               USE_RAM, cycle, in_ready, expected.size());
      end
      if (!USE_RAM && out_valid != (expected.size() != 0)) begin
        $fatal(1, "FIFO %0dx%0d ram %0d cycle %0d: o_valid %0b with %0d entries", DEPTH, WIDTH,
               USE_RAM, cycle, out_valid, expected.size());
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $fatal(1, "FIFO %0dx%0d ram %0d cycle %0d: pop from an empty FIFO", DEPTH, WIDTH,
                 USE_RAM, cycle);
        end
        if (out_data !== expected[0]) begin
          $fatal(1, "FIFO %0dx%0d ram %0d cycle %0d: data %h, expected %h", DEPTH, WIDTH, USE_RAM,
                 cycle, out_data, expected[0]);
        end
        void'(expected.pop_front());
        o_pops++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
    end

    // Full rate: a push and a pop in every cycle once the output is primed
    while (expected.size() != 0) begin
      in_valid  <= 1'b0;
      out_ready <= 1'b1;
      @(posedge i_clk);
      if (out_valid) begin
        if (out_data !== expected[0]) begin
          $fatal(1, "FIFO %0dx%0d ram %0d drain: data %h, expected %h", DEPTH, WIDTH, USE_RAM,
                 out_data, expected[0]);
        end
        void'(expected.pop_front());
        o_pops++;
      end
    end
    stream_pops = 0;
    for (int i = 0; i < STREAM_CYCLES; i++) begin
      in_valid  <= 1'b1;
      in_data   <= draw_data();
      out_ready <= 1'b1;
      @(posedge i_clk);
      if (FULL_RATE && !in_ready) begin
        $fatal(1, "FIFO %0dx%0d ram %0d stream cycle %0d: o_ready low", DEPTH, WIDTH, USE_RAM, i);
      end
      if (out_valid) begin
        if (out_data !== expected[0]) begin
          $fatal(1, "FIFO %0dx%0d ram %0d stream: data %h, expected %h", DEPTH, WIDTH, USE_RAM,
                 out_data, expected[0]);
        end
        void'(expected.pop_front());
        stream_pops++;
      end
      if (in_ready) begin
        expected.push_back(in_data);
      end
    end
    if (FULL_RATE && stream_pops < STREAM_CYCLES - FILL_LATENCY) begin
      $fatal(1, "FIFO %0dx%0d ram %0d: %0d pops in %0d streaming cycles", DEPTH, WIDTH, USE_RAM,
             stream_pops, STREAM_CYCLES);
    end
    o_pops += stream_pops;
    in_valid  <= 1'b0;
    out_ready <= 1'b0;
    o_done = 1'b1;
  end

endmodule

module tb_lm_fifo;

  localparam int CHECKS = 6;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic [CHECKS-1:0] done;
  int pops[CHECKS];
  string name;
  int seed;

  always #5 clk = ~clk;

  // Sizes under test
  tb_lm_fifo_check #(
      .WIDTH  (8),
      .DEPTH  (4),
      .USE_RAM(1'b0),
      .SEED   (1)
  ) u_flops_4 (
      .i_clk (clk),
      .o_done(done[0]),
      .o_pops(pops[0])
  );

  tb_lm_fifo_check #(
      .WIDTH  (16),
      .DEPTH  (1),
      .USE_RAM(1'b0),
      .SEED   (2)
  ) u_flops_1 (
      .i_clk (clk),
      .o_done(done[1]),
      .o_pops(pops[1])
  );

  tb_lm_fifo_check #(
      .WIDTH  (33),
      .DEPTH  (5),
      .USE_RAM(1'b1),
      .SEED   (3)
  ) u_ram_5 (
      .i_clk (clk),
      .o_done(done[2]),
      .o_pops(pops[2])
  );

  tb_lm_fifo_check #(
      .WIDTH  (72),
      .DEPTH  (128),
      .USE_RAM(1'b1),
      .SEED   (4)
  ) u_ram_128 (
      .i_clk (clk),
      .o_done(done[3]),
      .o_pops(pops[3])
  );

  tb_lm_fifo_check #(
      .WIDTH  (12),
      .DEPTH  (2),
      .USE_RAM(1'b1),
      .SEED   (5)
  ) u_ram_2 (
      .i_clk (clk),
      .o_done(done[4]),
      .o_pops(pops[4])
  );

  tb_lm_fifo_check #(
      .WIDTH(40),
      .DEPTH(2),
      .SKID (1'b1),
      .SEED (6)
  ) u_skid (
      .i_clk (clk),
      .o_done(done[5]),
      .o_pops(pops[5])
  );

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      name = "fifo_basic";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
    wait (&done);
    for (int i = 0; i < CHECKS; i++) begin
      $display("check %0d: %0d entries popped and compared", i, pops[i]);
    end
    $display("TEST PASSED %s", name);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
