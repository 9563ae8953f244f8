// Command unit with its barriers and reset synchronizer, as the top connects them.
module ywm_cmd_tb
  import ywm_pkg::*;
#(
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    parameter bit EnFp8Out = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   cmd_valid_i,
    output logic                   cmd_ready_o,
    input  logic [   CmdWidth-1:0] cmd_data_i,
    output logic [3*FreeWidth-1:0] cmd_free_o,

    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [ApbDataWidth-1:0] apb_pwdata,
    input  logic [             3:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic                    apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic                    apb_pslverr,

    output logic                       load_req_valid_o,
    input  logic                       load_req_ready_i,
    output load_req_t                  load_req_o,
    input  done_t                      load_done_i,
    output logic                       mma_req_valid_o,
    input  logic                       mma_req_ready_i,
    output mma_req_t                   mma_req_o,
    input  done_t                      mma_done_i,
    output logic                       store_req_valid_o,
    input  logic                       store_req_ready_i,
    output store_req_t                 store_req_o,
    input  done_t                      store_done_i,
    output logic       [NumQueues-1:0] abort_o,
    output logic                       irq_o,

    // observation only
    output logic [          NumBarriers-1:0] bar_phase_o,
    output logic [3*$bits(bar_arrive_t)-1:0] bar_arrive_o,
    output logic [       3*$bits(err_e)-1:0] bar_arrive_err_o,
    output logic                             rst_sync_no
);

  logic rst_n;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  bar_init_t bar_init;
  bar_arrive_t [NumQueues-1:0] bar_arrive;
  err_e [NumQueues-1:0] bar_arrive_err;
  logic [NumBarriers-1:0] bar_phase;
  logic [BarWidth-1:0] bar_select;
  bar_status_t bar_status;

  ywm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign apb_req.psel = apb_psel;
  assign apb_req.penable = apb_penable;
  assign apb_req.pwrite = apb_pwrite;
  assign apb_req.paddr = apb_paddr;
  assign apb_req.pwdata = apb_pwdata;
  assign apb_req.pstrb = apb_pstrb;
  assign apb_req.pprot = apb_pprot;
  assign apb_pready = apb_rsp.pready;
  assign apb_prdata = apb_rsp.prdata;
  assign apb_pslverr = apb_rsp.pslverr;

  ywm_cmd #(
      .EnSparse(EnSparse),
      .EnFp4   (EnFp4),
      .EnFp8Out(EnFp8Out)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_data_i       (cmd_data_i),
      .cmd_free_o       (cmd_free_o),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .load_req_valid_o (load_req_valid_o),
      .load_req_ready_i (load_req_ready_i),
      .load_req_o       (load_req_o),
      .load_done_i      (load_done_i),
      .mma_req_valid_o  (mma_req_valid_o),
      .mma_req_ready_i  (mma_req_ready_i),
      .mma_req_o        (mma_req_o),
      .mma_done_i       (mma_done_i),
      .store_req_valid_o(store_req_valid_o),
      .store_req_ready_i(store_req_ready_i),
      .store_req_o      (store_req_o),
      .store_done_i     (store_done_i),
      .abort_o          (abort_o),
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

  assign bar_phase_o = bar_phase;
  assign bar_arrive_o = bar_arrive;
  assign bar_arrive_err_o = bar_arrive_err;
  assign rst_sync_no = rst_n;

endmodule
