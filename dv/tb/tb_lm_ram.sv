// Random access test of lm_ram_sp and lm_ram_1r1w in several shapes

module tb_lm_ram_check #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit TWO_PORT = 1'b0,
    parameter int CYCLES = 20000,
    parameter int SEED = 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_reads
);

  localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic write;
  logic read;
  logic [ADDR_WIDTH-1:0] write_address;
  logic [ADDR_WIDTH-1:0] read_address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  if (TWO_PORT) begin : g_two_port
    lm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(1'b1),
        .i_wen  (write),
        .i_waddr(write_address),
        .i_wdata(write_data),
        .i_ren  (read),
        .i_raddr(read_address),
        .o_rdata(read_data)
    );
  end else begin : g_single_port
    logic [ADDR_WIDTH-1:0] address;
    assign address = write ? write_address : read_address;

    lm_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (address),
        .i_wdata(write_data),
        .o_rdata(read_data)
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

  // Reference memory
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit read_pending;
  int seed;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      state = state ^ (32'(seed) * 32'h85eb_ca6b);
    end
    o_done = 1'b0;
    o_reads = 0;
    write = 1'b0;
    read = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    read_pending = 1'b0;
    expected_known = 1'b0;
    @(posedge i_clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Writes dominate early so that later reads mostly hit written words
      @(negedge i_clk);
      write = int'(draw() % 100) < (cycle < CYCLES / 4 ? 80 : 40);
      write_address = ADDR_WIDTH'(draw() % DEPTH);
      write_data = draw_data();
      read = int'(draw() % 100) < 60;
      read_address = ADDR_WIDTH'(draw() % DEPTH);

      // One port: a write wins the cycle. Two ports: never both on one address.
      if (!TWO_PORT && write) begin
        read = 1'b0;
      end
      if (TWO_PORT && write && read && write_address == read_address) begin
        read = 1'b0;
      end
      @(posedge i_clk);

      // Read data of the previous read, held until the next one
      if (expected_known && read_data !== expected) begin
        $fatal(1, "RAM %0dx%0d two-port %0d cycle %0d: read %h, expected %h", DEPTH, WIDTH,
               TWO_PORT, cycle, read_data, expected);
      end
      if (read_pending && expected_known) begin
        o_reads++;
      end

      // Model update at the edge
      read_pending = read;
      if (read) begin
        expected_known = written[read_address];
        expected = model[read_address];
      end
      if (write) begin
        model[write_address]   = write_data;
        written[write_address] = 1'b1;
      end
    end
    @(negedge i_clk);
    write = 1'b0;
    read  = 1'b0;
    @(posedge i_clk);
    if (expected_known && read_data !== expected) begin
      $fatal(1, "RAM %0dx%0d two-port %0d last read: %h, expected %h", DEPTH, WIDTH, TWO_PORT,
             read_data, expected);
    end
    o_done = 1'b1;
  end

endmodule

module tb_lm_ram;

  localparam int CHECKS = 7;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic [CHECKS-1:0] done;
  int reads[CHECKS];
  string name;
  int seed;

  always #5 clk = ~clk;

  // Shapes under test; with macros they use every tile and partial rows and columns
  tb_lm_ram_check #(
      .DEPTH(300),
      .WIDTH(300),
      .SEED (1)
  ) u_sp_300x300 (
      .i_clk  (clk),
      .o_done (done[0]),
      .o_reads(reads[0])
  );

  tb_lm_ram_check #(
      .DEPTH(64),
      .WIDTH(512),
      .SEED (2)
  ) u_sp_64x512 (
      .i_clk  (clk),
      .o_done (done[1]),
      .o_reads(reads[1])
  );

  tb_lm_ram_check #(
      .DEPTH(200),
      .WIDTH(70),
      .SEED (3)
  ) u_sp_200x70 (
      .i_clk  (clk),
      .o_done (done[2]),
      .o_reads(reads[2])
  );

  tb_lm_ram_check #(
      .DEPTH(16),
      .WIDTH(8),
      .SEED (4)
  ) u_sp_16x8 (
      .i_clk  (clk),
      .o_done (done[3]),
      .o_reads(reads[3])
  );

  tb_lm_ram_check #(
      .DEPTH   (128),
      .WIDTH   (100),
      .TWO_PORT(1'b1),
      .SEED    (5)
  ) u_1r1w_128x100 (
      .i_clk  (clk),
      .o_done (done[4]),
      .o_reads(reads[4])
  );

  tb_lm_ram_check #(
      .DEPTH   (40),
      .WIDTH   (64),
      .TWO_PORT(1'b1),
      .SEED    (6)
  ) u_1r1w_40x64 (
      .i_clk  (clk),
      .o_done (done[5]),
      .o_reads(reads[5])
  );

  tb_lm_ram_check #(
      .DEPTH   (300),
      .WIDTH   (130),
      .TWO_PORT(1'b1),
      .SEED    (7)
  ) u_1r1w_300x130 (
      .i_clk  (clk),
      .o_done (done[6]),
      .o_reads(reads[6])
  );

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      name = "ram_basic";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
    wait (&done);
    for (int i = 0; i < CHECKS; i++) begin
      $display("check %0d: %0d reads compared", i, reads[i]);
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
