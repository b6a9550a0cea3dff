// Lalitpur-MIMO top level
module lm_top
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 registers
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // AXI4 master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awlock,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic [           3:0] o_axi_awqos,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arlock,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic [           3:0] o_axi_arqos,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // Antenna samples in (uplink)
    input  logic                  i_sant_tvalid,
    output logic                  o_sant_tready,
    input  logic [ANT_DATA_W-1:0] i_sant_tdata,
    input  logic                  i_sant_tlast,
    input  logic [    USER_W-1:0] i_sant_tuser,

    // Layer symbols in (downlink)
    input  logic                  i_slyr_tvalid,
    output logic                  o_slyr_tready,
    input  logic [LYR_DATA_W-1:0] i_slyr_tdata,
    input  logic                  i_slyr_tlast,
    input  logic [    USER_W-1:0] i_slyr_tuser,

    // Antenna samples out (downlink)
    output logic                  o_mant_tvalid,
    input  logic                  i_mant_tready,
    output logic [ANT_DATA_W-1:0] o_mant_tdata,
    output logic                  o_mant_tlast,
    output logic [    USER_W-1:0] o_mant_tuser,

    // Layer symbols out (uplink)
    output logic                  o_mlyr_tvalid,
    input  logic                  i_mlyr_tready,
    output logic [LYR_DATA_W-1:0] o_mlyr_tdata,
    output logic                  o_mlyr_tlast,
    output logic [    USER_W-1:0] o_mlyr_tuser,

    output logic o_irq
);

  localparam int NSTAT = 5;
  localparam int STAT_GRAM = 0;
  localparam int STAT_CHOL = 1;
  localparam int STAT_WBUILD = 2;
  localparam int STAT_INGRESS = 3;
  localparam int STAT_EGRESS = 4;

  // Reset distribution
  // lm_regs_jobq takes the port reset itself, because its APB timing after reset is part of the
  // interface. Every other unit takes it through a chain of RESET_STAGES flops of its own, and the
  // units with events for lm_regs_jobq get a second run of flops, the event tail, that also starts
  // at the port and ends there.
  localparam int RESET_STAGES = 2;
  localparam int UNITS = 9;
  localparam int UNIT_SEQ = 0;
  localparam int UNIT_DMA = 1;
  localparam int UNIT_GRAM = 2;
  localparam int UNIT_CHOL = 3;
  localparam int UNIT_WBUILD = 4;
  localparam int UNIT_WSTORE = 5;
  localparam int UNIT_ARRAY = 6;
  localparam int UNIT_INGRESS = 7;
  localparam int UNIT_EGRESS = 8;

  logic [UNITS-1:0] unit_rst_n;
  logic [UNITS-1:0] unit_released;
  // The array sends no event, only the units with event pipes use their tail's reset, and only
  // the DMA, ingress and egress have port handshakes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [UNITS-1:0] event_rst_n;
  logic [UNITS-1:0] event_released;
  logic [UNITS-1:0] port_released;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar u = 0; u < UNITS; u++) begin : g_reset
    lm_reset_chain #(
        .STAGES    (RESET_STAGES),
        .EVENT_TAIL(u != UNIT_ARRAY),
        .PORT_TAIL (u == UNIT_DMA || u == UNIT_INGRESS || u == UNIT_EGRESS)
    ) u_chain (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .o_rst_n         (unit_rst_n[u]),
        .o_released      (unit_released[u]),
        .o_event_rst_n   (event_rst_n[u]),
        .o_event_released(event_released[u]),
        .o_port_released (port_released[u])
    );
  end

  // Job table read ports, cancel and drop
  logic        [     JOB_W-1:0]            fetch_job;
  job_entry_t                              fetch_entry;
  logic        [VIEW_PORTS-1:0][JOB_W-1:0] view_job;
  job_view_t   [VIEW_PORTS-1:0]            view;
  logic                                    retire_valid;
  logic        [     JOB_W-1:0]            retire_job;
  logic        [      JOBS-1:0]            job_cancel;
  logic        [      JOBS-1:0]            job_drop;

  // Handshakes of the top's ports before the reset gate
  logic                                    pready;
  logic                                    axi_awvalid;
  logic                                    axi_wvalid;
  logic                                    axi_bready;
  logic                                    axi_arvalid;
  logic                                    axi_rready;
  logic                                    sant_tready;
  logic                                    slyr_tready;
  logic                                    mant_tvalid;
  logic                                    mlyr_tvalid;

  // Status events
  logic        [     NSTAT-1:0]            stat_valid;
  logic        [     NSTAT-1:0][JOB_W-1:0] stat_job;
  stat_flags_t [     NSTAT-1:0]            stat_flags;

  // Descriptor and completion traffic
  logic                                    dreq_valid;
  logic                                    dreq_ready;
  logic        [AXI_ADDR_W-1:0]            dreq_addr;
  logic        [     JOB_W-1:0]            dreq_job;
  logic                                    dbeat_valid;
  logic        [     JOB_W-1:0]            dbeat_job;
  logic                                    dbeat_index;
  logic        [AXI_DATA_W-1:0]            dbeat_data;
  logic                                    dbeat_err;
  logic                                    cwr_valid;
  logic                                    cwr_ready;
  logic        [AXI_ADDR_W-1:0]            cwr_addr;
  logic        [AXI_DATA_W-1:0]            cwr_data;
  logic                                    cwr_done_valid;
  logic                                    cwr_done_err;

  // H fetch
  logic                                    hreq_valid;
  logic                                    hreq_ready;
  logic        [AXI_ADDR_W-1:0]            hreq_addr;
  logic        [           7:0]            hreq_beats;
  logic        [   HSLOT_W-1:0]            hreq_slot;
  logic        [     JOB_W-1:0]            hreq_job;
  logic                                    hbeat_valid;
  logic                                    hbeat_ready;
  logic        [   HSLOT_W-1:0]            hbeat_slot;
  logic        [   HBEAT_W-1:0]            hbeat_index;
  logic        [AXI_DATA_W-1:0]            hbeat_data;
  logic                                    hbeat_err;
  logic                                    hbeat_last;

  // Block tokens and bookkeeping
  logic                                    blk_valid;
  logic                                    blk_ready;
  blk_info_t                               blk_info;
  logic                                    slot_free_valid;
  logic        [   HSLOT_W-1:0]            slot_free;
  logic                                    blk_done_valid;
  blk_info_t                               blk_done_info;
  logic                                    wpath_done_valid;
  logic        [     JOB_W-1:0]            wpath_done_job;

  // Matrix and inverse streams
  logic                                    mat_valid;
  logic                                    mat_ready;
  logic                                    mat_first;
  logic                                    mat_last;
  blk_info_t                               mat_info;
  cplx_fp_t                                mat_data;
  logic                                    inv_valid;
  logic                                    inv_ready;
  logic                                    inv_first;
  logic                                    inv_last;
  blk_info_t                               inv_info;
  cplx_fp_t                                inv_data;
  logic                                    chol_retry_inc;
  logic                                    chol_fail_inc;

  // Unloaded Gram diagonal
  logic                                    diag_valid;
  diag_beat_t                              diag_beat;

  // H store read
  logic                                    hrd_valid;
  logic        [   HSLOT_W-1:0]            hrd_slot;
  logic        [    KIDX_W-1:0]            hrd_layer;
  logic                                    hrd_half;
  logic        [ANT_DATA_W-1:0]            hrd_data;

  // Array build and drain
  logic                                    bld_req;
  logic        [           5:0]            bld_len;
  logic                                    bld_grant;
  logic                                    bld_valid;
  logic                                    bld_first;
  logic                                    bld_high;
  logic                                    bld_conj;
  cplx16_t     [     K_MAX-1:0]            bld_row;
  cplx16_t     [     LANES-1:0]            bld_col;
  logic                                    drain_req_valid;
  logic                                    drain_mode;
  logic        [    KIDX_W-1:0]            drain_index;
  logic                                    drain_valid;
  cplx_acc_t   [     LANES-1:0]            drain_data;

  // Weight store
  logic                                    wr_valid;
  logic        [     JOB_W-1:0]            wr_job;
  logic        [      TB_W-1:0]            wr_t;
  logic        [      FB_W-1:0]            wr_f;
  logic        [   WADDR_W-1:0]            wr_index;
  logic        [ANT_DATA_W-1:0]            wr_data;
  logic                                    wr_tb_last;
  logic                                    wr_ready;
  bank_state_e                             bank_state             [BANKS];
  logic        [     JOB_W-1:0]            bank_job               [BANKS];
  logic        [      TB_W-1:0]            bank_t                 [BANKS];
  logic                                    rd_open_valid;
  logic                                    rd_open_bank;
  logic                                    load_valid;
  logic                                    load_ready;
  logic                                    load_bank;
  logic        [      FB_W-1:0]            load_f;
  dir_e                                    load_dir;
  logic                                    load_zero_valid;
  logic                                    load_zero;
  logic                                    load_done;
  logic                                    rd_close_valid;
  logic                                    rd_close_bank;
  logic                                    free_job_valid;
  logic        [     JOB_W-1:0]            free_job;
  logic                                    wload_valid;
  dir_e                                    wload_dir;
  logic        [    WORD_W-1:0]            wload_index;
  logic        [ANT_DATA_W-1:0]            wload_data;
  logic        [           1:0][EXP_W-1:0] wload_exp;
  logic                                    tb_full_valid;
  logic        [     JOB_W-1:0]            tb_full_job;
  logic        [      TB_W-1:0]            tb_full_t;

  // Record writes
  logic                                    rwr_valid;
  logic                                    rwr_ready;
  logic        [AXI_ADDR_W-1:0]            rwr_addr;
  logic        [     JOB_W-1:0]            rwr_job;
  logic        [        1023:0]            rwr_data;
  logic                                    rwr_done_valid;
  logic        [     JOB_W-1:0]            rwr_done_job;
  logic                                    rwr_done_err;

  // Stream path
  logic                                    tag_valid;
  beat_tag_t                               tag;
  logic                                    issue_valid;
  filt_issue_t                             issue;
  logic        [           7:0]            fifo_level;
  logic                                    stream_short_valid;
  logic        [     JOB_W-1:0]            stream_short_job;
  logic                                    ingress_clip_inc;
  logic                                    ingress_drop_inc;
  logic                                    ingress_activity_valid;
  logic        [     JOB_W-1:0]            ingress_activity_job;
  logic                                    filt_valid;
  dir_e                                    filt_dir;
  logic                                    filt_half;
  logic                                    filt_first;
  logic                                    filt_last;
  logic                                    filt_swap;
  re_tag_t                                 filt_tag;
  logic        [ANT_DATA_W-1:0]            filt_data;
  logic        [SWAP_SEQ_W-1:0]            load_swaps;
  logic                                    swap_done;
  logic                                    res_valid;
  dir_e                                    res_dir;
  logic                                    res_half;
  logic                                    res_last;
  re_tag_t                                 res_tag;
  cplx_acc_t   [     LANES-1:0]            res_data;
  logic        [     LANES-1:0][EXP_W-1:0] res_exp;
  logic                                    egress_credit;
  logic                                    stream_done_valid;
  logic        [     JOB_W-1:0]            stream_done_job;
  logic        [     K_MAX-1:0]            egress_sat_inc;
  logic        [           5:0]            egress_dl_sat_inc;
  logic                                    egress_activity_valid;
  logic        [     JOB_W-1:0]            egress_activity_job;

  // Job events to the register block
  // The events of lm_egress run about 2 mm to lm_regs_jobq and those of lm_ingress about 0.9 mm, so
  // they pass register stages here. All events of one unit take the same pipe and reach
  // lm_regs_jobq in the order they left. lm_wbuild and lm_chol are its neighbours, and lm_gram
  // stands 0.5 mm away.
  localparam int FLAGS_W = $bits(stat_flags_t);
  localparam int INGRESS_EVENT_W = 1 + JOB_W + 1 + JOB_W + FLAGS_W + 2;
  localparam int EGRESS_EVENT_W = 1 + JOB_W + 1 + JOB_W + FLAGS_W + 1 + JOB_W + K_MAX + 6;
  localparam int WBUILD_EVENT_W = 1 + JOB_W + 1 + JOB_W + FLAGS_W + 1 + JOB_W;

  logic        [          NSTAT-1:0]            jobq_stat_valid;
  logic        [          NSTAT-1:0][JOB_W-1:0] jobq_stat_job;
  stat_flags_t [          NSTAT-1:0]            jobq_stat_flags;
  logic                                         jobq_ingress_activity_valid;
  logic        [          JOB_W-1:0]            jobq_ingress_activity_job;
  logic                                         jobq_cnt_clip;
  logic                                         jobq_cnt_drop;
  logic                                         jobq_egress_activity_valid;
  logic        [          JOB_W-1:0]            jobq_egress_activity_job;
  logic                                         jobq_stream_done_valid;
  logic        [          JOB_W-1:0]            jobq_stream_done_job;
  logic        [          K_MAX-1:0]            jobq_cnt_sat;
  logic        [                5:0]            jobq_cnt_dl_sat;
  logic                                         jobq_blk_done_valid;
  logic        [          JOB_W-1:0]            jobq_blk_done_job;
  logic                                         jobq_wpath_done_valid;
  logic        [          JOB_W-1:0]            jobq_wpath_done_job;

  logic        [INGRESS_EVENT_W-1:0]            ingress_event;
  logic        [ EGRESS_EVENT_W-1:0]            egress_event;
  logic        [ WBUILD_EVENT_W-1:0]            wbuild_event;

  lm_pipe #(
      .WIDTH (INGRESS_EVENT_W),
      .STAGES(INGRESS_EVENT_STAGES)
  ) u_ingress_event_pipe (
      .i_clk(i_clk),
      .i_rst_n(event_rst_n[UNIT_INGRESS]),
      .i_data({
        ingress_activity_valid,
        ingress_activity_job,
        stat_valid[STAT_INGRESS],
        stat_job[STAT_INGRESS],
        stat_flags[STAT_INGRESS],
        ingress_clip_inc,
        ingress_drop_inc
      }),
      .o_data(ingress_event)
  );

  lm_pipe #(
      .WIDTH (EGRESS_EVENT_W),
      .STAGES(EGRESS_EVENT_STAGES)
  ) u_egress_event_pipe (
      .i_clk(i_clk),
      .i_rst_n(event_rst_n[UNIT_EGRESS]),
      .i_data({
        egress_activity_valid,
        egress_activity_job,
        stat_valid[STAT_EGRESS],
        stat_job[STAT_EGRESS],
        stat_flags[STAT_EGRESS],
        stream_done_valid,
        stream_done_job,
        egress_sat_inc,
        egress_dl_sat_inc
      }),
      .o_data(egress_event)
  );

  lm_pipe #(
      .WIDTH (WBUILD_EVENT_W),
      .STAGES(WBUILD_EVENT_STAGES)
  ) u_wbuild_event_pipe (
      .i_clk(i_clk),
      .i_rst_n(event_rst_n[UNIT_WBUILD]),
      .i_data({
        blk_done_valid,
        blk_done_info.job,
        stat_valid[STAT_WBUILD],
        stat_job[STAT_WBUILD],
        stat_flags[STAT_WBUILD],
        wpath_done_valid,
        wpath_done_job
      }),
      .o_data(wbuild_event)
  );

  assign {
    jobq_ingress_activity_valid,
    jobq_ingress_activity_job,
    jobq_stat_valid[STAT_INGRESS],
    jobq_stat_job[STAT_INGRESS],
    jobq_stat_flags[STAT_INGRESS],
    jobq_cnt_clip,
    jobq_cnt_drop
  } = ingress_event;

  assign {
    jobq_egress_activity_valid,
    jobq_egress_activity_job,
    jobq_stat_valid[STAT_EGRESS],
    jobq_stat_job[STAT_EGRESS],
    jobq_stat_flags[STAT_EGRESS],
    jobq_stream_done_valid,
    jobq_stream_done_job,
    jobq_cnt_sat,
    jobq_cnt_dl_sat
  } = egress_event;

  assign {
    jobq_blk_done_valid,
    jobq_blk_done_job,
    jobq_stat_valid[STAT_WBUILD],
    jobq_stat_job[STAT_WBUILD],
    jobq_stat_flags[STAT_WBUILD],
    jobq_wpath_done_valid,
    jobq_wpath_done_job
  } = wbuild_event;

  assign jobq_stat_valid[STAT_GRAM] = stat_valid[STAT_GRAM];
  assign jobq_stat_job[STAT_GRAM] = stat_job[STAT_GRAM];
  assign jobq_stat_flags[STAT_GRAM] = stat_flags[STAT_GRAM];
  assign jobq_stat_valid[STAT_CHOL] = stat_valid[STAT_CHOL];
  assign jobq_stat_job[STAT_CHOL] = stat_job[STAT_CHOL];
  assign jobq_stat_flags[STAT_CHOL] = stat_flags[STAT_CHOL];

  // Time block full, egress credits and record write responses
  // A credit in a stage is one that lm_seq has not got back yet, so the stages only lengthen the
  // credit round trip. With the egress view stages that trip is 32 cycles, which EGRESS_CREDITS
  // just covers at one result per cycle.
  localparam int TB_FULL_W = 1 + JOB_W + TB_W;
  localparam int RECORD_DONE_W = 1 + JOB_W + 1;

  logic             jobq_tb_full_valid;
  logic [JOB_W-1:0] jobq_tb_full_job;
  logic [ TB_W-1:0] jobq_tb_full_t;
  logic             seq_egress_credit;
  logic             wbuild_rwr_done_valid;
  logic [JOB_W-1:0] wbuild_rwr_done_job;
  logic             wbuild_rwr_done_err;

  lm_pipe #(
      .WIDTH (TB_FULL_W),
      .STAGES(TB_FULL_STAGES)
  ) u_tb_full_pipe (
      .i_clk  (i_clk),
      .i_rst_n(event_rst_n[UNIT_WSTORE]),
      .i_data ({tb_full_valid, tb_full_job, tb_full_t}),
      .o_data ({jobq_tb_full_valid, jobq_tb_full_job, jobq_tb_full_t})
  );

  lm_pipe #(
      .WIDTH (1),
      .STAGES(CREDIT_STAGES)
  ) u_credit_pipe (
      .i_clk  (i_clk),
      .i_rst_n(unit_rst_n[UNIT_EGRESS]),
      .i_data (egress_credit),
      .o_data (seq_egress_credit)
  );

  lm_pipe #(
      .WIDTH (RECORD_DONE_W),
      .STAGES(RECORD_DONE_STAGES)
  ) u_record_done_pipe (
      .i_clk  (i_clk),
      .i_rst_n(unit_rst_n[UNIT_DMA]),
      .i_data ({rwr_done_valid, rwr_done_job, rwr_done_err}),
      .o_data ({wbuild_rwr_done_valid, wbuild_rwr_done_job, wbuild_rwr_done_err})
  );

  // Events into lm_regs_jobq
  // lm_regs_jobq leaves reset RESET_STAGES cycles before the other units, which run on their old
  // state until their own reset arrives, so we mask every valid from a unit until its event tail,
  // which releases with its chain, has released. With i_rst_n low in cycles 0 to L - 1, lm_regs_jobq runs from cycle L, old events
  // can arrive up to cycle 2 (the units and their pipes reset from the end of cycle 2), and the
  // mask is low in cycles 1 to L + 1. So L = 1 needs the mask in cycles 1 and 2, L = 2 in cycle 2,
  // and from L = 3 on lm_regs_jobq is still in reset in cycle 2.
  // Nothing needs a mask the other way, because lm_regs_jobq sends a unit nothing before software
  // has written CTRL and DESC_TAIL, which is cycle L + 5 at the earliest, and the units run from
  // cycle L + 2.
  logic [NSTAT-1:0] stat_released;
  logic [NSTAT-1:0] regs_stat_valid;
  logic             regs_wpath_done_valid;
  logic             regs_stream_done_valid;
  logic             regs_stream_short_valid;
  logic             regs_tb_full_valid;
  logic             regs_ingress_activity_valid;
  logic             regs_egress_activity_valid;
  logic             regs_blk_done_valid;
  logic             regs_mat_valid;
  logic             regs_cnt_clip;
  logic             regs_cnt_drop;
  logic             regs_cnt_retry;
  logic             regs_cnt_fail;
  logic [K_MAX-1:0] regs_cnt_sat;
  logic [      5:0] regs_cnt_dl_sat;
  logic             regs_dbeat_valid;
  logic             regs_cwr_done_valid;

  assign stat_released[STAT_GRAM] = event_released[UNIT_GRAM];
  assign stat_released[STAT_CHOL] = event_released[UNIT_CHOL];
  assign stat_released[STAT_WBUILD] = event_released[UNIT_WBUILD];
  assign stat_released[STAT_INGRESS] = event_released[UNIT_INGRESS];
  assign stat_released[STAT_EGRESS] = event_released[UNIT_EGRESS];
  assign regs_stat_valid = jobq_stat_valid & stat_released;

  assign regs_mat_valid = mat_valid && event_released[UNIT_GRAM];
  assign regs_cnt_retry = chol_retry_inc && event_released[UNIT_CHOL];
  assign regs_cnt_fail = chol_fail_inc && event_released[UNIT_CHOL];
  assign regs_wpath_done_valid = jobq_wpath_done_valid && event_released[UNIT_WBUILD];
  assign regs_blk_done_valid = jobq_blk_done_valid && event_released[UNIT_WBUILD];
  assign regs_tb_full_valid = jobq_tb_full_valid && event_released[UNIT_WSTORE];
  assign regs_stream_short_valid = stream_short_valid && event_released[UNIT_SEQ];
  assign regs_dbeat_valid = dbeat_valid && event_released[UNIT_DMA];
  assign regs_cwr_done_valid = cwr_done_valid && event_released[UNIT_DMA];
  assign regs_ingress_activity_valid = jobq_ingress_activity_valid && event_released[UNIT_INGRESS];
  assign regs_cnt_clip = jobq_cnt_clip && event_released[UNIT_INGRESS];
  assign regs_cnt_drop = jobq_cnt_drop && event_released[UNIT_INGRESS];
  assign regs_egress_activity_valid = jobq_egress_activity_valid && event_released[UNIT_EGRESS];
  assign regs_stream_done_valid = jobq_stream_done_valid && event_released[UNIT_EGRESS];
  assign regs_cnt_sat = jobq_cnt_sat & {K_MAX{event_released[UNIT_EGRESS]}};
  assign regs_cnt_dl_sat = jobq_cnt_dl_sat & {6{event_released[UNIT_EGRESS]}};

  lm_regs_jobq #(
      .NSTAT(NSTAT)
  ) u_regs_jobq (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_psel                  (i_psel),
      .i_penable               (i_penable),
      .i_pwrite                (i_pwrite),
      .i_paddr                 (i_paddr),
      .i_pwdata                (i_pwdata),
      .i_pstrb                 (i_pstrb),
      .i_pprot                 (i_pprot),
      .o_prdata                (o_prdata),
      .o_pready                (pready),
      .o_pslverr               (o_pslverr),
      .o_dreq_valid            (dreq_valid),
      .i_dreq_ready            (dreq_ready),
      .o_dreq_addr             (dreq_addr),
      .o_dreq_job              (dreq_job),
      .i_dbeat_valid           (regs_dbeat_valid),
      .i_dbeat_job             (dbeat_job),
      .i_dbeat_index           (dbeat_index),
      .i_dbeat_data            (dbeat_data),
      .i_dbeat_err             (dbeat_err),
      .o_cwr_valid             (cwr_valid),
      .i_cwr_ready             (cwr_ready),
      .o_cwr_addr              (cwr_addr),
      .o_cwr_data              (cwr_data),
      .i_cwr_done_valid        (regs_cwr_done_valid),
      .i_cwr_done_err          (cwr_done_err),
      .i_fetch_job             (fetch_job),
      .o_fetch                 (fetch_entry),
      .i_view_job              (view_job),
      .o_view                  (view),
      .o_retire_valid          (retire_valid),
      .o_retire_job            (retire_job),
      .o_job_cancel            (job_cancel),
      .o_job_drop              (job_drop),
      .i_stat_valid            (regs_stat_valid),
      .i_stat_job              (jobq_stat_job),
      .i_stat_flags            (jobq_stat_flags),
      .i_wpath_done_valid      (regs_wpath_done_valid),
      .i_wpath_done_job        (jobq_wpath_done_job),
      .i_stream_done_valid     (regs_stream_done_valid),
      .i_stream_done_job       (jobq_stream_done_job),
      .i_stream_short_valid    (regs_stream_short_valid),
      .i_stream_short_job      (stream_short_job),
      .i_tb_full_valid         (regs_tb_full_valid),
      .i_tb_full_job           (jobq_tb_full_job),
      .i_tb_full_t             (jobq_tb_full_t),
      .i_ingress_activity_valid(regs_ingress_activity_valid),
      .i_ingress_activity_job  (jobq_ingress_activity_job),
      .i_egress_activity_valid (regs_egress_activity_valid),
      .i_egress_activity_job   (jobq_egress_activity_job),
      .i_blk_done_valid        (regs_blk_done_valid),
      .i_blk_done_job          (jobq_blk_done_job),
      .i_mat_valid             (regs_mat_valid),
      .i_mat_ready             (mat_ready),
      .i_mat_first             (mat_first),
      .i_mat_job               (mat_info.job),
      .i_cnt_clip              (regs_cnt_clip),
      .i_cnt_drop              (regs_cnt_drop),
      .i_cnt_retry             (regs_cnt_retry),
      .i_cnt_fail              (regs_cnt_fail),
      .i_cnt_sat               (regs_cnt_sat),
      .i_cnt_dl_sat            (regs_cnt_dl_sat),
      .o_irq                   (o_irq)
  );

  lm_dma u_dma (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[UNIT_DMA]),
      .o_axi_awvalid   (axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awid      (o_axi_awid),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_awsize    (o_axi_awsize),
      .o_axi_awburst   (o_axi_awburst),
      .o_axi_awlock    (o_axi_awlock),
      .o_axi_awcache   (o_axi_awcache),
      .o_axi_awprot    (o_axi_awprot),
      .o_axi_awqos     (o_axi_awqos),
      .o_axi_wvalid    (axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (axi_bready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp),
      .o_axi_arvalid   (axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (o_axi_arid),
      .o_axi_araddr    (o_axi_araddr),
      .o_axi_arlen     (o_axi_arlen),
      .o_axi_arsize    (o_axi_arsize),
      .o_axi_arburst   (o_axi_arburst),
      .o_axi_arlock    (o_axi_arlock),
      .o_axi_arcache   (o_axi_arcache),
      .o_axi_arprot    (o_axi_arprot),
      .o_axi_arqos     (o_axi_arqos),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (axi_rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .i_dreq_valid    (dreq_valid),
      .o_dreq_ready    (dreq_ready),
      .i_dreq_addr     (dreq_addr),
      .i_dreq_job      (dreq_job),
      .o_dbeat_valid   (dbeat_valid),
      .o_dbeat_job     (dbeat_job),
      .o_dbeat_index   (dbeat_index),
      .o_dbeat_data    (dbeat_data),
      .o_dbeat_err     (dbeat_err),
      .i_hreq_valid    (hreq_valid),
      .o_hreq_ready    (hreq_ready),
      .i_hreq_addr     (hreq_addr),
      .i_hreq_beats    (hreq_beats),
      .i_hreq_slot     (hreq_slot),
      .i_hreq_job      (hreq_job),
      .o_hbeat_valid   (hbeat_valid),
      .i_hbeat_ready   (hbeat_ready),
      .o_hbeat_slot    (hbeat_slot),
      .o_hbeat_index   (hbeat_index),
      .o_hbeat_data    (hbeat_data),
      .o_hbeat_err     (hbeat_err),
      .o_hbeat_last    (hbeat_last),
      .i_rwr_valid     (rwr_valid),
      .o_rwr_ready     (rwr_ready),
      .i_rwr_addr      (rwr_addr),
      .i_rwr_job       (rwr_job),
      .i_rwr_data      (rwr_data),
      .o_rwr_done_valid(rwr_done_valid),
      .o_rwr_done_job  (rwr_done_job),
      .o_rwr_done_err  (rwr_done_err),
      .i_cwr_valid     (cwr_valid),
      .o_cwr_ready     (cwr_ready),
      .i_cwr_addr      (cwr_addr),
      .i_cwr_data      (cwr_data),
      .o_cwr_done_valid(cwr_done_valid),
      .o_cwr_done_err  (cwr_done_err)
  );

  lm_seq u_seq (
      .i_clk               (i_clk),
      .i_rst_n             (unit_rst_n[UNIT_SEQ]),
      .o_fetch_job         (fetch_job),
      .i_fetch             (fetch_entry),
      .o_head_view_job     (view_job[VIEW_HEAD]),
      .i_head_view         (view[VIEW_HEAD]),
      .o_next_view_job     (view_job[VIEW_NEXT]),
      .i_next_view         (view[VIEW_NEXT]),
      .i_retire_valid      (retire_valid),
      .i_retire_job        (retire_job),
      .i_job_cancel        (job_cancel),
      .o_hreq_valid        (hreq_valid),
      .i_hreq_ready        (hreq_ready),
      .o_hreq_addr         (hreq_addr),
      .o_hreq_beats        (hreq_beats),
      .o_hreq_slot         (hreq_slot),
      .o_hreq_job          (hreq_job),
      .o_blk_valid         (blk_valid),
      .i_blk_ready         (blk_ready),
      .o_blk_info          (blk_info),
      .i_slot_free_valid   (slot_free_valid),
      .i_slot_free         (slot_free),
      .i_blk_done_valid    (blk_done_valid),
      .i_blk_done_info     (blk_done_info),
      .i_bld_req           (bld_req),
      .i_bld_len           (bld_len),
      .o_bld_grant         (bld_grant),
      .i_tag_valid         (tag_valid),
      .i_tag               (tag),
      .i_fifo_level        (fifo_level),
      .o_issue_valid       (issue_valid),
      .o_issue             (issue),
      .i_egress_credit     (seq_egress_credit),
      .i_bank_state        (bank_state),
      .i_bank_job          (bank_job),
      .i_bank_t            (bank_t),
      .o_rd_open_valid     (rd_open_valid),
      .o_rd_open_bank      (rd_open_bank),
      .o_load_valid        (load_valid),
      .i_load_ready        (load_ready),
      .o_load_bank         (load_bank),
      .o_load_f            (load_f),
      .o_load_dir          (load_dir),
      .o_load_swaps        (load_swaps),
      .i_load_zero_valid   (load_zero_valid),
      .i_load_zero         (load_zero),
      .i_load_done         (load_done),
      .o_rd_close_valid    (rd_close_valid),
      .o_rd_close_bank     (rd_close_bank),
      .o_free_job_valid    (free_job_valid),
      .o_free_job          (free_job),
      .o_stream_short_valid(stream_short_valid),
      .o_stream_short_job  (stream_short_job)
  );

  lm_gram u_gram (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n[UNIT_GRAM]),
      .i_job_cancel (job_cancel),
      .i_blk_valid  (blk_valid),
      .o_blk_ready  (blk_ready),
      .i_blk_info   (blk_info),
      .i_hbeat_valid(hbeat_valid),
      .o_hbeat_ready(hbeat_ready),
      .i_hbeat_slot (hbeat_slot),
      .i_hbeat_index(hbeat_index),
      .i_hbeat_data (hbeat_data),
      .i_hbeat_err  (hbeat_err),
      .i_hbeat_last (hbeat_last),
      .o_mat_valid  (mat_valid),
      .i_mat_ready  (mat_ready),
      .o_mat_first  (mat_first),
      .o_mat_last   (mat_last),
      .o_mat_info   (mat_info),
      .o_mat_data   (mat_data),
      .o_diag_valid (diag_valid),
      .o_diag_beat  (diag_beat),
      .i_hrd_valid  (hrd_valid),
      .i_hrd_slot   (hrd_slot),
      .i_hrd_layer  (hrd_layer),
      .i_hrd_half   (hrd_half),
      .o_hrd_data   (hrd_data),
      .o_stat_valid (stat_valid[STAT_GRAM]),
      .o_stat_job   (stat_job[STAT_GRAM]),
      .o_stat_flags (stat_flags[STAT_GRAM])
  );

  lm_chol u_chol (
      .i_clk       (i_clk),
      .i_rst_n     (unit_rst_n[UNIT_CHOL]),
      .i_job_cancel(job_cancel),
      .i_mat_valid (mat_valid),
      .o_mat_ready (mat_ready),
      .i_mat_first (mat_first),
      .i_mat_last  (mat_last),
      .i_mat_info  (mat_info),
      .i_mat_data  (mat_data),
      .o_inv_valid (inv_valid),
      .i_inv_ready (inv_ready),
      .o_inv_first (inv_first),
      .o_inv_last  (inv_last),
      .o_inv_info  (inv_info),
      .o_inv_data  (inv_data),
      .o_stat_valid(stat_valid[STAT_CHOL]),
      .o_stat_job  (stat_job[STAT_CHOL]),
      .o_stat_flags(stat_flags[STAT_CHOL]),
      .o_retry_inc (chol_retry_inc),
      .o_fail_inc  (chol_fail_inc)
  );

  lm_wbuild u_wbuild (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[UNIT_WBUILD]),
      .i_job_cancel      (job_cancel),
      .i_inv_valid       (inv_valid),
      .o_inv_ready       (inv_ready),
      .i_inv_first       (inv_first),
      .i_inv_last        (inv_last),
      .i_inv_info        (inv_info),
      .i_inv_data        (inv_data),
      .i_diag_valid      (diag_valid),
      .i_diag_beat       (diag_beat),
      .o_bld_req         (bld_req),
      .o_bld_len         (bld_len),
      .i_bld_grant       (bld_grant),
      .o_bld_valid       (bld_valid),
      .o_bld_first       (bld_first),
      .o_bld_high        (bld_high),
      .o_bld_conj        (bld_conj),
      .o_bld_row         (bld_row),
      .o_bld_col         (bld_col),
      .o_drain_valid     (drain_req_valid),
      .o_drain_mode      (drain_mode),
      .o_drain_index     (drain_index),
      .i_drain_valid     (drain_valid),
      .i_drain_data      (drain_data),
      .o_hrd_valid       (hrd_valid),
      .o_hrd_slot        (hrd_slot),
      .o_hrd_layer       (hrd_layer),
      .o_hrd_half        (hrd_half),
      .i_hrd_data        (hrd_data),
      .o_wr_valid        (wr_valid),
      .o_wr_job          (wr_job),
      .o_wr_t            (wr_t),
      .o_wr_f            (wr_f),
      .o_wr_index        (wr_index),
      .o_wr_data         (wr_data),
      .o_wr_tb_last      (wr_tb_last),
      .i_wr_ready        (wr_ready),
      .o_rwr_valid       (rwr_valid),
      .i_rwr_ready       (rwr_ready),
      .o_rwr_addr        (rwr_addr),
      .o_rwr_job         (rwr_job),
      .o_rwr_data        (rwr_data),
      .i_rwr_done_valid  (wbuild_rwr_done_valid),
      .i_rwr_done_job    (wbuild_rwr_done_job),
      .i_rwr_done_err    (wbuild_rwr_done_err),
      .o_slot_free_valid (slot_free_valid),
      .o_slot_free       (slot_free),
      .o_blk_done_valid  (blk_done_valid),
      .o_blk_done_info   (blk_done_info),
      .o_wpath_done_valid(wpath_done_valid),
      .o_wpath_done_job  (wpath_done_job),
      .o_stat_valid      (stat_valid[STAT_WBUILD]),
      .o_stat_job        (stat_job[STAT_WBUILD]),
      .o_stat_flags      (stat_flags[STAT_WBUILD])
  );

  // Uplink layer gains, from the store through the array to the egress
  logic [GAIN_W-1:0] wload_gain;
  logic [K_MAX-1:0][GAIN_W-1:0] res_gain;

  lm_wstore u_wstore (
      .i_clk            (i_clk),
      .i_rst_n          (unit_rst_n[UNIT_WSTORE]),
      .i_wr_valid       (wr_valid),
      .i_wr_job         (wr_job),
      .i_wr_t           (wr_t),
      .i_wr_f           (wr_f),
      .i_wr_index       (wr_index),
      .i_wr_data        (wr_data),
      .i_wr_tb_last     (wr_tb_last),
      .o_wr_ready       (wr_ready),
      .o_bank_state     (bank_state),
      .o_bank_job       (bank_job),
      .o_bank_t         (bank_t),
      .i_rd_open_valid  (rd_open_valid),
      .i_rd_open_bank   (rd_open_bank),
      .i_load_valid     (load_valid),
      .o_load_ready     (load_ready),
      .i_load_bank      (load_bank),
      .i_load_f         (load_f),
      .i_load_dir       (load_dir),
      .i_load_swaps     (load_swaps),
      .i_swap_done      (swap_done),
      .i_rd_close_valid (rd_close_valid),
      .i_rd_close_bank  (rd_close_bank),
      .i_free_job_valid (free_job_valid),
      .i_free_job       (free_job),
      .o_wload_valid    (wload_valid),
      .o_wload_dir      (wload_dir),
      .o_wload_index    (wload_index),
      .o_wload_data     (wload_data),
      .o_wload_exp      (wload_exp),
      .o_wload_gain     (wload_gain),
      .o_load_zero_valid(load_zero_valid),
      .o_load_zero      (load_zero),
      .o_load_done      (load_done),
      .o_tb_full_valid  (tb_full_valid),
      .o_tb_full_job    (tb_full_job),
      .o_tb_full_t      (tb_full_t)
  );

  lm_array u_array (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n[UNIT_ARRAY]),
      .i_filt_valid (filt_valid),
      .i_filt_dir   (filt_dir),
      .i_filt_half  (filt_half),
      .i_filt_first (filt_first),
      .i_filt_last  (filt_last),
      .i_filt_swap  (filt_swap),
      .i_filt_tag   (filt_tag),
      .i_filt_data  (filt_data),
      .o_res_valid  (res_valid),
      .o_res_dir    (res_dir),
      .o_res_half   (res_half),
      .o_res_last   (res_last),
      .o_res_tag    (res_tag),
      .o_res_data   (res_data),
      .o_res_exp    (res_exp),
      .o_res_gain   (res_gain),
      .i_wload_valid(wload_valid),
      .i_wload_dir  (wload_dir),
      .i_wload_index(wload_index),
      .i_wload_data (wload_data),
      .i_wload_exp  (wload_exp),
      .i_wload_gain (wload_gain),
      .i_bld_valid  (bld_valid),
      .i_bld_first  (bld_first),
      .i_bld_high   (bld_high),
      .i_bld_conj   (bld_conj),
      .i_bld_row    (bld_row),
      .i_bld_col    (bld_col),
      .i_drain_valid(drain_req_valid),
      .i_drain_mode (drain_mode),
      .i_drain_index(drain_index),
      .o_drain_valid(drain_valid),
      .o_drain_data (drain_data),
      .o_swap_done  (swap_done)
  );

  lm_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[UNIT_INGRESS]),
      .o_view_job      (view_job[VIEW_INGRESS]),
      .i_view          (view[VIEW_INGRESS]),
      .i_job_cancel    (job_cancel),
      .i_job_drop      (job_drop),
      .i_sant_tvalid   (i_sant_tvalid),
      .o_sant_tready   (sant_tready),
      .i_sant_tdata    (i_sant_tdata),
      .i_sant_tlast    (i_sant_tlast),
      .i_sant_tuser    (i_sant_tuser),
      .i_slyr_tvalid   (i_slyr_tvalid),
      .o_slyr_tready   (slyr_tready),
      .i_slyr_tdata    (i_slyr_tdata),
      .i_slyr_tlast    (i_slyr_tlast),
      .i_slyr_tuser    (i_slyr_tuser),
      .o_tag_valid     (tag_valid),
      .o_tag           (tag),
      .i_issue_valid   (issue_valid),
      .i_issue         (issue),
      .o_filt_valid    (filt_valid),
      .o_filt_dir      (filt_dir),
      .o_filt_half     (filt_half),
      .o_filt_first    (filt_first),
      .o_filt_last     (filt_last),
      .o_filt_swap     (filt_swap),
      .o_filt_tag      (filt_tag),
      .o_filt_data     (filt_data),
      .o_fifo_level    (fifo_level),
      .o_stat_valid    (stat_valid[STAT_INGRESS]),
      .o_stat_job      (stat_job[STAT_INGRESS]),
      .o_stat_flags    (stat_flags[STAT_INGRESS]),
      .o_cnt_clip      (ingress_clip_inc),
      .o_cnt_drop      (ingress_drop_inc),
      .o_activity_valid(ingress_activity_valid),
      .o_activity_job  (ingress_activity_job)
  );

  // Egress view
  // lm_egress stands at the array's output end, about 2 mm from the job table, and takes the answer
  // EGRESS_VIEW_LAT cycles after it shows the job, so both directions can pass stages here.
  logic      [JOB_W-1:0] egress_view_job;
  job_view_t             egress_view;

  lm_pipe #(
      .WIDTH (JOB_W),
      .STAGES(EGRESS_VIEW_STAGES)
  ) u_egress_view_job_pipe (
      .i_clk  (i_clk),
      .i_rst_n(event_rst_n[UNIT_EGRESS]),
      .i_data (egress_view_job),
      .o_data (view_job[VIEW_EGRESS])
  );

  lm_pipe #(
      .WIDTH ($bits(job_view_t)),
      .STAGES(EGRESS_VIEW_STAGES)
  ) u_egress_view_pipe (
      .i_clk  (i_clk),
      .i_rst_n(unit_rst_n[UNIT_EGRESS]),
      .i_data (view[VIEW_EGRESS]),
      .o_data (egress_view)
  );

  lm_egress u_egress (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[UNIT_EGRESS]),
      .o_view_job         (egress_view_job),
      .i_view             (egress_view),
      .i_res_valid        (res_valid),
      .i_res_dir          (res_dir),
      .i_res_half         (res_half),
      .i_res_last         (res_last),
      .i_res_tag          (res_tag),
      .i_res_data         (res_data),
      .i_res_exp          (res_exp),
      .i_res_gain         (res_gain),
      .o_credit           (egress_credit),
      .o_mant_tvalid      (mant_tvalid),
      .i_mant_tready      (i_mant_tready),
      .o_mant_tdata       (o_mant_tdata),
      .o_mant_tlast       (o_mant_tlast),
      .o_mant_tuser       (o_mant_tuser),
      .o_mlyr_tvalid      (mlyr_tvalid),
      .i_mlyr_tready      (i_mlyr_tready),
      .o_mlyr_tdata       (o_mlyr_tdata),
      .o_mlyr_tlast       (o_mlyr_tlast),
      .o_mlyr_tuser       (o_mlyr_tuser),
      .o_stream_done_valid(stream_done_valid),
      .o_stream_done_job  (stream_done_job),
      .o_stat_valid       (stat_valid[STAT_EGRESS]),
      .o_stat_job         (stat_job[STAT_EGRESS]),
      .o_stat_flags       (stat_flags[STAT_EGRESS]),
      .o_cnt_sat          (egress_sat_inc),
      .o_cnt_dl_sat       (egress_dl_sat_inc),
      .o_activity_valid   (egress_activity_valid),
      .o_activity_job     (egress_activity_job)
  );

  // Reset gate of the port handshakes
  // The units drive these from flops, which hold their old value until the unit's own reset has
  // reached them, so the gate sits here, outside every block. A port stays closed while i_rst_n is
  // low and until the port tail of its unit has released, in the cycle in which the unit's chain
  // releases, the first in which the unit holds its reset values and i_rst_n is high. The tail
  // has flops of its own so that it can stand at the gates while the chain stands at its unit.
  // lm_regs_jobq takes the port reset itself.
  // The memory behind AXI leaves reset with i_rst_n and holds nothing, and it sees no handshake
  // until lm_dma has left reset too.
  assign o_pready      = i_rst_n && pready;
  assign o_axi_awvalid = i_rst_n && port_released[UNIT_DMA] && axi_awvalid;
  assign o_axi_wvalid  = i_rst_n && port_released[UNIT_DMA] && axi_wvalid;
  assign o_axi_bready  = i_rst_n && port_released[UNIT_DMA] && axi_bready;
  assign o_axi_arvalid = i_rst_n && port_released[UNIT_DMA] && axi_arvalid;
  assign o_axi_rready  = i_rst_n && port_released[UNIT_DMA] && axi_rready;
  assign o_sant_tready = i_rst_n && port_released[UNIT_INGRESS] && sant_tready;
  assign o_slyr_tready = i_rst_n && port_released[UNIT_INGRESS] && slyr_tready;
  assign o_mant_tvalid = i_rst_n && port_released[UNIT_EGRESS] && mant_tvalid;
  assign o_mlyr_tvalid = i_rst_n && port_released[UNIT_EGRESS] && mlyr_tvalid;

  // No port takes a transfer in reset, and no stream or AXI port until every unit has left it
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n || unit_released != '1 |-> (i_rst_n || !o_pready)
      && !o_sant_tready && !o_slyr_tready && !o_mant_tvalid && !o_mlyr_tvalid && !o_axi_arvalid
      && !o_axi_rready && !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready)
  else $error("lm_top: a port is open during reset");

