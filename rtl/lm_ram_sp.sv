// Single-port RAM wrapper
//
// One port with read data registered one cycle after a read (i_en high, i_we low). o_rdata holds
// its value through writes and idle cycles. Simulation uses a behavioural array. With LM_MACROS
// defined the array is tiled from single-port ASAP7 fakeram macros, 256 bits wide from 64 words
// deep or 64 bits wide below that, and the word is split across columns and the address across rows.
module lm_ram_sp #(
    parameter  int DEPTH      = 256,
    parameter  int WIDTH      = 64,
    localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

`ifndef LM_MACROS

  // Behavioural array
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

`else

  // Tile choice
  localparam int TILE_WIDTH = WIDTH > 64 ? 256 : 64;
  localparam int TILE_DEPTH = TILE_WIDTH == 256 ? (DEPTH > 64 ? 256 : 64) : 128;
  localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = 1 << ROW_WIDTH;
  localparam int WIDE_WIDTH = COLUMNS * TILE_WIDTH;

  logic [TILE_ADDR_WIDTH+ROW_WIDTH-1:0] address;
  logic [TILE_ADDR_WIDTH-1:0] tile_address;
  logic [ROW_WIDTH-1:0] row;
  logic [ROW_WIDTH-1:0] row_r;
  logic [WIDE_WIDTH-1:0] wdata_wide;
  logic [WIDE_WIDTH-1:0] rdata_rows[ROW_SLOTS];
  logic [WIDE_WIDTH-1:0] rdata_wide;

  // Address split
  assign address = (TILE_ADDR_WIDTH + ROW_WIDTH)'(i_addr);
  assign tile_address = address[TILE_ADDR_WIDTH-1:0];
  assign wdata_wide = WIDE_WIDTH'(i_wdata);

  if (ROWS > 1) begin : g_row_select
    assign row = address[TILE_ADDR_WIDTH+:ROW_WIDTH];
  end else begin : g_one_row
    logic unused_row_bits;
    assign unused_row_bits = ^address[TILE_ADDR_WIDTH+:ROW_WIDTH];
    assign row = '0;
  end

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_enable;
    assign row_enable = i_en && row == ROW_WIDTH'(r);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (TILE_WIDTH == 256 && TILE_DEPTH == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable),
            .we_in  (i_we),
            .addr_in(tile_address),
            .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (TILE_WIDTH == 256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable),
            .we_in  (i_we),
            .addr_in(tile_address),
            .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (row_enable),
            .we_in  (i_we),
            .addr_in(tile_address),
            .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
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
    if (i_en && !i_we) begin
      row_r <= row;
    end
  end

  assign rdata_wide = rdata_rows[row_r];
  assign o_rdata = rdata_wide[WIDTH-1:0];

  if (WIDE_WIDTH > WIDTH) begin : g_pad
    logic unused_rdata_pad;
    assign unused_rdata_pad = ^rdata_wide[WIDE_WIDTH-1:WIDTH];
  end

`endif

endmodule
