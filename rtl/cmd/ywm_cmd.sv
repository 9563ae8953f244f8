// Command unit: command port, three queues, engine requests, registers and interrupt.
module ywm_cmd
  import ywm_pkg::*;
#(
    parameter int unsigned Rows = 8,
    parameter int unsigned Cols = 8,
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    parameter bit EnFp8Out = 1'b1,
    // Entries per queue and barriers tracked, reduced for layout only
    parameter int unsigned Depth = QueueDepth,
    parameter int unsigned Barriers = NumBarriers
) (
    input logic clk_i,
    input logic rst_ni,

    // COMMAND PORT
    input  logic                                cmd_valid_i,
    output logic                                cmd_ready_o,
    input  logic [ CmdWidth-1:0]                cmd_data_i,
    output logic [NumQueues-1:0][FreeWidth-1:0] cmd_free_o,

    // APB4 TARGET
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // ENGINES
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

    // BARRIERS
    output bar_init_t                     bar_init_o,
    output bar_arrive_t [  NumQueues-1:0] bar_arrive_o,
    input  err_e        [  NumQueues-1:0] bar_arrive_err_i,
    input  logic        [NumBarriers-1:0] bar_phase_i,
    output logic        [   BarWidth-1:0] bar_select_o,
    input  bar_status_t                   bar_status_i,

    // INTERRUPT
    output logic irq_o
);

  `include "ywm_assert.svh"

  // ROUTING
  cmd_t   cmd_in;
  queue_e route;

  assign cmd_in = cmd_t'(cmd_data_i);

  always_comb begin
    unique case (cmd_in.hdr.opcode)
      OP_LOAD: route = Q_LOAD;
      OP_MMA: route = Q_MMA;
      OP_STORE, OP_STORE_ACC: route = Q_STORE;
      default: route = cmd_in.hdr.qsel == Q_RSVD ? Q_LOAD : cmd_in.hdr.qsel;
    endcase
  end

  // QUEUES
  logic [NumQueues-1:0] full;
  logic [NumQueues-1:0] push;
  cmd_t push_cmd;
  logic [NumQueues-1:0][FreeWidth-1:0] queue_free;
  logic [NumQueues-1:0] req_valid;
  logic [NumQueues-1:0] req_ready;
  logic [NumQueues-1:0][SlotWidth-1:0] req_slot;
  cmd_t [NumQueues-1:0] req_cmd;
  // The MMA queue has no tensor table and only the store queue resolves an amax entry.
  /* verilator lint_off UNUSEDSIGNAL */
  tensor_desc_t [NumQueues-1:0] req_tensor;
  tensor_desc_t [NumQueues-1:0] req_amax;
  /* verilator lint_on UNUSEDSIGNAL */
  done_t [NumQueues-1:0] done;
  logic [NumQueues-1:0] init_req;
  logic [NumQueues-1:0] init_gnt;
  bar_init_t [NumQueues-1:0] init;
  logic [NumQueues-1:0][31:0] wdog_limit;
  logic [NumQueues-1:0] halt_clear;
  logic [NumQueues-1:0] halted;
  logic [NumQueues-1:0] empty;
  logic [NumQueues-1:0] head_waiting;
  logic [NumQueues-1:0][SlotWidth-1:0] disp_ptr;
  logic [NumQueues-1:0][SlotWidth-1:0] ret_ptr;
  logic [NumQueues-1:0][FreeWidth-1:0] occupancy;
  logic [NumQueues-1:0][31:0] retired;
  logic [NumQueues-1:0] retire_irq;
  logic [NumQueues-1:0] went_empty;
  logic [NumQueues-1:0] log_valid;
  logic [NumQueues-1:0][31:0] log_seq;
  opcode_e [NumQueues-1:0] log_opcode;
  err_e [NumQueues-1:0] log_err;
  logic [NumQueues-1:0][AxiAddrWidth-1:0] log_detail;
  logic [Barriers-1:0] initialized_q;
  logic [NumBarriers-1:0] wait_ready;
  logic [3:0] full_by_route;  // route never names queue 3

  assign full_by_route = {1'b1, full};

  // PORT REGISTER
  // Ready is a register, so it cannot refuse a command by the queue it names.
  // A command accepted for a full queue waits here with ready low, and every
  // other command goes straight into its queue at the accepting edge.
  logic   cmd_ready_q;
  logic   hold_valid_q;
  logic   hold_valid_d;
  queue_e hold_route_q;
  cmd_t   hold_cmd_q;
  logic   accept;

  assign accept = cmd_valid_i && cmd_ready_q;
  assign hold_valid_d = hold_valid_q ? full_by_route[hold_route_q] : accept && full_by_route[route];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ready_q  <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_route_q <= Q_LOAD;
    end else begin
      cmd_ready_q  <= !hold_valid_d;
      hold_valid_q <= hold_valid_d;
      if (accept) hold_route_q <= route;
    end
  end

  // The held command is payload, read only while it is valid.
  always_ff @(posedge clk_i) begin
    if (accept && full_by_route[route]) hold_cmd_q <= cmd_in;
  end

  assign cmd_ready_o = cmd_ready_q;
  assign push_cmd = hold_valid_q ? hold_cmd_q : cmd_in;

  // A held command is counted against its queue, which then has at most one
  // entry free, so its count reads 0 until the command is in.
  for (genvar q = 0; q < NumQueues; q++) begin : g_free
    assign cmd_free_o[q] = hold_valid_q && hold_route_q == queue_e'(q) ? '0 : queue_free[q];

    `YWM_ASSERT(held_queue_has_no_room,
                hold_valid_q && hold_route_q == queue_e'(q) |-> queue_free[q] <= FreeWidth'(1))
  end

  assign done[Q_LOAD] = load_done_i;
  assign done[Q_MMA] = mma_done_i;
  assign done[Q_STORE] = store_done_i;
  assign req_ready[Q_LOAD] = load_req_ready_i;
  assign req_ready[Q_MMA] = mma_req_ready_i;
  assign req_ready[Q_STORE] = store_req_ready_i;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    assign push[q] = !full[q] &&
        (hold_valid_q ? hold_route_q == queue_e'(q) : accept && route == queue_e'(q));

    ywm_cmd_queue #(
        .Queue   (queue_e'(q)),
        .EnSparse(EnSparse),
        .EnFp4   (EnFp4),
        .EnFp8Out(EnFp8Out),
        .Depth   (Depth)
    ) u_queue (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .push_i           (push[q]),
        .push_cmd_i       (push_cmd),
        .full_o           (full[q]),
        .free_o           (queue_free[q]),
        .req_valid_o      (req_valid[q]),
        .req_ready_i      (req_ready[q]),
        .req_slot_o       (req_slot[q]),
        .req_cmd_o        (req_cmd[q]),
        .req_tensor_o     (req_tensor[q]),
        .req_amax_tensor_o(req_amax[q]),
        .done_i           (done[q]),
        .abort_o          (abort_o[q]),
        .init_req_o       (init_req[q]),
        .init_gnt_i       (init_gnt[q]),
        .init_o           (init[q]),
        .arrive_o         (bar_arrive_o[q]),
        .arrive_err_i     (bar_arrive_err_i[q]),
        .phase_i          (bar_phase_i),
        .initialized_i    (wait_ready),
        .wdog_limit_i     (wdog_limit[q]),
        .halt_clear_i     (halt_clear[q]),
        .halted_o         (halted[q]),
        .empty_o          (empty[q]),
        .head_waiting_o   (head_waiting[q]),
        .disp_ptr_o       (disp_ptr[q]),
        .ret_ptr_o        (ret_ptr[q]),
        .occupancy_o      (occupancy[q]),
        .retired_o        (retired[q]),
        .retire_irq_o     (retire_irq[q]),
        .went_empty_o     (went_empty[q]),
        .log_valid_o      (log_valid[q]),
        .log_seq_o        (log_seq[q]),
        .log_opcode_o     (log_opcode[q]),
        .log_err_o        (log_err[q]),
        .log_detail_o     (log_detail[q])
    );
  end

  // BARRIER INIT
  // One INIT per cycle is granted, the load queue first.
  bar_init_t init_granted;
  bar_init_t bar_init_q;

  always_comb begin
    init_gnt = '0;
    init_granted = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (init_req[q]) begin
        init_gnt = '0;
        init_gnt[q] = 1'b1;
      end
    end
    for (int q = 0; q < NumQueues; q++) begin
      if (init[q].valid) init_granted = init[q];
    end
  end

  // The INIT goes to the barriers from a register, like the arrivals.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_init_q <= '0;
    end else begin
      bar_init_q <= init_granted;
    end
  end

  assign bar_init_o = bar_init_q;

  // The barriers give only the phase vector, so initialized is tracked here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      initialized_q <= '0;
    end else begin
      for (int b = 0; b < Barriers; b++) begin
        if (bar_init_q.valid && 32'(bar_init_q.bar) == b) initialized_q[b] <= 1'b1;
      end
    end
  end

  // A wait on the barrier that the INIT register names is held for that
  // cycle, because the phase vector still shows the state before the INIT.
  always_comb begin
    wait_ready = NumBarriers'(initialized_q);
    if (bar_init_q.valid) wait_ready[bar_init_q.bar] = 1'b0;
  end

  // LOAD REQUEST
  // Payload views: each command kind reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  copy_payload_t load_copy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign load_copy = copy_payload_t'(req_cmd[Q_LOAD].payload);
  assign load_req_valid_o = req_valid[Q_LOAD];
  assign load_req_o.slot = req_slot[Q_LOAD];
  assign load_req_o.tensor = req_tensor[Q_LOAD];
  assign load_req_o.box.start = load_copy.box_start;
  assign load_req_o.box.size = load_copy.box_size;
  assign load_req_o.tmem = load_copy.tmem;

  // MMA REQUEST
  // Payload views: each command kind reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  mma_payload_t mma_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mma_cmd = mma_payload_t'(req_cmd[Q_MMA].payload);
  assign mma_req_valid_o = req_valid[Q_MMA];
  assign mma_req_o.slot = req_slot[Q_MMA];
  assign mma_req_o.a_fmt = mma_cmd.a_fmt;
  assign mma_req_o.b_fmt = mma_cmd.b_fmt;
  assign mma_req_o.k = mma_cmd.k;
  assign mma_req_o.n_blocks_m1 = mma_cmd.n_blocks_m1;
  assign mma_req_o.col_block = mma_cmd.col_block;
  assign mma_req_o.tile = mma_cmd.tile;
  assign mma_req_o.c_zero = mma_cmd.c_zero;
  assign mma_req_o.sparse = mma_cmd.sparse;
  assign mma_req_o.a = mma_cmd.a;
  assign mma_req_o.b = mma_cmd.b;
  assign mma_req_o.meta = mma_cmd.meta;
  assign mma_req_o.scale_a = mma_cmd.scale_a;
  assign mma_req_o.scale_b = mma_cmd.scale_b;

  // STORE REQUEST
  // Payload views: each command kind reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  copy_payload_t store_copy;
  store_acc_payload_t store_acc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic store_from_acc;

  assign store_copy = copy_payload_t'(req_cmd[Q_STORE].payload);
  assign store_acc = store_acc_payload_t'(req_cmd[Q_STORE].payload);
  assign store_from_acc = req_cmd[Q_STORE].hdr.opcode == OP_STORE_ACC;
  assign store_req_valid_o = req_valid[Q_STORE];

  always_comb begin
    store_req_o = '0;
    store_req_o.slot = req_slot[Q_STORE];
    store_req_o.from_acc = store_from_acc;
    store_req_o.tensor = req_tensor[Q_STORE];
    if (store_from_acc) begin
      store_req_o.box.start = store_acc.box_start;
      store_req_o.box.size[0] = BoxSizeWidth'({store_acc.n_blocks_m1, 3'b000}) + BoxSizeWidth'(8);
      store_req_o.box.size[1] = BoxSizeWidth'(AccRows);
      store_req_o.box.size[2] = BoxSizeWidth'(1);
      store_req_o.box.size[3] = BoxSizeWidth'(1);
      store_req_o.epi.tile = store_acc.tile;
      store_req_o.epi.col_block = store_acc.col_block;
      store_req_o.epi.n_blocks_m1 = store_acc.n_blocks_m1;
      store_req_o.epi.out_fmt = store_acc.out_fmt;
      store_req_o.epi.relu = store_acc.relu;
      store_req_o.epi.scale_en = store_acc.scale_en;
      store_req_o.epi.bias_en = store_acc.bias_en;
      store_req_o.epi.scale_base = store_acc.scale_base;
      store_req_o.epi.bias_base = store_acc.bias_base;
      store_req_o.epi.amax_en = store_acc.amax_en;
      store_req_o.epi.acc_int = store_acc.acc_int;
      store_req_o.amax_tensor = req_amax[Q_STORE];
      store_req_o.amax_start = store_acc.amax_start;
    end else begin
      store_req_o.box.start = store_copy.box_start;
      store_req_o.box.size = store_copy.box_size;
      store_req_o.tmem = store_copy.tmem;
    end
  end

  // ERROR LOG
  logic log_pop;
  logic [4:0] log_count;
  logic [15:0] log_overflow;
  logic [1:0] head_queue;
  logic [31:0] head_seq;
  logic [3:0] head_opcode;
  logic [4:0] head_err;
  logic [AxiAddrWidth-1:0] head_detail;

  ywm_cmd_errlog u_errlog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (log_valid),
      .seq_i        (log_seq),
      .opcode_i     (log_opcode),
      .err_i        (log_err),
      .detail_i     (log_detail),
      .pop_i        (log_pop),
      .count_o      (log_count),
      .overflow_o   (log_overflow),
      .head_queue_o (head_queue),
      .head_seq_o   (head_seq),
      .head_opcode_o(head_opcode),
      .head_err_o   (head_err),
      .head_detail_o(head_detail)
  );

  // REGISTERS
  ywm_cmd_regs #(
      .Rows    (Rows),
      .Cols    (Cols),
      .EnSparse(EnSparse),
      .EnFp4   (EnFp4),
      .EnFp8Out(EnFp8Out)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .halted_i      (halted),
      .empty_i       (empty),
      .head_waiting_i(head_waiting),
      .free_i        (cmd_free_o),
      .retired_i     (retired),
      .disp_ptr_i    (disp_ptr),
      .ret_ptr_i     (ret_ptr),
      .occupancy_i   (occupancy),
      .wdog_limit_o  (wdog_limit),
      .halt_clear_o  (halt_clear),
      .err_event_i   (|log_valid),
      .retire_irq_i  (retire_irq),
      .went_empty_i  (went_empty),
      .irq_o         (irq_o),
      .log_count_i   (log_count),
      .log_overflow_i(log_overflow),
      .log_queue_i   (head_queue),
      .log_seq_i     (head_seq),
      .log_opcode_i  (head_opcode),
      .log_err_i     (head_err),
      .log_detail_i  (head_detail),
      .log_pop_o     (log_pop),
      .bar_phase_i   (bar_phase_i),
      .bar_select_o  (bar_select_o),
      .bar_status_i  (bar_status_i)
  );

  // CHECKS
  `YWM_STATIC_ASSERT(barriers_in_range, Barriers >= 1 && Barriers <= NumBarriers)
  // Checked from the second cycle of reset, because the ready register holds its
  // random initial state until the first clock edge in simulation.
  `YWM_ASSERT(ready_low_in_reset, (!rst_ni ##1 !rst_ni) |-> !cmd_ready_o, clk_i, 1'b1)
  `YWM_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `YWM_ASSERT_HANDSHAKE(cmd_port, cmd_valid_i, cmd_ready_o, cmd_data_i)
  `YWM_ASSERT(no_accept_while_held, hold_valid_q |-> !cmd_ready_o)
  `YWM_ASSERT(held_command_enters, hold_valid_q && !full_by_route[hold_route_q] |-> |push)
  `YWM_ASSERT_ONEHOT0(one_init_grant, init_gnt)
  `YWM_ASSERT_ONEHOT0(one_push, push)
  `YWM_ASSERT(load_done_in_load_queue, load_done_i.valid |-> !$isunknown(load_done_i.slot))
  `YWM_ASSERT(store_done_known, store_done_i.valid |-> !$isunknown(store_done_i.slot))
  `YWM_ASSERT(mma_done_known, mma_done_i.valid |-> !$isunknown(mma_done_i.slot))

endmodule
