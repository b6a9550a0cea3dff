// APB register file of the job queue
//
// We hold the software registers, decode APB writes into register updates and one-cycle strobes
// (abort, interrupt clear, counter clear), and sample read data in the setup phase so the access
// phase never waits. Queue state, interrupt status and counters come in from lm_regs_jobq only to
// be read back.
module lm_regs_jobq_apb
  import lm_pkg::*;
  import lm_regs_pkg::*;
#(
    localparam int PTR_W = JOB_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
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

    // Software registers
    output logic                    o_ctrl_enable,
    output logic [  APB_DATA_W-1:0] o_desc_base_lo,
    output logic [   BASE_HI_W-1:0] o_desc_base_hi,
    output logic [ RING_SIZE_W-1:0] o_desc_size,
    output logic [  RING_PTR_W-1:0] o_desc_tail,
    output logic [  APB_DATA_W-1:0] o_cpl_base_lo,
    output logic [   BASE_HI_W-1:0] o_cpl_base_hi,
    output logic [ RING_SIZE_W-1:0] o_cpl_size,
    output logic [  RING_PTR_W-1:0] o_cpl_tail,
    output logic [    IRQ_BITS-1:0] o_irq_enable,
    output logic [COAL_COUNT_W-1:0] o_coal_count,
    output logic [COAL_TIMER_W-1:0] o_coal_timer,
    output logic [      WDOG_W-1:0] o_wdog_limit,

    // Write strobes
    output logic                o_abort_valid,
    output logic [JOBNUM_W-1:0] o_abort_jobnum,
    output logic [IRQ_BITS-1:0] o_irq_clear,
    output logic                o_counter_clear,

    // Read-back state
    input logic [         PTR_W-1:0] i_queued,
    input logic [    RING_PTR_W-1:0] i_desc_head,
    input logic [    RING_PTR_W-1:0] i_cpl_head,
    input logic [      IRQ_BITS-1:0] i_irq_status,
    input logic                      i_progress_valid,
    input logic [      JOBNUM_W-1:0] i_progress_jobnum,
    input logic                      i_progress_first_tb,
    input logic [PROGRESS_TBS_W-1:0] i_progress_tbs,
    input logic [     COUNTER_W-1:0] i_count            [COUNTERS]
);

  // APB phases
  logic setup;
  logic access_write;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] write_data;

  assign setup = i_psel && !i_penable;
  assign access_write = i_psel && i_penable && i_pwrite;
  assign reg_addr = {i_paddr[REG_ADDR_W-1:2], 2'b00};

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      write_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  assign write_data = i_pwdata & write_mask;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] mask,
                                                  input logic [APB_DATA_W-1:0] data);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Write strobes per register
  logic write_ctrl;
  logic write_desc_base_lo;
  logic write_desc_base_hi;
  logic write_desc_size;
  logic write_desc_tail;
  logic write_cpl_base_lo;
  logic write_cpl_base_hi;
  logic write_cpl_size;
  logic write_cpl_tail;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_coal_count;
  logic write_coal_timer;
  logic write_abort;
  logic write_wdog_limit;
  logic write_counter_clear;

  assign write_ctrl = access_write && reg_addr == REG_CTRL;
  assign write_desc_base_lo = access_write && reg_addr == REG_DESC_BASE_LO;
  assign write_desc_base_hi = access_write && reg_addr == REG_DESC_BASE_HI;
  assign write_desc_size = access_write && reg_addr == REG_DESC_SIZE;
  assign write_desc_tail = access_write && reg_addr == REG_DESC_TAIL;
  assign write_cpl_base_lo = access_write && reg_addr == REG_CPL_BASE_LO;
  assign write_cpl_base_hi = access_write && reg_addr == REG_CPL_BASE_HI;
  assign write_cpl_size = access_write && reg_addr == REG_CPL_SIZE;
  assign write_cpl_tail = access_write && reg_addr == REG_CPL_TAIL;
  assign write_irq_status = access_write && reg_addr == REG_IRQ_STATUS;
  assign write_irq_enable = access_write && reg_addr == REG_IRQ_ENABLE;
  assign write_coal_count = access_write && reg_addr == REG_IRQ_COAL_COUNT;
  assign write_coal_timer = access_write && reg_addr == REG_IRQ_COAL_TIMER;
  assign write_abort = access_write && reg_addr == REG_ABORT && write_data[ABORT_GO];
  assign write_wdog_limit = access_write && reg_addr == REG_WDOG_LIMIT;
  assign write_counter_clear = access_write && reg_addr == REG_COUNTER_CLEAR;

  assign o_abort_valid = write_abort;
  assign o_abort_jobnum = write_data[ABORT_JOB_LSB+:JOBNUM_W];
  assign o_irq_clear = write_irq_status ? write_data[IRQ_BITS-1:0] : '0;
  assign o_counter_clear = write_counter_clear;

  // Software registers
  logic ctrl_enable_r;
  logic [APB_DATA_W-1:0] desc_base_lo_r;
  logic [BASE_HI_W-1:0] desc_base_hi_r;
  logic [RING_SIZE_W-1:0] desc_size_r;
  logic [RING_PTR_W-1:0] desc_tail_r;
  logic [APB_DATA_W-1:0] cpl_base_lo_r;
  logic [BASE_HI_W-1:0] cpl_base_hi_r;
  logic [RING_SIZE_W-1:0] cpl_size_r;
  logic [RING_PTR_W-1:0] cpl_tail_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [COAL_COUNT_W-1:0] coal_count_r;
  logic [COAL_TIMER_W-1:0] coal_timer_r;
  logic [WDOG_W-1:0] wdog_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_enable_r <= 1'b0;
      desc_base_lo_r <= '0;
      desc_base_hi_r <= '0;
      desc_size_r <= '0;
      desc_tail_r <= '0;
      cpl_base_lo_r <= '0;
      cpl_base_hi_r <= '0;
      cpl_size_r <= '0;
      cpl_tail_r <= '0;
      irq_enable_r <= '0;
      coal_count_r <= COAL_COUNT_W'(1);
      coal_timer_r <= '0;
      wdog_limit_r <= '0;
    end else begin
      if (write_ctrl && i_pstrb[0]) ctrl_enable_r <= i_pwdata[CTRL_ENABLE];
      if (write_desc_base_lo) begin
        desc_base_lo_r <=
            merge(desc_base_lo_r, write_mask, i_pwdata) & ~APB_DATA_W'((1 << DESC_BASE_LSB) - 1);
      end
      if (write_desc_base_hi) begin
        desc_base_hi_r <= BASE_HI_W'(merge(32'(desc_base_hi_r), write_mask, i_pwdata));
      end
      if (write_desc_size) begin
        desc_size_r <= RING_SIZE_W'(merge(32'(desc_size_r), write_mask, i_pwdata));
      end
      if (write_desc_tail) begin
        desc_tail_r <= RING_PTR_W'(merge(32'(desc_tail_r), write_mask, i_pwdata));
      end
      if (write_cpl_base_lo) begin
        cpl_base_lo_r <=
            merge(cpl_base_lo_r, write_mask, i_pwdata) & ~APB_DATA_W'((1 << CPL_BASE_LSB) - 1);
      end
      if (write_cpl_base_hi) begin
        cpl_base_hi_r <= BASE_HI_W'(merge(32'(cpl_base_hi_r), write_mask, i_pwdata));
      end
      if (write_cpl_size) begin
        cpl_size_r <= RING_SIZE_W'(merge(32'(cpl_size_r), write_mask, i_pwdata));
      end
      if (write_cpl_tail) begin
        cpl_tail_r <= RING_PTR_W'(merge(32'(cpl_tail_r), write_mask, i_pwdata));
      end
      if (write_irq_enable) begin
        irq_enable_r <= IRQ_BITS'(merge(32'(irq_enable_r), write_mask, i_pwdata));
      end
      if (write_coal_count) begin
        coal_count_r <= COAL_COUNT_W'(merge(32'(coal_count_r), write_mask, i_pwdata));
      end
      if (write_coal_timer) begin
        coal_timer_r <= COAL_TIMER_W'(merge(32'(coal_timer_r), write_mask, i_pwdata));
      end
      if (write_wdog_limit) begin
        wdog_limit_r <= merge(wdog_limit_r, write_mask, i_pwdata);
      end
    end
  end

  assign o_ctrl_enable = ctrl_enable_r;
  assign o_desc_base_lo = desc_base_lo_r;
  assign o_desc_base_hi = desc_base_hi_r;
  assign o_desc_size = desc_size_r;
  assign o_desc_tail = desc_tail_r;
  assign o_cpl_base_lo = cpl_base_lo_r;
  assign o_cpl_base_hi = cpl_base_hi_r;
  assign o_cpl_size = cpl_size_r;
  assign o_cpl_tail = cpl_tail_r;
  assign o_irq_enable = irq_enable_r;
  assign o_coal_count = coal_count_r;
  assign o_coal_timer = coal_timer_r;
  assign o_wdog_limit = wdog_limit_r;

  // Read data, sampled in the setup phase
  logic [APB_DATA_W-1:0] read_data;
  logic read_hit;
  logic [APB_DATA_W-1:0] prdata_r;
  logic miss_r;
  logic pready_r;
  logic [4:0] counter_index;
  logic [COUNTER_W-1:0] counter_slots[32];

  // The counter window decodes 32 slots, of which the ones past DL_SAT_COUNT read 0
  assign counter_index = reg_addr[6:2];

  always_comb begin
    for (int c = 0; c < 32; c++) begin
      counter_slots[c] = c < COUNTERS ? i_count[c%COUNTERS] : '0;
    end
  end

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    case (reg_addr)
      REG_ID: read_data = ID_VALUE;
      REG_CONFIG: read_data = CONFIG_VALUE;
      REG_CTRL: read_data[CTRL_ENABLE] = ctrl_enable_r;
      REG_STATUS: begin
        read_data[STATUS_JOBS_LSB+:STATUS_JOBS_W] = i_queued;
        read_data[STATUS_IDLE] = i_queued == '0;
      end
      REG_DESC_BASE_LO: read_data = desc_base_lo_r;
      REG_DESC_BASE_HI: read_data[BASE_HI_W-1:0] = desc_base_hi_r;
      REG_DESC_SIZE: read_data[RING_SIZE_W-1:0] = desc_size_r;
      REG_DESC_HEAD: read_data[RING_PTR_W-1:0] = i_desc_head;
      REG_DESC_TAIL: read_data[RING_PTR_W-1:0] = desc_tail_r;
      REG_CPL_BASE_LO: read_data = cpl_base_lo_r;
      REG_CPL_BASE_HI: read_data[BASE_HI_W-1:0] = cpl_base_hi_r;
      REG_CPL_SIZE: read_data[RING_SIZE_W-1:0] = cpl_size_r;
      REG_CPL_HEAD: read_data[RING_PTR_W-1:0] = i_cpl_head;
      REG_CPL_TAIL: read_data[RING_PTR_W-1:0] = cpl_tail_r;
      REG_IRQ_STATUS: read_data[IRQ_BITS-1:0] = i_irq_status;
      REG_IRQ_ENABLE: read_data[IRQ_BITS-1:0] = irq_enable_r;
      REG_IRQ_COAL_COUNT: read_data[COAL_COUNT_W-1:0] = coal_count_r;
      REG_IRQ_COAL_TIMER: read_data[COAL_TIMER_W-1:0] = coal_timer_r;
      REG_ABORT: read_data = '0;
      REG_WDOG_LIMIT: read_data = wdog_limit_r;
      REG_PROGRESS: begin
        read_data[PROGRESS_JOB_LSB+:JOBNUM_W] = i_progress_jobnum;
        read_data[PROGRESS_VALID] = i_progress_valid;
        read_data[PROGRESS_FIRST_TB] = i_progress_first_tb;
        read_data[PROGRESS_TBS_LSB+:PROGRESS_TBS_W] = i_progress_tbs;
        if (!i_progress_valid) read_data = '0;
      end
      REG_COUNTER_CLEAR: read_data = '0;
      default: begin
        if (reg_addr >= REG_SAT_COUNT0 && reg_addr <= REG_DL_SAT_COUNT) begin
          read_data = counter_slots[counter_index];
        end else begin
          read_hit = 1'b0;
        end
      end
    endcase
  end

  // PSLVERR is held from one setup phase to the next rather than gated with the access phase. APB
  // reads it only in the access phase, and the hold keeps every input off the output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
      miss_r   <= 1'b0;
    end else if (setup) begin
      prdata_r <= read_hit && !i_pwrite ? read_data : '0;
      miss_r   <= !read_hit;
    end
  end

  // Ready in every cycle from the first clock edge out of reset, so an access never waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
    end
  end

  assign o_pready  = pready_r;
  assign o_prdata  = prdata_r;
  assign o_pslverr = miss_r;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_paddr[1:0]};

endmodule
