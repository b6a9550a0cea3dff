// Hold RAM of lm_wbuild
//
// The raw accumulators of a block's 32 drained words stay here until the block is scaled, in one
// of two slots so that the drain of one block overlaps the measurement and scaling of the one
// before. Slots are taken and freed in block order. The read port serves the scaling stage first
// and the measurement stage in the cycles that scaling leaves free, and data comes one cycle
// after a granted read.
module lm_wbuild_hold
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slots
    output logic o_alloc_valid,
    output logic o_alloc_slot,
    input  logic i_alloc_take,
    input  logic i_free_valid,
    input  logic i_free_slot,

    // Drained words
    input logic                        i_wen,
    input logic      [HOLD_ADDR_W-1:0] i_waddr,
    input cplx_acc_t [      LANES-1:0] i_wdata,

    // Reads
    input  logic                        i_scale_ren,
    input  logic      [HOLD_ADDR_W-1:0] i_scale_raddr,
    output logic                        o_scale_grant,
    input  logic                        i_measure_ren,
    input  logic      [HOLD_ADDR_W-1:0] i_measure_raddr,
    output logic                        o_measure_grant,
    output cplx_acc_t [      LANES-1:0] o_rdata
);

  // Slot ownership
  logic [HOLD_SLOTS-1:0] busy_r;
  logic next_r;

  assign o_alloc_valid = !busy_r[next_r];
  assign o_alloc_slot  = next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      next_r <= 1'b0;
    end else begin
      if (i_alloc_take) next_r <= !next_r;
      for (int s = 0; s < HOLD_SLOTS; s++) begin
        if (i_alloc_take && next_r == 1'(s)) begin
          busy_r[s] <= 1'b1;
        end else if (i_free_valid && i_free_slot == 1'(s)) begin
          busy_r[s] <= 1'b0;
        end
      end
    end
  end

  // Read port
  logic ren;
  logic [HOLD_ADDR_W-1:0] raddr;
  logic [HOLD_W-1:0] rdata;

  assign o_scale_grant = i_scale_ren;
  assign o_measure_grant = i_measure_ren && !i_scale_ren;
  assign ren = i_scale_ren || i_measure_ren;
  assign raddr = i_scale_ren ? i_scale_raddr : i_measure_raddr;

  lm_ram_1r1w #(
      .DEPTH(HOLD_DEPTH),
      .WIDTH(HOLD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (i_wen),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_ren  (ren),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  assign o_rdata = rdata;

  // Assertions
`ifndef SYNTHESIS
  a_take_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_take |-> o_alloc_valid)
  else $error("lm_wbuild_hold: slot taken while busy");

  a_free_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> busy_r[i_free_slot])
  else $error("lm_wbuild_hold: release of a slot not in use");

  a_write_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wen |-> busy_r[i_waddr[HOLD_ADDR_W-1]])
  else $error("lm_wbuild_hold: write into a free slot");

  a_read_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ren |-> busy_r[raddr[HOLD_ADDR_W-1]])
  else $error("lm_wbuild_hold: read of a free slot");
`endif

endmodule
