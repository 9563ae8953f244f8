// Error log FIFO taking up to one fault per queue per cycle, with an overflow count.
module ywm_cmd_errlog
  import ywm_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic    [   NumQueues-1:0]                   push_i,
    input  logic    [   NumQueues-1:0][            31:0] seq_i,
    input  opcode_e [   NumQueues-1:0]                   opcode_i,
    input  err_e    [   NumQueues-1:0]                   err_i,
    input  logic    [   NumQueues-1:0][AxiAddrWidth-1:0] detail_i,
    input  logic                                         pop_i,
    output logic    [             4:0]                   count_o,
    output logic    [            15:0]                   overflow_o,
    output logic    [             1:0]                   head_queue_o,
    output logic    [            31:0]                   head_seq_o,
    output logic    [             3:0]                   head_opcode_o,
    output logic    [             4:0]                   head_err_o,
    output logic    [AxiAddrWidth-1:0]                   head_detail_o
);

  `include "ywm_assert.svh"

  localparam int unsigned IdxWidth = $clog2(ErrLogDepth);

  typedef struct packed {
    logic [1:0] queue_id;
    logic [31:0] seq;
    logic [3:0] opcode;
    logic [4:0] err;
    logic [AxiAddrWidth-1:0] detail;
  } log_entry_t;

  log_entry_t [ErrLogDepth-1:0] entry_q;
  logic [IdxWidth-1:0] rd_idx_q;
  logic [IdxWidth-1:0] wr_idx_q;
  logic [4:0] count_q;
  logic [15:0] overflow_q;

  // PUSH IN QUEUE ORDER
  // Room is counted before this cycle's pop, so a full log drops a fault
  // even when an entry is popped in the same cycle.
  logic [NumQueues-1:0] accept;
  logic [NumQueues-1:0][IdxWidth-1:0] slot;
  logic [2:0] accepted;
  logic [2:0] dropped;

  always_comb begin
    logic [4:0] used;
    used = count_q;
    accepted = '0;
    dropped = '0;
    for (int q = 0; q < NumQueues; q++) begin
      slot[q]   = wr_idx_q + IdxWidth'(accepted);
      accept[q] = push_i[q] && used < 5'(ErrLogDepth);
      if (accept[q]) begin
        used = used + 5'd1;
        accepted = accepted + 3'd1;
      end else if (push_i[q]) begin
        dropped = dropped + 3'd1;
      end
    end
  end

  logic pop;
  assign pop = pop_i && count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      rd_idx_q <= '0;
      wr_idx_q <= '0;
      count_q <= '0;
      overflow_q <= '0;
    end else begin
      for (int i = 0; i < ErrLogDepth; i++) begin
        for (int q = 0; q < NumQueues; q++) begin
          if (accept[q] && 32'(slot[q]) == i) begin
            entry_q[i].queue_id <= 2'(q);
            entry_q[i].seq <= seq_i[q];
            entry_q[i].opcode <= opcode_i[q];
            entry_q[i].err <= err_i[q];
            entry_q[i].detail <= detail_i[q];
          end
        end
      end
      wr_idx_q <= wr_idx_q + IdxWidth'(accepted);
      rd_idx_q <= rd_idx_q + IdxWidth'(pop);
      count_q  <= count_q + 5'(accepted) - 5'(pop);
      if (32'(overflow_q) + 32'(dropped) > 32'hFFFF) begin
        overflow_q <= 16'hFFFF;
      end else begin
        overflow_q <= overflow_q + 16'(dropped);
      end
    end
  end

  // OLDEST ENTRY
  log_entry_t head;
  assign head = count_q != '0 ? entry_q[rd_idx_q] : '0;
  assign count_o = count_q;
  assign overflow_o = overflow_q;
  assign head_queue_o = head.queue_id;
  assign head_seq_o = head.seq;
  assign head_opcode_o = head.opcode;
  assign head_err_o = head.err;
  assign head_detail_o = head.detail;

  // CHECKS
  `YWM_ASSERT(count_in_range, count_q <= 5'(ErrLogDepth))
  `YWM_ASSERT(indices_match_count, IdxWidth'(wr_idx_q - rd_idx_q) == count_q[IdxWidth-1:0])
  `YWM_ASSERT(overflow_only_when_full, |dropped |-> count_q + 5'(accepted) == 5'(ErrLogDepth))

endmodule
