// Behavioural accumulator segment read port with random ready.
module ywm_tdma_tb_acc
  import ywm_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         stall_en_i,
    input  acc_seg_req_t req_i,
    output logic         ready_o,
    output acc_seg_rsp_t rsp_o
);

  localparam int unsigned SegsPerRow = AccCols / AccSegWords;

  logic [AccSegWords*AccWordWidth-1:0] mem[AccTiles*AccRows*SegsPerRow];
  logic [15:0] lfsr_q;
  acc_seg_rsp_t pipe_q, out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lfsr_q <= 16'hBEEF;
    else lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
  end

  assign ready_o = !(stall_en_i && lfsr_q[0] && lfsr_q[3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
      out_q  <= '0;
    end else begin
      pipe_q.valid <= req_i.valid && ready_o;
      pipe_q.data <= mem[{req_i.tile, req_i.row, req_i.seg}];
      out_q <= pipe_q;
    end
  end

  assign rsp_o = out_q;

endmodule
