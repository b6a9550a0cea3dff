// Intake of a block's H beats into the H store, the column buffer and the energy sums
//
// Beats are collected into a layer word of 64 antennas. Each half is written into the H store
// slot once it is complete, and the whole layer goes into the column buffer after its last beat.
// Lanes at or beyond M are written as zero. The H store read port has priority, so its writes
// wait in two pending registers, one per half, and the DMA is held off while they are full.
module lm_gram_fill
  import lm_pkg::*;
#(
    parameter  int AREAS      = 4,
    localparam int AREA_W     = $clog2(AREAS),
    localparam int COL_ADDR_W = AREA_W + KIDX_W,
    localparam int COL_W      = M_MAX * CPLX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Block start and end
    input  logic               i_start,
    input  logic [    M_W-1:0] i_m,
    input  logic [    K_W-1:0] i_k,
    input  logic [HSLOT_W-1:0] i_slot,
    output logic               o_busy,
    output logic               o_done,
    output logic               o_poison,

    // H beats
    input  logic                  i_hbeat_valid,
    output logic                  o_hbeat_ready,
    input  logic [   HSLOT_W-1:0] i_hbeat_slot,
    input  logic [   HBEAT_W-1:0] i_hbeat_index,
    input  logic [AXI_DATA_W-1:0] i_hbeat_data,
    input  logic                  i_hbeat_err,
    input  logic                  i_hbeat_last,

    // H store read
    input  logic                  i_hrd_valid,
    input  logic [   HSLOT_W-1:0] i_hrd_slot,
    input  logic [    KIDX_W-1:0] i_hrd_layer,
    input  logic                  i_hrd_half,
    output logic [ANT_DATA_W-1:0] o_hrd_data,

    // Column buffer write
    output logic                  o_col_write,
    output logic [COL_ADDR_W-1:0] o_col_addr,
    output logic [     COL_W-1:0] o_col_data,

    // Block energies
    output logic              o_energy_valid,
    output logic [GRAM_W-1:0] o_energy_max,
    output logic [ K_MAX-1:0] o_energy_dead
);

  localparam int GROUPS = COL_W / AXI_DATA_W;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int HALF_GROUPS = GROUPS / HALVES;
  localparam int GROUP_LANES = AXI_DATA_W / CPLX_W;
  localparam int HSTORE_DEPTH = HSLOTS * WORDS_PER_BLOCK;
  localparam int HSTORE_ADDR_W = $clog2(HSTORE_DEPTH);

  // Block state
  logic busy_r;
  logic [HSLOT_W-1:0] slot_r;
  logic [GROUP_W-1:0] group_last_r;
  logic [KIDX_W-1:0] layer_last_r;
  logic wide_r;
  logic [GROUPS-1:0] mask_r;
  logic [GROUP_W-1:0] group_r;
  logic [KIDX_W-1:0] layer_r;
  logic [HBEAT_W-1:0] beat_count_r;
  logic poison_r;
  logic [AREA_W-1:0] area_r;

  logic beat_fire;
  logic beat_half;
  logic beat_layer_last;
  logic beat_block_last;
  logic beat_half0_done;
  logic beat_half1_done;
  logic beat_blocked;

  logic [HALVES-1:0] pending_r;
  logic [HALVES-1:0] pending_set;
  logic [HALVES-1:0][HSTORE_ADDR_W-1:0] pending_addr_r;
  logic [HALVES-1:0][HALF_GROUPS-1:0] pending_mask_r;
  logic [GROUPS-1:0][AXI_DATA_W-1:0] layer_word_r;

  // Next beat, from the counters
  assign beat_half = group_r[GROUP_W-1];
  assign beat_layer_last = group_r == group_last_r;
  assign beat_block_last = beat_layer_last && layer_r == layer_last_r;
  assign beat_half0_done = wide_r ? group_r == GROUP_W'(HALF_GROUPS - 1) : beat_layer_last;
  assign beat_half1_done = beat_layer_last;

  // A beat waits while a store write of the half that it fills or completes is still pending,
  // because the write takes its data from the layer word that the beat would overwrite.
  assign beat_blocked = (!beat_half && pending_r[0]) || ((beat_half || beat_half1_done) && pending_r[1]);
  assign o_hbeat_ready = busy_r && !beat_blocked;
  assign beat_fire = i_hbeat_valid && o_hbeat_ready;

  assign o_busy = busy_r;
  assign o_done = beat_fire && beat_block_last;
  assign o_poison = poison_r || i_hbeat_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      area_r       <= '0;
      group_r      <= '0;
      layer_r      <= '0;
      beat_count_r <= '0;
      poison_r     <= 1'b0;
    end else if (i_start) begin
      busy_r       <= 1'b1;
      group_r      <= '0;
      layer_r      <= '0;
      beat_count_r <= '0;
      poison_r     <= 1'b0;
    end else if (beat_fire) begin
      beat_count_r <= beat_count_r + 1'b1;
      poison_r     <= poison_r || i_hbeat_err;
      if (beat_layer_last) begin
        group_r <= '0;
        layer_r <= layer_r + 1'b1;
      end else begin
        group_r <= group_r + 1'b1;
      end
      if (beat_block_last) begin
        busy_r <= 1'b0;
        area_r <= area_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      slot_r       <= i_slot;
      group_last_r <= GROUP_W'(i_m[M_W-1:GROUP_W] - 1'b1);
      layer_last_r <= KIDX_W'(i_k - 1'b1);
      wide_r       <= i_m > M_W'(LANES);
      for (int group = 0; group < GROUPS; group++) begin
        mask_r[group] <= i_m > M_W'(group * GROUP_LANES);
      end
    end
  end

  // Layer word
  always_ff @(posedge i_clk) begin
    if (beat_fire) begin
      layer_word_r[group_r] <= i_hbeat_data;
    end
  end

  // H store writes
  logic store_write;
  logic store_write_half;
  logic [ANT_DATA_W-1:0] store_write_data;
  logic [HSTORE_ADDR_W-1:0] store_addr;
  logic [ANT_DATA_W-1:0] store_rdata;
  logic [ANT_DATA_W-1:0] hrd_data_r;

  assign pending_set[0] = beat_fire && beat_half0_done;
  assign pending_set[1] = beat_fire && beat_half1_done;
  assign store_write = !i_hrd_valid && pending_r != '0;
  assign store_write_half = !pending_r[0];

  always_comb begin
    for (int group = 0; group < HALF_GROUPS; group++) begin
      store_write_data[group*AXI_DATA_W+:AXI_DATA_W] = pending_mask_r[store_write_half][group]
          ? layer_word_r[int'(store_write_half)*HALF_GROUPS+group] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if (pending_set[half]) begin
          pending_r[half] <= 1'b1;
        end else if (store_write && store_write_half == 1'(half)) begin
          pending_r[half] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int half = 0; half < HALVES; half++) begin
      if (pending_set[half]) begin
        pending_addr_r[half] <= {slot_r, layer_r, 1'(half)};
        pending_mask_r[half] <= mask_r[half*HALF_GROUPS+:HALF_GROUPS];
      end
    end
  end

  // The read port has priority and a fixed latency, so a pending write waits for a free clock.
  assign store_addr = i_hrd_valid ? {i_hrd_slot, i_hrd_layer, i_hrd_half}
                                   : pending_addr_r[store_write_half];

  lm_ram_sp #(
      .DEPTH(HSTORE_DEPTH),
      .WIDTH(ANT_DATA_W)
  ) u_hstore (
      .i_clk  (i_clk),
      .i_en   (i_hrd_valid || store_write),
      .i_we   (!i_hrd_valid),
      .i_addr (store_addr),
      .i_wdata(store_write_data),
      .o_rdata(store_rdata)
  );

  always_ff @(posedge i_clk) begin
    hrd_data_r <= store_rdata;
  end

  assign o_hrd_data = hrd_data_r;

  // Column buffer write, one clock after the layer's last beat
  logic col_write_r;
  logic [COL_ADDR_W-1:0] col_addr_r;
  logic [GROUPS-1:0] col_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_write_r <= 1'b0;
    end else begin
      col_write_r <= beat_fire && beat_layer_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_fire && beat_layer_last) begin
      col_addr_r <= {area_r, layer_r};
      col_mask_r <= mask_r;
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      o_col_data[group*AXI_DATA_W+:AXI_DATA_W] = col_mask_r[group] ? layer_word_r[group] : '0;
    end
  end

  assign o_col_write = col_write_r;
  assign o_col_addr  = col_addr_r;

  // Layer energies
  logic energy_valid_r;
  logic [AXI_DATA_W-1:0] energy_data_r;
  logic [KIDX_W-1:0] energy_layer_r;
  logic energy_first_r;
  logic energy_layer_last_r;
  logic energy_block_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_valid_r <= 1'b0;
    end else begin
      energy_valid_r <= beat_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_fire) begin
      energy_data_r       <= i_hbeat_data;
      energy_layer_r      <= layer_r;
      energy_first_r      <= group_r == '0;
      energy_layer_last_r <= beat_layer_last;
      energy_block_last_r <= beat_block_last;
    end
  end

  lm_gram_energy u_energy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (energy_valid_r),
      .i_data       (energy_data_r),
      .i_layer      (energy_layer_r),
      .i_layer_first(energy_first_r),
      .i_layer_last (energy_layer_last_r),
      .i_block_last (energy_block_last_r),
      .o_valid      (o_energy_valid),
      .o_max        (o_energy_max),
      .o_dead       (o_energy_dead)
  );

  // Assertions
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  // verilog_format: off
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hbeat_valid && !o_hbeat_ready |=> i_hbeat_valid && $stable(i_hbeat_data)
      && $stable(i_hbeat_slot) && $stable(i_hbeat_index) && $stable(i_hbeat_err)
      && $stable(i_hbeat_last));
  // verilog_format: on

  a_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_fire |-> i_hbeat_slot == slot_r)
  else $error("beat for slot %0d, block in slot %0d", i_hbeat_slot, slot_r);

  a_beat_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_fire |-> i_hbeat_index == beat_count_r)
  else $error("beat index %0d, expected %0d", i_hbeat_index, beat_count_r);

  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_fire |-> i_hbeat_last == beat_block_last);

  a_hrd_not_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hrd_valid |-> !store_write);

  a_no_lost_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_set & pending_r) == '0);
`endif

endmodule
