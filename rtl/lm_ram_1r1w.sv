// Two-port RAM wrapper, one read and one write port
//
// Read data is registered one cycle after i_ren and holds until the next read. A read and a write
// of the same address in one cycle are not allowed. Simulation uses a behavioural array. With
// LM_MACROS defined the array is tiled from ASAP7 fakeregfile macros 64 bits wide, 64 words deep
// for small arrays and 128 otherwise, with the write mask tied high.
module lm_ram_1r1w #(
    parameter  int DEPTH      = 128,
    parameter  int WIDTH      = 64,
    localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wen,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata,
    input  logic                  i_ren,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata
);

`ifndef LM_MACROS

  // Behavioural array
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ren) begin
      o_rdata <= mem_r[i_raddr];
    end
  end

`else

  // Tile choice
  localparam int TILE_WIDTH = 64;
  localparam int TILE_DEPTH = DEPTH > 64 ? 128 : 64;
  localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = 1 << ROW_WIDTH;
  localparam int WIDE_WIDTH = COLUMNS * TILE_WIDTH;

  logic [TILE_ADDR_WIDTH+ROW_WIDTH-1:0] write_address;
  logic [TILE_ADDR_WIDTH+ROW_WIDTH-1:0] read_address;
  logic [ROW_WIDTH-1:0] write_row;
  logic [ROW_WIDTH-1:0] read_row;
  logic [ROW_WIDTH-1:0] read_row_r;
  logic [WIDE_WIDTH-1:0] wdata_wide;
  logic [WIDE_WIDTH-1:0] rdata_rows[ROW_SLOTS];
  logic [WIDE_WIDTH-1:0] rdata_wide;

  // Address split
  assign write_address = (TILE_ADDR_WIDTH + ROW_WIDTH)'(i_waddr);
  assign read_address = (TILE_ADDR_WIDTH + ROW_WIDTH)'(i_raddr);
  assign wdata_wide = WIDE_WIDTH'(i_wdata);

  if (ROWS > 1) begin : g_row_select
    assign write_row = write_address[TILE_ADDR_WIDTH+:ROW_WIDTH];
    assign read_row  = read_address[TILE_ADDR_WIDTH+:ROW_WIDTH];
  end else begin : g_one_row
    logic unused_row_bits;
    assign unused_row_bits = ^{
        write_address[TILE_ADDR_WIDTH+:ROW_WIDTH], read_address[TILE_ADDR_WIDTH+:ROW_WIDTH]
    };
    assign write_row = '0;
    assign read_row = '0;
  end

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic write_enable;
    logic read_enable;
    assign write_enable = i_wen && write_row == ROW_WIDTH'(r);
    assign read_enable  = i_ren && read_row == ROW_WIDTH'(r);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (TILE_DEPTH == 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (write_enable),
            .waddr_in (write_address[TILE_ADDR_WIDTH-1:0]),
            .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (read_enable),
            .raddr_in (read_address[TILE_ADDR_WIDTH-1:0]),
            .rdata_out(rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (write_enable),
            .waddr_in (write_address[TILE_ADDR_WIDTH-1:0]),
            .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (read_enable),
            .raddr_in (read_address[TILE_ADDR_WIDTH-1:0]),
            .rdata_out(rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  // Rows that the row field can name but that hold no macro read as zero, so the output mux
  // never indexes past the array.
  for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_empty_row
    assign rdata_rows[r] = '0;
  end

  // Read row
  always_ff @(posedge i_clk) begin
    if (i_ren) begin
      read_row_r <= read_row;
    end
  end

  assign rdata_wide = rdata_rows[read_row_r];
  assign o_rdata = rdata_wide[WIDTH-1:0];

  if (WIDE_WIDTH > WIDTH) begin : g_pad
    logic unused_rdata_pad;
    assign unused_rdata_pad = ^rdata_wide[WIDE_WIDTH-1:WIDTH];
  end

`endif

  // Assertions
`ifndef SYNTHESIS
  // The reset only qualifies this check. While reset is asserted the user's enable flops may
  // still hold their power-up values, and a collision then is harmless.
  a_no_read_write_same_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wen && i_ren |-> i_waddr != i_raddr)
  else $error("read and write of address %0d in one cycle", i_raddr);
`endif

endmodule