`ifndef SYNTHESIS
  // No event reaches lm_regs_jobq from a unit whose own chain has not released
  logic [UNITS-1:0] unit_events;

  always_comb begin
    unit_events = '0;
    unit_events[UNIT_SEQ] = regs_stream_short_valid;
    unit_events[UNIT_DMA] = regs_dbeat_valid || regs_cwr_done_valid;
    unit_events[UNIT_GRAM] = regs_stat_valid[STAT_GRAM] || regs_mat_valid;
    unit_events[UNIT_CHOL] = regs_stat_valid[STAT_CHOL] || regs_cnt_retry || regs_cnt_fail;
    unit_events[UNIT_WBUILD] = regs_stat_valid[STAT_WBUILD] || regs_wpath_done_valid ||
        regs_blk_done_valid;
    unit_events[UNIT_WSTORE] = regs_tb_full_valid;
    unit_events[UNIT_INGRESS] = regs_stat_valid[STAT_INGRESS] || regs_ingress_activity_valid ||
        regs_cnt_clip || regs_cnt_drop;
    unit_events[UNIT_EGRESS] = regs_stat_valid[STAT_EGRESS] || regs_egress_activity_valid ||
        regs_stream_done_valid || regs_cnt_sat != '0 || regs_cnt_dl_sat != '0;
  end

  a_events_after_reset :
  assert property (@(posedge i_clk) (unit_events & ~unit_released) == '0)
  else $error("lm_top: event from a unit in reset, units %b", unit_events & ~unit_released);
`endif

  // A bank is never opened and freed in the same cycle
  a_open_free :
  assert property (@(posedge i_clk) disable iff (unit_rst_n != '1)
      !(rd_open_valid && free_job_valid && bank_job[rd_open_bank] == free_job))
  else $error("lm_top: bank %0d opened and freed together", rd_open_bank);

  // The array serves one client at a time
  a_array_owner :
  assert property (@(posedge i_clk) disable iff (unit_rst_n != '1) !(filt_valid && bld_valid))
  else $error("lm_top: filter and build share a cycle");

  // A swap must find the shadow set holding exactly the whole load of the block it swaps in. The
  // weight store holds each load's first word until the array reports the swap before it done, and
  // the array checks that order itself. It cannot tell an early load from a restarted one, though,
  // so we follow each load's block from its request to its words here.
`ifndef SYNTHESIS
  localparam int BLOCK_W = JOB_W + TB_W + FB_W;

  logic load_accept;
  logic [BLOCK_W-1:0] load_block;
  logic [BLOCK_W-1:0] load_block_r;
  logic [BLOCK_W-1:0] array_block_r;
  logic array_load_open_r;

  assign load_accept = load_valid && load_ready;
  assign load_block  = {bank_job[load_bank], bank_t[load_bank], load_f};

  // Word 0 reaches the array two cycles after its load is accepted at the earliest
  always_ff @(posedge i_clk) begin
    if (load_accept) begin
      load_block_r <= load_block;
    end
    if (wload_valid && wload_index == '0) begin
      array_block_r <= load_block_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n[UNIT_WSTORE]) begin
      array_load_open_r <= 1'b0;
    end else if (wload_valid) begin
      array_load_open_r <= wload_index != WORD_W'(WORDS_PER_BLOCK - 1);
    end
  end

  a_swap_whole_load :
  assert property (@(posedge i_clk) disable iff (unit_rst_n != '1)
      filt_valid && filt_swap |-> !array_load_open_r
      && array_block_r == {filt_tag.job, filt_tag.t, filt_tag.f})
  else
    $error(
        "lm_top: swap to job %0d block (%0d, %0d) while the array holds %s",
        filt_tag.job,
        filt_tag.t,
        filt_tag.f,
        array_load_open_r ? "part of a load" : "another block"
    );

  // Every block that reaches lm_wbuild finds its whole diagonal sent, and no more than the H
  // slots allow are waiting
  logic signed [HSLOT_W+2:0] diag_waiting_r;
  logic diag_block_sent;
  logic diag_block_used;

  assign diag_block_sent = diag_valid && diag_beat.last;
  assign diag_block_used = inv_valid && inv_ready && inv_first;

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n[UNIT_GRAM]) begin
      diag_waiting_r <= '0;
    end else begin
      diag_waiting_r <= diag_waiting_r + (HSLOT_W + 3)'(diag_block_sent)
          - (HSLOT_W + 3)'(diag_block_used);
    end
  end

  a_diag_ahead_of_block :
  assert property (@(posedge i_clk) disable iff (unit_rst_n != '1)
      diag_block_used |-> diag_waiting_r > 0)
  else $error("lm_top: block reached lm_wbuild before its diagonal was sent");

  a_diag_waiting_bounded :
  assert property (@(posedge i_clk) disable iff (unit_rst_n != '1)
      diag_waiting_r >= 0 && diag_waiting_r <= (HSLOT_W + 3)'(HSLOTS))
  else $error("lm_top: %0d diagonals waiting", diag_waiting_r);
`endif

endmodule
