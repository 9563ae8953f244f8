// Unit test top of the tile DMA and epilogue with memory stand-ins.
module ywm_tdma_tb
  import ywm_pkg::*;
#(
    parameter bit RealTmem = 1'b0  // the tile memory of the design instead of the stand-in
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tmem_stall_en_i,
    input logic tmem_hold_wr_i,
    input logic acc_stall_en_i,

    // Epilogue stand-in driven by the test in place of the epilogue
    input  logic                         epi_stub_i,
    output logic                         epi_req_valid_o,
    output logic [ $bits(epi_req_t)-1:0] epi_req_o,
    input  logic                         stub_req_ready_i,
    input  logic                         stub_beat_valid_i,
    input  logic [$bits(epi_beat_t)-1:0] stub_beat_i,
    output logic                         stub_beat_ready_o,

    input  logic                          load_req_valid_i,
    output logic                          load_req_ready_o,
    input  logic [ $bits(load_req_t)-1:0] load_req_i,
    output logic [     $bits(done_t)-1:0] load_done_o,
    input  logic                          load_abort_i,
    input  logic                          store_req_valid_i,
    output logic                          store_req_ready_o,
    input  logic [$bits(store_req_t)-1:0] store_req_i,
    output logic [     $bits(done_t)-1:0] store_done_o,
    input  logic                          store_abort_i,

    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic [             3:0] m_axi_awqos,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [  AxiIdWidth-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [  AxiIdWidth-1:0] m_axi_arid,
    output logic [AxiAddrWidth-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arlock,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    output logic [             3:0] m_axi_arqos,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [  AxiIdWidth-1:0] m_axi_rid,
    input  logic [AxiDataWidth-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready
);

  tmem_wr_req_t tmem_wr_req;
  logic [DmaLanes-1:0] tmem_wr_rdy;
  logic [DmaLanes-1:0] tmem_wr_done;
  tmem_rd_req_t tmem_rd_req;
  logic [DmaLanes-1:0] tmem_rd_rdy;
  tmem_rd_rsp_t tmem_rd_rsp;
  tmem_rd_req_t tmem_epi_req;
  logic [DmaLanes-1:0] tmem_epi_rdy;
  tmem_rd_rsp_t tmem_epi_rsp;
  logic epi_req_valid;
  logic epi_req_ready;
  epi_req_t epi_req;
  logic epi_beat_valid;
  logic epi_beat_ready;
  epi_beat_t epi_beat;
  logic real_req_ready;
  logic real_beat_valid;
  epi_beat_t real_beat;

  assign epi_req_valid_o = epi_req_valid;
  assign epi_req_o = epi_req;
  assign epi_req_ready = epi_stub_i ? stub_req_ready_i : real_req_ready;
  assign epi_beat_valid = epi_stub_i ? stub_beat_valid_i : real_beat_valid;
  assign epi_beat = epi_stub_i ? epi_beat_t'(stub_beat_i) : real_beat;
  assign stub_beat_ready_o = epi_stub_i && epi_beat_ready;
  acc_seg_req_t acc_req;
  logic acc_ready;
  acc_seg_rsp_t acc_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  done_t load_done;
  done_t store_done;

  assign load_done_o  = load_done;
  assign store_done_o = store_done;

  ywm_tdma u_tdma (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_req_valid_i (load_req_valid_i),
      .load_req_ready_o (load_req_ready_o),
      .load_req_i       (load_req_t'(load_req_i)),
      .load_done_o      (load_done),
      .load_abort_i     (load_abort_i),
      .store_req_valid_i(store_req_valid_i),
      .store_req_ready_o(store_req_ready_o),
      .store_req_i      (store_req_t'(store_req_i)),
      .store_done_o     (store_done),
      .store_abort_i    (store_abort_i),
      .tmem_wr_req_o    (tmem_wr_req),
      .tmem_wr_rdy_i    (tmem_wr_rdy),
      .tmem_wr_done_i   (tmem_wr_done),
      .tmem_rd_req_o    (tmem_rd_req),
      .tmem_rd_rdy_i    (tmem_rd_rdy),
      .tmem_rd_rsp_i    (tmem_rd_rsp),
      .epi_req_valid_o  (epi_req_valid),
      .epi_req_ready_i  (epi_req_ready),
      .epi_req_o        (epi_req),
      .epi_beat_valid_i (epi_beat_valid),
      .epi_beat_ready_o (epi_beat_ready),
      .epi_beat_i       (epi_beat),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp)
  );

  ywm_epi u_epi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (epi_req_valid && !epi_stub_i),
      .req_ready_o   (real_req_ready),
      .req_i         (epi_req),
      .acc_rd_req_o  (acc_req),
      .acc_rd_ready_i(acc_ready),
      .acc_rd_rsp_i  (acc_rsp),
      .tmem_rd_req_o (tmem_epi_req),
      .tmem_rd_rdy_i (tmem_epi_rdy),
      .tmem_rd_rsp_i (tmem_epi_rsp),
      .beat_valid_o  (real_beat_valid),
      .beat_ready_i  (epi_beat_ready && !epi_stub_i),
      .beat_o        (real_beat)
  );

  if (RealTmem) begin : g_real
    ywm_tmem u_tmem (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .op_req_i     ('0),
        .op_reserved_o(),
        .op_rsp_o     (),
        .dma_wr_req_i (tmem_wr_req),
        .dma_wr_rdy_o (tmem_wr_rdy),
        .dma_wr_done_o(tmem_wr_done),
        .dma_rd_req_i (tmem_rd_req),
        .dma_rd_rdy_o (tmem_rd_rdy),
        .dma_rd_rsp_o (tmem_rd_rsp),
        .epi_rd_req_i (tmem_epi_req),
        .epi_rd_rdy_o (tmem_epi_rdy),
        .epi_rd_rsp_o (tmem_epi_rsp)
    );
  end else begin : g_model
    ywm_tdma_tb_tmem u_tmem (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .stall_en_i(tmem_stall_en_i),
        .hold_wr_i (tmem_hold_wr_i),
        .wr_req_i  (tmem_wr_req),
        .wr_rdy_o  (tmem_wr_rdy),
        .wr_done_o (tmem_wr_done),
        .rd_req_i  (tmem_rd_req),
        .rd_rdy_o  (tmem_rd_rdy),
        .rd_rsp_o  (tmem_rd_rsp),
        .epi_req_i (tmem_epi_req),
        .epi_rdy_o (tmem_epi_rdy),
        .epi_rsp_o (tmem_epi_rsp)
    );
  end

  ywm_tdma_tb_acc u_acc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .stall_en_i(acc_stall_en_i),
      .req_i     (acc_req),
      .ready_o   (acc_ready),
      .rsp_o     (acc_rsp)
  );

  // AXI PINS
  assign m_axi_awid = axi_req.aw.id;
  assign m_axi_awaddr = axi_req.aw.addr;
  assign m_axi_awlen = axi_req.aw.len;
  assign m_axi_awsize = axi_req.aw.size;
  assign m_axi_awburst = axi_req.aw.burst;
  assign m_axi_awlock = axi_req.aw.lock;
  assign m_axi_awcache = axi_req.aw.cache;
  assign m_axi_awprot = axi_req.aw.prot;
  assign m_axi_awqos = axi_req.aw.qos;
  assign m_axi_awvalid = axi_req.aw_valid;
  assign m_axi_wdata = axi_req.w.data;
  assign m_axi_wstrb = axi_req.w.strb;
  assign m_axi_wlast = axi_req.w.last;
  assign m_axi_wvalid = axi_req.w_valid;
  assign m_axi_bready = axi_req.b_ready;
  assign m_axi_arid = axi_req.ar.id;
  assign m_axi_araddr = axi_req.ar.addr;
  assign m_axi_arlen = axi_req.ar.len;
  assign m_axi_arsize = axi_req.ar.size;
  assign m_axi_arburst = axi_req.ar.burst;
  assign m_axi_arlock = axi_req.ar.lock;
  assign m_axi_arcache = axi_req.ar.cache;
  assign m_axi_arprot = axi_req.ar.prot;
  assign m_axi_arqos = axi_req.ar.qos;
  assign m_axi_arvalid = axi_req.ar_valid;
  assign m_axi_rready = axi_req.r_ready;
  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready = m_axi_wready;
  assign axi_rsp.b.id = m_axi_bid;
  assign axi_rsp.b.resp = m_axi_bresp;
  assign axi_rsp.b_valid = m_axi_bvalid;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r.id = m_axi_rid;
  assign axi_rsp.r.data = m_axi_rdata;
  assign axi_rsp.r.resp = m_axi_rresp;
  assign axi_rsp.r.last = m_axi_rlast;
  assign axi_rsp.r_valid = m_axi_rvalid;

endmodule
