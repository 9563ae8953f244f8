// Matrix multiply-accumulate engine with command port, APB registers and AXI4 tile DMA.
module ywm_top
  import ywm_pkg::*;
#(
    parameter int unsigned Rows = 8,
    parameter int unsigned Cols = 8,
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    parameter bit EnFp8Out = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // COMMAND PORT
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  logic [ CmdWidth-1:0] cmd_data_i,
    output logic [FreeWidth-1:0] cmd_free_load_o,
    output logic [FreeWidth-1:0] cmd_free_mma_o,
    output logic [FreeWidth-1:0] cmd_free_store_o,

    // APB4 TARGET
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,

    // AXI4 MANAGER
    output logic [  AxiIdWidth-1:0] m_axi_awid_o,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_awlock_o,
    output logic [             3:0] m_axi_awcache_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic [             3:0] m_axi_awqos_o,
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    input  logic [  AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    output logic [  AxiIdWidth-1:0] m_axi_arid_o,
    output logic [AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    output logic                    m_axi_arlock_o,
    output logic [             3:0] m_axi_arcache_o,
    output logic [             2:0] m_axi_arprot_o,
    output logic [             3:0] m_axi_arqos_o,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    input  logic [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,

    // INTERRUPT
    output logic irq_o
);

  `include "ywm_assert.svh"

  `YWM_STATIC_ASSERT(array_is_block_sized, Rows == BlockRows && Cols == BlockCols)

  // RESET
  logic rst_n;

  ywm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // INTERCONNECT
  logic [NumQueues-1:0][FreeWidth-1:0] cmd_free;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  logic load_req_valid;
  logic load_req_ready;
  load_req_t load_req;
  done_t load_done;
  logic store_req_valid;
  logic store_req_ready;
  store_req_t store_req;
  done_t store_done;
  logic mma_req_valid;
  logic mma_req_ready;
  mma_req_t mma_req;
  done_t mma_done;
  logic [NumQueues-1:0] queue_abort;

  bar_init_t bar_init;
  bar_arrive_t [NumQueues-1:0] bar_arrive;
  err_e [NumQueues-1:0] bar_arrive_err;
  logic [NumBarriers-1:0] bar_phase;
  logic [BarWidth-1:0] bar_select;
  bar_status_t bar_status;

  tmem_op_req_t tmem_op_req;
  logic [TmemBanks-1:0] tmem_op_reserved;
  tmem_op_rsp_t tmem_op_rsp;
  tmem_wr_req_t tmem_dma_wr_req;
  logic [DmaLanes-1:0] tmem_dma_wr_rdy;
  logic [DmaLanes-1:0] tmem_dma_wr_done;
  tmem_rd_req_t tmem_dma_rd_req;
  logic [DmaLanes-1:0] tmem_dma_rd_rdy;
  tmem_rd_rsp_t tmem_dma_rd_rsp;
  tmem_rd_req_t tmem_epi_rd_req;
  logic [DmaLanes-1:0] tmem_epi_rd_rdy;
  tmem_rd_rsp_t tmem_epi_rd_rsp;

  logic epi_req_valid;
  logic epi_req_ready;
  epi_req_t epi_req;
  logic epi_beat_valid;
  logic epi_beat_ready;
  epi_beat_t epi_beat;

  acc_blk_req_t acc_mma_rd_req;
  logic acc_mma_rd_ready;
  acc_blk_rsp_t acc_mma_rd_rsp;
  acc_blk_wr_t acc_mma_wr;
  acc_seg_req_t acc_epi_rd_req;
  logic acc_epi_rd_ready;
  acc_seg_rsp_t acc_epi_rd_rsp;

  step_t step;
  step_c_t step_c;
  step_d_t step_d;
  ywm_num_pkg::opc_out_t opc_out;

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  // APB AND COMMAND PORT
  assign apb_req.psel = psel_i;
  assign apb_req.penable = penable_i;
  assign apb_req.pwrite = pwrite_i;
  assign apb_req.paddr = paddr_i;
  assign apb_req.pwdata = pwdata_i;
  assign apb_req.pstrb = pstrb_i;
  assign apb_req.pprot = pprot_i;
  assign pready_o = apb_rsp.pready;
  assign prdata_o = apb_rsp.prdata;
  assign pslverr_o = apb_rsp.pslverr;

  assign cmd_free_load_o = cmd_free[Q_LOAD];
  assign cmd_free_mma_o = cmd_free[Q_MMA];
  assign cmd_free_store_o = cmd_free[Q_STORE];

  // UNITS
  ywm_cmd #(
      .Rows    (Rows),
      .Cols    (Cols),
      .EnSparse(EnSparse),
      .EnFp4   (EnFp4),
      .EnFp8Out(EnFp8Out)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_data_i       (cmd_data_i),
      .cmd_free_o       (cmd_free),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .load_req_valid_o (load_req_valid),
      .load_req_ready_i (load_req_ready),
      .load_req_o       (load_req),
      .load_done_i      (load_done),
      .mma_req_valid_o  (mma_req_valid),
      .mma_req_ready_i  (mma_req_ready),
      .mma_req_o        (mma_req),
      .mma_done_i       (mma_done),
      .store_req_valid_o(store_req_valid),
      .store_req_ready_i(store_req_ready),
      .store_req_o      (store_req),
      .store_done_i     (store_done),
      .abort_o          (queue_abort),
      .bar_init_o       (bar_init),
      .bar_arrive_o     (bar_arrive),
      .bar_arrive_err_i (bar_arrive_err),
      .bar_phase_i      (bar_phase),
      .bar_select_o     (bar_select),
      .bar_status_i     (bar_status),
      .irq_o            (irq_o)
  );

  ywm_bar u_bar (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .init_i      (bar_init),
      .arrive_i    (bar_arrive),
      .arrive_err_o(bar_arrive_err),
      .phase_o     (bar_phase),
      .select_i    (bar_select),
      .status_o    (bar_status)
  );

  ywm_tdma u_tdma (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .load_req_valid_i (load_req_valid),
      .load_req_ready_o (load_req_ready),
      .load_req_i       (load_req),
      .load_done_o      (load_done),
      .load_abort_i     (queue_abort[Q_LOAD]),
      .store_req_valid_i(store_req_valid),
      .store_req_ready_o(store_req_ready),
      .store_req_i      (store_req),
      .store_done_o     (store_done),
      .store_abort_i    (queue_abort[Q_STORE]),
      .tmem_wr_req_o    (tmem_dma_wr_req),
      .tmem_wr_rdy_i    (tmem_dma_wr_rdy),
      .tmem_wr_done_i   (tmem_dma_wr_done),
      .tmem_rd_req_o    (tmem_dma_rd_req),
      .tmem_rd_rdy_i    (tmem_dma_rd_rdy),
      .tmem_rd_rsp_i    (tmem_dma_rd_rsp),
      .epi_req_valid_o  (epi_req_valid),
      .epi_req_ready_i  (epi_req_ready),
      .epi_req_o        (epi_req),
      .epi_beat_valid_i (epi_beat_valid),
      .epi_beat_ready_o (epi_beat_ready),
      .epi_beat_i       (epi_beat),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp)
  );

  ywm_tmem u_tmem (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .op_req_i     (tmem_op_req),
      .op_reserved_o(tmem_op_reserved),
      .op_rsp_o     (tmem_op_rsp),
      .dma_wr_req_i (tmem_dma_wr_req),
      .dma_wr_rdy_o (tmem_dma_wr_rdy),
      .dma_wr_done_o(tmem_dma_wr_done),
      .dma_rd_req_i (tmem_dma_rd_req),
      .dma_rd_rdy_o (tmem_dma_rd_rdy),
      .dma_rd_rsp_o (tmem_dma_rd_rsp),
      .epi_rd_req_i (tmem_epi_rd_req),
      .epi_rd_rdy_o (tmem_epi_rd_rdy),
      .epi_rd_rsp_o (tmem_epi_rd_rsp)
  );

  ywm_seq #(
      .EnSparse(EnSparse),
      .EnFp4   (EnFp4)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .mma_req_valid_i(mma_req_valid),
      .mma_req_ready_o(mma_req_ready),
      .mma_req_i      (mma_req),
      .mma_done_o     (mma_done),
      .mma_abort_i    (queue_abort[Q_MMA]),
      .op_req_o       (tmem_op_req),
      .op_reserved_i  (tmem_op_reserved),
      .op_rsp_i       (tmem_op_rsp),
      .step_o         (step),
      .step_c_o       (step_c),
      .step_d_i       (step_d),
      .acc_rd_req_o   (acc_mma_rd_req),
      .acc_rd_ready_i (acc_mma_rd_ready),
      .acc_rd_rsp_i   (acc_mma_rd_rsp),
      .acc_wr_o       (acc_mma_wr)
  );

  ywm_opc #(
      .EnSparse(EnSparse),
      .EnFp4   (EnFp4)
  ) u_opc (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .step_i(step),
      .opc_o (opc_out)
  );

  ywm_dot_array #(
      .Rows    (Rows),
      .Cols    (Cols),
      .EnSparse(EnSparse),
      .EnFp4   (EnFp4)
  ) u_dot_array (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .step_valid_i    (opc_out.valid),
      .step_err_i      (opc_out.err),
      .step_err_row_i  (opc_out.err_row),
      .step_err_group_i(opc_out.err_group),
      .mode_i          (opc_out.mode),
      .tag_i           (opc_out.tag),
      .a_i             (opc_out.a),
      .select_i        (opc_out.select),
      .a_scale_i       (opc_out.a_scale),
      .b_i             (opc_out.b),
      .b_scale_i       (opc_out.b_scale),
      .c_valid_i       (step_c.valid),
      .c_zero_i        (step_c.zero),
      .c_i             (step_c.data),
      .d_valid_o       (step_d.valid),
      .d_err_o         (step_d.err),
      .d_err_row_o     (step_d.err_row),
      .d_err_group_o   (step_d.err_group),
      .d_tag_o         (step_d.tag),
      .d_o             (step_d.data)
  );

  ywm_acc u_acc (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .mma_rd_req_i  (acc_mma_rd_req),
      .mma_rd_ready_o(acc_mma_rd_ready),
      .mma_rd_rsp_o  (acc_mma_rd_rsp),
      .mma_wr_i      (acc_mma_wr),
      .epi_rd_req_i  (acc_epi_rd_req),
      .epi_rd_ready_o(acc_epi_rd_ready),
      .epi_rd_rsp_o  (acc_epi_rd_rsp)
  );

  ywm_epi #(
      .EnFp8Out(EnFp8Out)
  ) u_epi (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .req_valid_i   (epi_req_valid),
      .req_ready_o   (epi_req_ready),
      .req_i         (epi_req),
      .acc_rd_req_o  (acc_epi_rd_req),
      .acc_rd_ready_i(acc_epi_rd_ready),
      .acc_rd_rsp_i  (acc_epi_rd_rsp),
      .tmem_rd_req_o (tmem_epi_rd_req),
      .tmem_rd_rdy_i (tmem_epi_rd_rdy),
      .tmem_rd_rsp_i (tmem_epi_rd_rsp),
      .beat_valid_o  (epi_beat_valid),
      .beat_ready_i  (epi_beat_ready),
      .beat_o        (epi_beat)
  );

  // AXI PORTS
  assign m_axi_awid_o = axi_req.aw.id;
  assign m_axi_awaddr_o = axi_req.aw.addr;
  assign m_axi_awlen_o = axi_req.aw.len;
  assign m_axi_awsize_o = axi_req.aw.size;
  assign m_axi_awburst_o = axi_req.aw.burst;
  assign m_axi_awlock_o = axi_req.aw.lock;
  assign m_axi_awcache_o = axi_req.aw.cache;
  assign m_axi_awprot_o = axi_req.aw.prot;
  assign m_axi_awqos_o = axi_req.aw.qos;
  assign m_axi_awvalid_o = axi_req.aw_valid;
  assign m_axi_wdata_o = axi_req.w.data;
  assign m_axi_wstrb_o = axi_req.w.strb;
  assign m_axi_wlast_o = axi_req.w.last;
  assign m_axi_wvalid_o = axi_req.w_valid;
  assign m_axi_bready_o = axi_req.b_ready;
  assign m_axi_arid_o = axi_req.ar.id;
  assign m_axi_araddr_o = axi_req.ar.addr;
  assign m_axi_arlen_o = axi_req.ar.len;
  assign m_axi_arsize_o = axi_req.ar.size;
  assign m_axi_arburst_o = axi_req.ar.burst;
  assign m_axi_arlock_o = axi_req.ar.lock;
  assign m_axi_arcache_o = axi_req.ar.cache;
  assign m_axi_arprot_o = axi_req.ar.prot;
  assign m_axi_arqos_o = axi_req.ar.qos;
  assign m_axi_arvalid_o = axi_req.ar_valid;
  assign m_axi_rready_o = axi_req.r_ready;

  assign axi_rsp.aw_ready = m_axi_awready_i;
  assign axi_rsp.w_ready = m_axi_wready_i;
  assign axi_rsp.b.id = m_axi_bid_i;
  assign axi_rsp.b.resp = m_axi_bresp_i;
  assign axi_rsp.b_valid = m_axi_bvalid_i;
  assign axi_rsp.ar_ready = m_axi_arready_i;
  assign axi_rsp.r.id = m_axi_rid_i;
  assign axi_rsp.r.data = m_axi_rdata_i;
  assign axi_rsp.r.resp = m_axi_rresp_i;
  assign axi_rsp.r.last = m_axi_rlast_i;
  assign axi_rsp.r_valid = m_axi_rvalid_i;

  // PORT CHECKS
  `YWM_ASSERT_HANDSHAKE(aw_hs, m_axi_awvalid_o, m_axi_awready_i, axi_req.aw)
  `YWM_ASSERT_HANDSHAKE(w_hs, m_axi_wvalid_o, m_axi_wready_i, axi_req.w)
  `YWM_ASSERT_HANDSHAKE(ar_hs, m_axi_arvalid_o, m_axi_arready_i, axi_req.ar)
  // Checked from the second cycle of reset, because the flops hold their
  // random initial state until the first clock edge in simulation.
  `YWM_ASSERT(no_axi_in_reset,
              (!rst_n ##1 !rst_n) |-> !(m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o),
              clk_i, 1'b1)
  `YWM_ASSERT(no_cmd_in_reset, (!rst_n ##1 !rst_n) |-> !cmd_ready_o && !pready_o, clk_i, 1'b1)

endmodule
