// Exact effective channel of the uplink filter rows
//
// For every row t(k) of an uplink block we form T[k][j] = sum_a t(k, a) H[a][j] over the layers
// j < K in exact integers, and from it the diagonal T[k][k], the interference I_k and the row
// power N_k. The block's H words are read once from the H store into a double-buffered copy of
// four banks (layer j in bank j mod 4), so each row word meets four H words per cycle. A row takes
// ceil(K/4) steps per antenna half. This module sequences the steps, and lm_wbuild_probe_sums
// forms the sums and returns them through a FIFO in layer order.
module lm_wbuild_probe
  import lm_pkg::*;
#(
    parameter int DIAG_W   = 40,
    parameter int INTF_W   = 82,
    parameter int ROWPOW_W = 38,
    parameter int READ_LAT = HRD_LAT
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_blk_valid,
    output logic               o_blk_ready,
    input  logic [    M_W-1:0] i_blk_m,
    input  logic [    K_W-1:0] i_blk_k,
    input  logic [HSLOT_W-1:0] i_blk_slot,

    input  logic                i_row_valid,
    output logic                o_row_ready,
    input  cplx16_t [LANES-1:0] i_row_data,

    output logic                  o_hrd_valid,
    input  logic                  i_hrd_ready,
    output logic [   HSLOT_W-1:0] o_hrd_slot,
    output logic [    KIDX_W-1:0] o_hrd_layer,
    output logic                  o_hrd_half,
    input  logic [ANT_DATA_W-1:0] i_hrd_data,

    output logic                       o_sum_valid,
    input  logic                       i_sum_ready,
    output logic        [  KIDX_W-1:0] o_sum_layer,
    output logic                       o_sum_last,
    output logic signed [  DIAG_W-1:0] o_sum_diag_re,
    output logic signed [  DIAG_W-1:0] o_sum_diag_im,
    output logic        [  INTF_W-1:0] o_sum_intf,
    output logic        [ROWPOW_W-1:0] o_sum_norm
);

  // Step shape and buffers
  localparam int STEP_LAYERS = 4;
  localparam int GROUPS = K_MAX / STEP_LAYERS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int BANK_W = $clog2(STEP_LAYERS);
  localparam int HBUF_DEPTH = 2 * GROUPS * HALVES;
  localparam int HBUF_ADDR_W = $clog2(HBUF_DEPTH);
  localparam int ROW_SLOTS = 2;
  localparam int SUM_DEPTH = 16;
  localparam int OWED_W = $clog2(SUM_DEPTH + 1);

  typedef struct packed {
    logic [M_W-1:0]     m;
    logic [K_W-1:0]     k;
    logic [HSLOT_W-1:0] slot;
  } probe_blk_t;

  function automatic logic last_half_of(input logic [M_W-1:0] m);
    return m > M_W'(LANES);
  endfunction

  function automatic logic [GROUP_W-1:0] last_group_of(input logic [K_W-1:0] k);
    return GROUP_W'(KIDX_W'(k - 1'b1) >> BANK_W);
  endfunction

  // Block entries, one per H buffer
  probe_blk_t blk_cfg_r[2];
  logic [1:0] blk_busy_r;
  logic [1:0] blk_fetched_r;
  logic [1:0] blk_loaded_r;
  logic alloc_ptr_r;
  logic fetch_ptr_r;
  logic intake_ptr_r;
  logic issue_ptr_r;

  logic blk_accept;
  logic blk_free;
  logic fetch_done;
  logic load_done;
  logic load_entry;

  assign o_blk_ready = !blk_busy_r[alloc_ptr_r];
  assign blk_accept  = i_blk_valid && o_blk_ready;

  always_ff @(posedge i_clk) begin
    if (blk_accept) begin
      blk_cfg_r[alloc_ptr_r] <= '{m: i_blk_m, k: i_blk_k, slot: i_blk_slot};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_busy_r <= '0;
      blk_fetched_r <= '0;
      blk_loaded_r <= '0;
      alloc_ptr_r <= 1'b0;
    end else begin
      if (blk_accept) begin
        blk_busy_r[alloc_ptr_r] <= 1'b1;
        blk_fetched_r[alloc_ptr_r] <= 1'b0;
        blk_loaded_r[alloc_ptr_r] <= 1'b0;
        alloc_ptr_r <= !alloc_ptr_r;
      end
      if (fetch_done) begin
        blk_fetched_r[fetch_ptr_r] <= 1'b1;
      end
      if (load_done) begin
        blk_loaded_r[load_entry] <= 1'b1;
      end
      if (blk_free) begin
        blk_busy_r[issue_ptr_r]   <= 1'b0;
        blk_loaded_r[issue_ptr_r] <= 1'b0;
      end
    end
  end

  // H reads
  probe_blk_t fetch_cfg;
  logic [KIDX_W-1:0] fetch_layer_r;
  logic fetch_half_r;
  logic fetch_grant;
  logic fetch_half_last;
  logic fetch_last;

  assign fetch_cfg = blk_cfg_r[fetch_ptr_r];
  assign o_hrd_valid = blk_busy_r[fetch_ptr_r] && !blk_fetched_r[fetch_ptr_r];
  assign o_hrd_slot = fetch_cfg.slot;
  assign o_hrd_layer = fetch_layer_r;
  assign o_hrd_half = fetch_half_r;
  assign fetch_grant = o_hrd_valid && i_hrd_ready;
  assign fetch_half_last = fetch_half_r == last_half_of(fetch_cfg.m);
  assign fetch_last = fetch_half_last && K_W'(fetch_layer_r) == fetch_cfg.k - 1'b1;
  assign fetch_done = fetch_grant && fetch_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r   <= 1'b0;
      fetch_layer_r <= '0;
      fetch_half_r  <= 1'b0;
    end else if (fetch_grant) begin
      fetch_half_r <= !fetch_half_last;
      if (fetch_last) begin
        fetch_layer_r <= '0;
        fetch_ptr_r   <= !fetch_ptr_r;
      end else if (fetch_half_last) begin
        fetch_layer_r <= fetch_layer_r + 1'b1;
      end
    end
  end

  // H returns, written into the bank of the layer
  logic [READ_LAT-1:0] ret_valid_r;
  logic [READ_LAT-1:0] ret_last_r;
  logic [READ_LAT-1:0] ret_entry_r;
  logic [READ_LAT-1:0][KIDX_W-1:0] ret_layer_r;
  logic [READ_LAT-1:0] ret_half_r;
  logic [HBUF_ADDR_W-1:0] hbuf_waddr;
  logic [BANK_W-1:0] hbuf_wbank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r <= {ret_valid_r[READ_LAT-2:0], fetch_grant};
    end
  end

  always_ff @(posedge i_clk) begin
    ret_last_r  <= {ret_last_r[READ_LAT-2:0], fetch_last};
    ret_entry_r <= {ret_entry_r[READ_LAT-2:0], fetch_ptr_r};
    ret_layer_r <= {ret_layer_r[READ_LAT-2:0], fetch_layer_r};
    ret_half_r  <= {ret_half_r[READ_LAT-2:0], fetch_half_r};
  end

  assign hbuf_wbank = ret_layer_r[READ_LAT-1][BANK_W-1:0];
  assign hbuf_waddr = {
    ret_entry_r[READ_LAT-1], ret_layer_r[READ_LAT-1][BANK_W+:GROUP_W], ret_half_r[READ_LAT-1]
  };
  assign load_done = ret_valid_r[READ_LAT-1] && ret_last_r[READ_LAT-1];
  assign load_entry = ret_entry_r[READ_LAT-1];

  // Row intake, antennas at or beyond M cleared
  logic [M_W-1:0] intake_m;
  logic [K_W-1:0] intake_k;
  logic [KIDX_W-1:0] intake_layer_r;
  logic intake_half_r;
  logic intake_slot_r;
  logic intake_half_last;
  logic row_take;
  logic [ROW_SLOTS-1:0] row_full_r;
  cplx16_t [ROW_SLOTS-1:0][HALVES-1:0][LANES-1:0] row_words_r;
  cplx16_t [LANES-1:0] row_masked;

  assign intake_m = blk_cfg_r[intake_ptr_r].m;
  assign intake_k = blk_cfg_r[intake_ptr_r].k;
  assign o_row_ready = blk_busy_r[intake_ptr_r] && !row_full_r[intake_slot_r];
  assign row_take = i_row_valid && o_row_ready;
  assign intake_half_last = intake_half_r == last_half_of(intake_m);

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      row_masked[n] = M_W'(LANES * int'(intake_half_r) + n) < intake_m ? i_row_data[n] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_take) begin
      row_words_r[intake_slot_r][intake_half_r] <= row_masked;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_ptr_r   <= 1'b0;
      intake_layer_r <= '0;
      intake_half_r  <= 1'b0;
      intake_slot_r  <= 1'b0;
    end else if (row_take) begin
      intake_half_r <= !intake_half_last;
      if (intake_half_last) begin
        intake_slot_r <= !intake_slot_r;
        if (K_W'(intake_layer_r) == intake_k - 1'b1) begin
          intake_layer_r <= '0;
          intake_ptr_r   <= !intake_ptr_r;
        end else begin
          intake_layer_r <= intake_layer_r + 1'b1;
        end
      end
    end
  end

  // Step issue
  logic [M_W-1:0] issue_m;
  logic [K_W-1:0] issue_k;
  logic [KIDX_W-1:0] issue_layer_r;
  logic [GROUP_W-1:0] issue_group_r;
  logic issue_half_r;
  logic issue_slot_r;
  logic [OWED_W-1:0] rows_owed_r;
  logic issue;
  logic issue_row_first;
  logic issue_half_last;
  logic issue_row_last;
  logic row_done;
  logic sum_pop;
  logic issue_group_first;
  logic issue_block_last;
  logic [STEP_LAYERS-1:0] issue_live;
  logic [STEP_LAYERS-1:0] issue_diag;

  assign issue_m = blk_cfg_r[issue_ptr_r].m;
  assign issue_k = blk_cfg_r[issue_ptr_r].k;
  assign issue_row_first = issue_group_r == '0 && !issue_half_r;
  assign issue_half_last = issue_half_r == last_half_of(issue_m);
  assign issue_row_last = issue_half_last && issue_group_r == last_group_of(issue_k);

  // A row is started only when the output FIFO has room for it beside every row still in flight,
  // so the step pipeline never has to stop.
  assign issue = blk_loaded_r[issue_ptr_r] && row_full_r[issue_slot_r]
      && (!issue_row_first || rows_owed_r < OWED_W'(SUM_DEPTH));
  assign row_done = issue && issue_row_last;
  assign blk_free = row_done && K_W'(issue_layer_r) == issue_k - 1'b1;

  // Step flags for the sums
  assign issue_group_first = issue_group_r == '0;
  assign issue_block_last = issue_row_last && K_W'(issue_layer_r) == issue_k - 1'b1;

  always_comb begin
    for (int i = 0; i < STEP_LAYERS; i++) begin
      issue_live[i] = K_W'({issue_group_r, BANK_W'(i)}) < issue_k;
      issue_diag[i] = {issue_group_r, BANK_W'(i)} == issue_layer_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ptr_r   <= 1'b0;
      issue_layer_r <= '0;
      issue_group_r <= '0;
      issue_half_r  <= 1'b0;
      issue_slot_r  <= 1'b0;
    end else if (issue) begin
      issue_half_r <= !issue_half_last;
      if (issue_row_last) begin
        issue_group_r <= '0;
        issue_slot_r  <= !issue_slot_r;
        if (blk_free) begin
          issue_layer_r <= '0;
          issue_ptr_r   <= !issue_ptr_r;
        end else begin
          issue_layer_r <= issue_layer_r + 1'b1;
        end
      end else if (issue_half_last) begin
        issue_group_r <= issue_group_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_full_r  <= '0;
      rows_owed_r <= '0;
    end else begin
      for (int s = 0; s < ROW_SLOTS; s++) begin
        if (row_take && intake_half_last && intake_slot_r == 1'(s)) row_full_r[s] <= 1'b1;
        if (row_done && issue_slot_r == 1'(s)) row_full_r[s] <= 1'b0;
      end
      rows_owed_r <= rows_owed_r + OWED_W'(issue && issue_row_first) - OWED_W'(sum_pop);
    end
  end

  // H banks
  logic [HBUF_ADDR_W-1:0] hbuf_raddr;
  cplx16_t [STEP_LAYERS-1:0][LANES-1:0] h_words;
  cplx16_t [LANES-1:0] row_word_r;

  assign hbuf_raddr = {issue_ptr_r, issue_group_r, issue_half_r};

  for (genvar b = 0; b < STEP_LAYERS; b++) begin : g_bank
    lm_ram_1r1w #(
        .DEPTH(HBUF_DEPTH),
        .WIDTH(ANT_DATA_W)
    ) u_hbuf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_wen  (ret_valid_r[READ_LAT-1] && hbuf_wbank == BANK_W'(b)),
        .i_waddr(hbuf_waddr),
        .i_wdata(i_hrd_data),
        .i_ren  (issue),
        .i_raddr(hbuf_raddr),
        .o_rdata(h_words[b])
    );
  end

  always_ff @(posedge i_clk) begin
    row_word_r <= row_words_r[issue_slot_r][issue_half_r];
  end

  // Products, sums and output FIFO
  lm_wbuild_probe_sums #(
      .STEP_LAYERS(STEP_LAYERS),
      .SUM_DEPTH  (SUM_DEPTH),
      .DIAG_W     (DIAG_W),
      .INTF_W     (INTF_W),
      .ROWPOW_W   (ROWPOW_W)
  ) u_sums (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_step_valid      (issue),
      .i_step_layer      (issue_layer_r),
      .i_step_second_half(issue_half_r),
      .i_step_half_last  (issue_half_last),
      .i_step_group_first(issue_group_first),
      .i_step_row_last   (issue_row_last),
      .i_step_block_last (issue_block_last),
      .i_step_live       (issue_live),
      .i_step_diag       (issue_diag),
      .i_row_word        (row_word_r),
      .i_h_words         (h_words),
      .o_sum_valid       (o_sum_valid),
      .i_sum_ready       (i_sum_ready),
      .o_sum_layer       (o_sum_layer),
      .o_sum_last        (o_sum_last),
      .o_sum_diag_re     (o_sum_diag_re),
      .o_sum_diag_im     (o_sum_diag_im),
      .o_sum_intf        (o_sum_intf),
      .o_sum_norm        (o_sum_norm)
  );

  assign sum_pop = o_sum_valid && i_sum_ready;

  // Assertions
`ifndef SYNTHESIS
  a_blk_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_valid |->
      i_blk_k != '0 && i_blk_k <= K_W'(K_MAX) && i_blk_m != '0 && i_blk_m <= M_W'(M_MAX)
      && M_W'(i_blk_k) <= i_blk_m)
  else $error("lm_wbuild_probe: block with M %0d and K %0d", i_blk_m, i_blk_k);

  a_blk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && !o_blk_ready |=> i_blk_valid && $stable(
      {i_blk_m, i_blk_k, i_blk_slot}
  ))
  else $error("lm_wbuild_probe: block start withdrawn or changed while stalled");

  a_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !o_row_ready |=> i_row_valid && $stable(
      i_row_data
  ))
  else $error("lm_wbuild_probe: row word withdrawn or changed while stalled");

  a_hrd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hrd_valid && !i_hrd_ready |=> o_hrd_valid && $stable(
      {o_hrd_slot, o_hrd_layer, o_hrd_half}
  ))
  else $error("lm_wbuild_probe: H read withdrawn or changed before its grant");

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_owed_r <= OWED_W'(SUM_DEPTH))
  else $error("lm_wbuild_probe: %0d rows owed", rows_owed_r);

  a_h_write_unloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_valid_r[READ_LAT-1] |-> blk_busy_r[load_entry] && !blk_loaded_r[load_entry])
  else $error("lm_wbuild_probe: H word written into a buffer in use");

  a_issue_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> blk_busy_r[issue_ptr_r] && K_W'(issue_layer_r) < issue_k)
  else $error("lm_wbuild_probe: step issued outside a block");
`endif

endmodule
