// Synthesized block started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_top_xcheck_tb;
  import ywm_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;
  localparam int unsigned QueueEntries = 32;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  // INPUTS
  logic cmd_valid;
  logic [CmdWidth-1:0] cmd_data;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic awready;
  logic wready;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic arready;
  logic [AxiIdWidth-1:0] rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;

  // OUTPUTS
  logic cmd_ready;
  logic [FreeWidth-1:0] free_load;
  logic [FreeWidth-1:0] free_mma;
  logic [FreeWidth-1:0] free_store;
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
  logic [AxiIdWidth-1:0] awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [AxiIdWidth-1:0] arid;
  logic [AxiAddrWidth-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic rready;
  logic irq;

  ywm_top dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_data_i      (cmd_data),
      .cmd_free_load_o (free_load),
      .cmd_free_mma_o  (free_mma),
      .cmd_free_store_o(free_store),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awlock_o  (awlock),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awqos_o   (awqos),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arlock_o  (arlock),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arqos_o   (arqos),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .irq_o           (irq)
  );

  always #(HalfPeriod) clk = !clk;

  int failures = 0;

  task automatic expect_known(string name, logic [ApbDataWidth-1:0] value, string when);
    if ($isunknown(value)) begin
      $display("netlist-xcheck: %s is %0b %s", name, value, when);
      failures++;
    end
  endtask

  task automatic expect_value(string name, logic [ApbDataWidth-1:0] value,
                              logic [ApbDataWidth-1:0] expected, string when);
    if (value !== expected) begin
      $display("netlist-xcheck: %s is %0h, not %0h, %s", name, value, expected, when);
      failures++;
    end
  endtask

  task automatic check_known(string when);
    expect_known("cmd_ready_o", cmd_ready, when);
    expect_known("cmd_free_load_o", free_load, when);
    expect_known("cmd_free_mma_o", free_mma, when);
    expect_known("cmd_free_store_o", free_store, when);
    expect_known("pready_o", pready, when);
    expect_known("pslverr_o", pslverr, when);
    expect_known("m_axi_awvalid_o", awvalid, when);
    expect_known("m_axi_wvalid_o", wvalid, when);
    expect_known("m_axi_bready_o", bready, when);
    expect_known("m_axi_arvalid_o", arvalid, when);
    expect_known("m_axi_rready_o", rready, when);
    expect_known("irq_o", irq, when);
  endtask

  // Values that Interface (Reset) gives while the block is in reset
  task automatic check_reset_values(string when);
    expect_value("cmd_ready_o", cmd_ready, 0, when);
    expect_value("pready_o", pready, 0, when);
    expect_value("pslverr_o", pslverr, 0, when);
    expect_value("prdata_o", prdata, 0, when);
    expect_value("irq_o", irq, 0, when);
    expect_value("m_axi_awvalid_o", awvalid, 0, when);
    expect_value("m_axi_wvalid_o", wvalid, 0, when);
    expect_value("m_axi_arvalid_o", arvalid, 0, when);
    expect_value("cmd_free_load_o", free_load, QueueEntries, when);
    expect_value("cmd_free_mma_o", free_mma, QueueEntries, when);
    expect_value("cmd_free_store_o", free_store, QueueEntries, when);
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    cmd_valid = 1'bx;
    cmd_data = 'x;
    psel = 1'bx;
    penable = 1'bx;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
    awready = 1'bx;
    wready = 1'bx;
    bid = 'x;
    bresp = 'x;
    bvalid = 1'bx;
    arready = 1'bx;
    rid = 'x;
    rdata = 'x;
    rresp = 'x;
    rlast = 1'bx;
    rvalid = 1'bx;
    repeat (2) @(negedge clk);
    if (!$isunknown(free_load)) begin
      $display("netlist-xcheck: cmd_free_load_o is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check_known("at the end of reset");
    check_reset_values("at the end of reset");

    // idle partner, never ready, so that nothing can be accepted
    cmd_valid = 1'b0;
    cmd_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    awready = 1'b0;
    wready = 1'b0;
    bid = '0;
    bresp = '0;
    bvalid = 1'b0;
    arready = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    rvalid = 1'b0;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check_known($sformatf("%0d cycles after reset", cycle));
      if (cycle == 1) check_reset_values("1 cycle after reset");
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_top FAIL, %0d unknown or wrong outputs", failures);
    $display("netlist-xcheck: ywm_top pass");
    $finish;
  end

endmodule
