// APB4 register file of the command unit.
module ywm_cmd_regs
  import ywm_pkg::*;
#(
    parameter int unsigned Rows = 8,
    parameter int unsigned Cols = 8,
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    parameter bit EnFp8Out = 1'b1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // PSTRB and PPROT are ignored, every write is a full word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,

    // QUEUE STATUS
    input  logic [NumQueues-1:0]                halted_i,
    input  logic [NumQueues-1:0]                empty_i,
    input  logic [NumQueues-1:0]                head_waiting_i,
    input  logic [NumQueues-1:0][FreeWidth-1:0] free_i,
    input  logic [NumQueues-1:0][         31:0] retired_i,
    input  logic [NumQueues-1:0][SlotWidth-1:0] disp_ptr_i,
    input  logic [NumQueues-1:0][SlotWidth-1:0] ret_ptr_i,
    input  logic [NumQueues-1:0][FreeWidth-1:0] occupancy_i,
    output logic [NumQueues-1:0][         31:0] wdog_limit_o,
    output logic [NumQueues-1:0]                halt_clear_o,

    // INTERRUPT EVENTS
    input  logic                 err_event_i,
    input  logic [NumQueues-1:0] retire_irq_i,
    input  logic [NumQueues-1:0] went_empty_i,
    output logic                 irq_o,

    // ERROR LOG
    input  logic [             4:0] log_count_i,
    input  logic [            15:0] log_overflow_i,
    input  logic [             1:0] log_queue_i,
    input  logic [            31:0] log_seq_i,
    input  logic [             3:0] log_opcode_i,
    input  logic [             4:0] log_err_i,
    input  logic [AxiAddrWidth-1:0] log_detail_i,
    output logic                    log_pop_o,

    // BARRIER WINDOW
    input  logic        [NumBarriers-1:0] bar_phase_i,
    output logic        [   BarWidth-1:0] bar_select_o,
    input  bar_status_t                   bar_status_i
);

  `include "ywm_assert.svh"

  localparam int unsigned IrqBits = IrqEmpty0 + NumQueues;
  localparam logic [31:0] BuildValue = {16'h0, 4'(Cols), 4'(Rows), 5'h0, EnFp8Out, EnFp4, EnSparse};

  logic access;
  logic write;

  // ACCESS PHASE
  // The address and direction are taken in the cycle before an access
  // completes, so PRDATA and PSLVERR depend on no APB input of the access
  // cycle. PREADY is low in reset, so an access phase held through reset
  // changes nothing and its inputs may be unknown.
  logic pready_q;
  logic setup_q;  // a setup phase or a waiting access phase was seen
  logic read_q;
  logic [ApbAddrWidth-1:0] addr_q;
  logic capture;

  assign capture = apb_req_i.psel && !(apb_req_i.penable && pready_q);
  assign access  = pready_q && setup_q && apb_req_i.psel && apb_req_i.penable;
  assign write   = access && apb_req_i.pwrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      setup_q  <= 1'b0;
      read_q   <= 1'b0;
      addr_q   <= '0;
    end else begin
      pready_q <= 1'b1;
      setup_q  <= capture;
      read_q   <= capture && !apb_req_i.pwrite;
      if (capture) addr_q <= apb_req_i.paddr;
    end
  end

  // WRITABLE STATE
  logic [NumQueues-1:0][31:0] wdog_limit_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [BarWidth-1:0] bar_select_q;
  logic [IrqBits-1:0] irq_events;

  assign irq_events = {went_empty_i, retire_irq_i, err_event_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_limit_q <= {NumQueues{WdogLimitReset}};
      irq_enable_q <= '0;
      irq_status_q <= '0;
      bar_select_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (write && addr_q == RegWdogLimit0 + ApbAddrWidth'(4 * q) && apb_req_i.pwdata != '0) begin
          wdog_limit_q[q] <= apb_req_i.pwdata;
        end
      end
      if (write && addr_q == RegIrqEnable) irq_enable_q <= apb_req_i.pwdata[IrqBits-1:0];
      if (write && addr_q == RegBarSelect) bar_select_q <= apb_req_i.pwdata[BarWidth-1:0];
      // New events win over a clear of the same bit.
      if (write && addr_q == RegIrqStatus) begin
        irq_status_q <= (irq_status_q & ~apb_req_i.pwdata[IrqBits-1:0]) | irq_events;
      end else begin
        irq_status_q <= irq_status_q | irq_events;
      end
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_halt_clear
    assign halt_clear_o[q] = write && addr_q == RegHaltClear && apb_req_i.pwdata[q];
  end

  assign log_pop_o = write && addr_q == RegErrPop;
  assign wdog_limit_o = wdog_limit_q;
  assign bar_select_o = bar_select_q;
  assign irq_o = |(irq_status_q & irq_enable_q);

  // READ MUX
  // Per-queue registers are padded to four so that every index is in range.
  logic [3:0][31:0] retired;
  logic [3:0][31:0] pointers;
  logic [3:0][31:0] wdog_limit;
  logic [31:0] rdata;
  logic mapped;

  always_comb begin
    retired = '0;
    pointers = '0;
    wdog_limit = '0;
    for (int q = 0; q < NumQueues; q++) begin
      retired[q] = retired_i[q];
      pointers[q][4:0] = disp_ptr_i[q];
      pointers[q][12:8] = ret_ptr_i[q];
      pointers[q][21:16] = occupancy_i[q];
      wdog_limit[q] = wdog_limit_q[q];
    end
  end

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    unique case (addr_q)
      RegId: rdata = IdValue;
      RegVersion: rdata = VersionValue;
      RegBuild: rdata = BuildValue;
      RegQStatus: begin
        for (int q = 0; q < NumQueues; q++) begin
          rdata[8*q+:3] = {head_waiting_i[q], empty_i[q], halted_i[q]};
        end
      end
      RegFree: begin
        for (int q = 0; q < NumQueues; q++) rdata[8*q+:FreeWidth] = free_i[q];
      end
      RegRetired0, RegRetired0 + 12'h4, RegRetired0 + 12'h8: rdata = retired[addr_q[3:2]];
      RegPointers0, RegPointers0 + 12'h4, RegPointers0 + 12'h8: rdata = pointers[addr_q[3:2]];
      RegWdogLimit0, RegWdogLimit0 + 12'h4, RegWdogLimit0 + 12'h8: rdata = wdog_limit[addr_q[3:2]];
      RegHaltClear, RegErrPop: rdata = '0;
      RegIrqEnable: rdata = 32'(irq_enable_q);
      RegIrqStatus: rdata = 32'(irq_status_q);
      RegErrStatus: rdata = {log_overflow_i, 11'h0, log_count_i};
      RegErrData0: rdata = {19'h0, log_err_i, log_opcode_i, 2'h0, log_queue_i};
      RegErrData1: rdata = log_seq_i;
      RegErrData2: rdata = log_detail_i[31:0];
      RegErrData3: rdata = 32'(log_detail_i[AxiAddrWidth-1:32]);
      RegBarSelect: rdata = 32'(bar_select_q);
      RegBarStatus: begin
        rdata[31:16] = bar_status_i.arrivals_left;
        rdata[1] = bar_status_i.initialized;
        rdata[0] = bar_status_i.phase;
      end
      RegBarBytes: rdata = bar_status_i.bytes_left;
      RegBarPhases: rdata = bar_phase_i;
      RegBarReload: rdata = 32'(bar_status_i.arrivals_reload);
      RegBarReloadBytes: rdata = bar_status_i.bytes_reload;
      default: mapped = 1'b0;
    endcase
  end

  assign apb_rsp_o.pready  = pready_q;
  assign apb_rsp_o.prdata  = read_q ? rdata : '0;
  assign apb_rsp_o.pslverr = setup_q && !mapped;

  // CHECKS
  // Checked from the second cycle of reset, because the registers hold their
  // random initial state until the first clock edge in simulation.
  `YWM_ASSERT(ready_in_reset, (!rst_ni ##1 !rst_ni) |-> !apb_rsp_o.pready, clk_i, 1'b1)
  `YWM_ASSERT(error_only_in_access, apb_rsp_o.pslverr |-> access)
  `YWM_ASSERT(quiet_in_reset,
              (!rst_ni ##1 !rst_ni) |-> !apb_rsp_o.pslverr && apb_rsp_o.prdata == '0, clk_i, 1'b1)
  `YWM_ASSERT(no_read_data_on_write, apb_req_i.pwrite |-> apb_rsp_o.prdata == '0)
  `YWM_ASSERT(read_data_only_in_access, read_q |-> access)
  `YWM_ASSERT(address_stable, access |-> apb_req_i.paddr == addr_q)
  `YWM_ASSERT(wdog_limit_nonzero,
              wdog_limit_q[0] != '0 && wdog_limit_q[1] != '0 && wdog_limit_q[2] != '0)

endmodule
