// One in-order command queue with dispatch, retirement, watchdog and fault handling.
module ywm_cmd_queue
  import ywm_pkg::*;
#(
    parameter queue_e Queue = Q_LOAD,
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    parameter bit EnFp8Out = 1'b1,
    parameter int unsigned Depth = QueueDepth  // reduced for layout only
) (
    input logic clk_i,
    input logic rst_ni,

    // ACCEPT
    input  logic                 push_i,
    input  cmd_t                 push_cmd_i,
    output logic                 full_o,
    output logic [FreeWidth-1:0] free_o,

    // ENGINE
    output logic                         req_valid_o,
    input  logic                         req_ready_i,
    output logic         [SlotWidth-1:0] req_slot_o,
    output cmd_t                         req_cmd_o,
    output tensor_desc_t                 req_tensor_o,
    output tensor_desc_t                 req_amax_tensor_o,
    // Only the load queue keeps the byte count of a completion.
    /* verilator lint_off UNUSEDSIGNAL */
    input  done_t                        done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         abort_o,

    // BARRIERS
    output logic                          init_req_o,
    input  logic                          init_gnt_i,
    output bar_init_t                     init_o,
    output bar_arrive_t                   arrive_o,
    input  err_e                          arrive_err_i,
    input  logic        [NumBarriers-1:0] phase_i,
    input  logic        [NumBarriers-1:0] initialized_i,

    // CONTROL AND STATUS
    input  logic [         31:0] wdog_limit_i,
    input  logic                 halt_clear_i,
    output logic                 halted_o,
    output logic                 empty_o,
    output logic                 head_waiting_o,
    output logic [SlotWidth-1:0] disp_ptr_o,
    output logic [SlotWidth-1:0] ret_ptr_o,
    output logic [FreeWidth-1:0] occupancy_o,
    output logic [         31:0] retired_o,
    output logic                 retire_irq_o,
    output logic                 went_empty_o,

    // ERROR LOG
    output logic                       log_valid_o,
    output logic    [            31:0] log_seq_o,
    output opcode_e                    log_opcode_o,
    output err_e                       log_err_o,
    output logic    [AxiAddrWidth-1:0] log_detail_o
);

  `include "ywm_assert.svh"

  localparam bit HasTable = Queue != Q_MMA;
  localparam bit HasAcc = Queue == Q_STORE;
  localparam bit HasBytes = Queue == Q_LOAD;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned PtrWidth = IndexWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  // STORAGE AND ENTRY STATE
  cmd_t [Depth-1:0] entry_q;
  logic [Depth-1:0] dispatched_q;  // left the dispatch stage
  logic [Depth-1:0] in_engine_q;  // handed to the engine, done not yet in
  logic [Depth-1:0] done_q;
  logic [Depth-1:0] cancel_q;
  err_e [Depth-1:0] err_q;
  logic [Depth-1:0][AxiAddrWidth-1:0] detail_q;
  logic [Depth-1:0][31:0] bytes_q;

  ptr_t wr_ptr_q;
  ptr_t fetch_ptr_q;
  ptr_t disp_ptr_q;
  ptr_t ret_ptr_q;
  ptr_t occupancy;

  logic halted_q;
  logic fault_pending_q;
  logic clear_req_q;
  logic [FreeWidth-1:0] outstanding_q;
  logic [31:0] retired_q;
  logic [31:0] wdog_count_q;
  logic stop;

  logic [IndexWidth-1:0] done_slot;

  assign done_slot = done_i.slot[IndexWidth-1:0];
  assign occupancy = wr_ptr_q - ret_ptr_q;
  assign full_o = occupancy[IndexWidth];
  assign free_o = FreeWidth'(Depth) - FreeWidth'(occupancy);
  assign stop = halted_q || fault_pending_q;

  // VALIDATION PIPELINE
  logic s1_valid_q, s2_valid_q, s3_valid_q, d_valid_q;
  logic [IndexWidth-1:0] s1_slot_q, s2_slot_q, s3_slot_q, d_slot_q;
  cmd_t s1_cmd_q, s2_cmd_q, s3_cmd_q, d_cmd_q;
  logic d_leave;
  logic s3_move, s2_move, s1_move, fetch;

  assign s3_move = s3_valid_q && (!d_valid_q || d_leave);
  assign s2_move = s2_valid_q && (!s3_valid_q || s3_move);
  assign s1_move = s1_valid_q && (!s2_valid_q || s2_move);
  assign fetch   = fetch_ptr_q != wr_ptr_q && (!s1_valid_q || s1_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      d_valid_q  <= 1'b0;
    end else begin
      s1_valid_q <= fetch || (s1_valid_q && !s1_move);
      s2_valid_q <= s1_move || (s2_valid_q && !s2_move);
      s3_valid_q <= s2_move || (s3_valid_q && !s3_move);
      d_valid_q  <= s3_move || (d_valid_q && !d_leave);
    end
  end

  // Stage payloads have no reset: each is read only while its valid bit is set.
  always_ff @(posedge clk_i) begin
    if (fetch) begin
      s1_slot_q <= fetch_ptr_q[IndexWidth-1:0];
      s1_cmd_q  <= entry_q[fetch_ptr_q[IndexWidth-1:0]];
    end
    if (s1_move) begin
      s2_slot_q <= s1_slot_q;
      s2_cmd_q  <= s1_cmd_q;
    end
    if (s2_move) begin
      s3_slot_q <= s2_slot_q;
      s3_cmd_q  <= s2_cmd_q;
    end
    if (s3_move) begin
      d_slot_q <= s3_slot_q;
      d_cmd_q  <= s3_cmd_q;
    end
  end

  err_e pre_err;
  logic [2:0] copy_align;
  logic copy_box;
  logic [2:0] copy_range;
  logic [2:0] copy_huge;
  esize_e acc_esize;
  logic acc_format;
  logic acc_shape;
  logic acc_range;
  logic acc_feature;

  ywm_cmd_decode #(
      .Queue   (Queue),
      .EnSparse(EnSparse),
      .EnFp4   (EnFp4),
      .EnFp8Out(EnFp8Out)
  ) u_decode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage1_cmd_i (s1_cmd_q),
      .stage2_en_i  (s1_move),
      .stage2_cmd_i (s2_cmd_q),
      .stage3_en_i  (s2_move),
      .stage3_cmd_i (s3_cmd_q),
      .head_en_i    (s3_move),
      .pre_err_o    (pre_err),
      .copy_align_o (copy_align),
      .copy_box_o   (copy_box),
      .copy_range_o (copy_range),
      .copy_huge_o  (copy_huge),
      .acc_esize_o  (acc_esize),
      .acc_format_o (acc_format),
      .acc_shape_o  (acc_shape),
      .acc_range_o  (acc_range),
      .acc_feature_o(acc_feature)
  );

  // TENSOR TABLE
  tensor_desc_t [NumTensorEntries-1:0] table_q;
  logic [NumTensorEntries-1:0] extent_bad_q;  // extent0 bytes not a chunk multiple
  // Payload views: each command kind reads only its own fields. The MMA queue never writes a table.
  /* verilator lint_off UNUSEDSIGNAL */
  logic table_write;
  tensor_payload_t tensor_cmd;
  copy_payload_t copy_cmd;
  store_acc_payload_t acc_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  tensor_desc_t head_tensor;
  tensor_desc_t head_amax;
  logic head_extent_bad;

  assign tensor_cmd = tensor_payload_t'(d_cmd_q.payload);
  assign copy_cmd = copy_payload_t'(d_cmd_q.payload);
  assign acc_cmd = store_acc_payload_t'(d_cmd_q.payload);

  if (HasTable) begin : g_table
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q <= '0;
        extent_bad_q <= '0;
      end else begin
        for (int e = 0; e < NumTensorEntries; e++) begin
          if (table_write && 32'(tensor_cmd.index) == e) begin
            table_q[e].esize  <= tensor_cmd.esize;
            table_q[e].base   <= tensor_cmd.base;
            table_q[e].extent <= tensor_cmd.extent;
            table_q[e].stride <= tensor_cmd.stride;
            unique case (tensor_cmd.esize)
              ESZ_1:   extent_bad_q[e] <= tensor_cmd.extent[0][3:0] != '0;
              ESZ_2:   extent_bad_q[e] <= tensor_cmd.extent[0][2:0] != '0;
              default: extent_bad_q[e] <= tensor_cmd.extent[0][1:0] != '0;
            endcase
          end
        end
      end
    end
  end else begin : g_no_table
    assign table_q = '0;
    assign extent_bad_q = '0;
  end

  // LOAD, STORE and STORE_ACC keep the entry index in the same payload bits.
  assign head_tensor = table_q[copy_cmd.tensor];
  assign head_amax = HasAcc ? table_q[acc_cmd.amax_tensor] : '0;
  assign head_extent_bad = extent_bad_q[copy_cmd.tensor];

  // DISPATCH STAGE
  // Header view: reserved bits and the flags used at retirement are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_hdr_t head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  err_e head_err;
  logic head_wait_met;
  logic head_cancel;
  logic head_engine;
  logic head_waiting;
  logic wdog_expired;
  logic r_free;
  logic to_engine;
  logic head_done;
  err_e head_done_err;
  logic new_fault;

  assign head_hdr = d_cmd_q.hdr;

  // Size code 3 is a format error, padded here so the index stays in range.
  logic [3:0] align_by_size;
  logic [3:0] range_by_size;
  logic [3:0] huge_by_size;

  assign align_by_size = {1'b1, copy_align};
  assign range_by_size = {1'b1, copy_range};
  assign huge_by_size  = {1'b1, copy_huge};

  always_comb begin
    head_err = pre_err;
    if (pre_err == ERR_NONE) begin
      if (HasTable && head_hdr.opcode inside {OP_LOAD, OP_STORE}) begin
        if (head_tensor.esize == 2'd3) head_err = ERR_FORMAT;
        else if (head_extent_bad || align_by_size[head_tensor.esize]) head_err = ERR_ALIGN;
        else if (copy_box || huge_by_size[head_tensor.esize]) head_err = ERR_BOX;
        else if (range_by_size[head_tensor.esize]) head_err = ERR_TMEM_RANGE;
      end else if (HasAcc && head_hdr.opcode == OP_STORE_ACC) begin
        if (acc_format || head_tensor.esize != acc_esize) head_err = ERR_FORMAT;
        else if (acc_shape) head_err = ERR_SHAPE;
        else if (acc_feature) head_err = ERR_FEATURE;
        else if (acc_cmd.amax_en && head_amax.esize != ESZ_4) head_err = ERR_FORMAT;
        else if (acc_range) head_err = ERR_TMEM_RANGE;
      end
    end
  end

  assign head_wait_met = !head_hdr.wait_en ||
      (initialized_i[head_hdr.wait_bar] && phase_i[head_hdr.wait_bar] != head_hdr.wait_parity);
  assign head_cancel = stop || cancel_q[d_slot_q];
  assign head_engine = head_hdr.opcode inside {OP_LOAD, OP_MMA, OP_STORE, OP_STORE_ACC};
  assign head_waiting = d_valid_q && !head_cancel && head_err == ERR_NONE && !head_wait_met;
  assign wdog_expired = head_waiting && (wdog_count_q + 32'd1 >= wdog_limit_i);
  assign r_free = !req_valid_o || req_ready_i;

  // BARRIER_INIT goes only once every earlier command of the queue has retired.
  assign init_req_o = d_valid_q && !head_cancel && head_err == ERR_NONE && head_wait_met &&
      head_hdr.opcode == OP_BARRIER_INIT && ret_ptr_q == disp_ptr_q;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    bar_init_payload_t init_cmd;
    /* verilator lint_on UNUSEDSIGNAL */
    init_cmd = bar_init_payload_t'(d_cmd_q.payload);
    init_o.valid = init_req_o && init_gnt_i;
    init_o.bar = init_cmd.bar;
    init_o.arrivals = init_cmd.arrivals;
    init_o.bytes = init_cmd.bytes;
  end

  always_comb begin
    d_leave = 1'b0;
    to_engine = 1'b0;
    head_done = 1'b0;
    head_done_err = ERR_NONE;
    table_write = 1'b0;
    if (d_valid_q) begin
      if (head_cancel) begin
        d_leave   = 1'b1;
        head_done = 1'b1;
      end else if (head_err != ERR_NONE) begin
        d_leave = 1'b1;
        head_done = 1'b1;
        head_done_err = head_err;
      end else if (!head_wait_met) begin
        if (wdog_expired) begin
          d_leave = 1'b1;
          head_done = 1'b1;
          head_done_err = ERR_WATCHDOG;
        end
      end else if (head_engine) begin
        d_leave   = r_free;
        to_engine = r_free;
      end else if (head_hdr.opcode == OP_BARRIER_INIT) begin
        d_leave   = init_o.valid;
        head_done = init_o.valid;
      end else begin
        d_leave = 1'b1;
        head_done = 1'b1;
        table_write = HasTable && head_hdr.opcode == OP_TENSOR;
      end
    end
  end

  assign new_fault = (head_done && head_done_err != ERR_NONE) ||
      (done_i.valid && done_i.err != ERR_NONE && !cancel_q[done_slot]);

  // WATCHDOG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_count_q <= '0;
    end else if (d_leave || !head_waiting) begin
      wdog_count_q <= '0;
    end else begin
      wdog_count_q <= wdog_count_q + 32'd1;
    end
  end

  // ENGINE REQUEST REGISTER
  logic r_valid_q;
  logic [IndexWidth-1:0] r_slot_q;
  cmd_t r_cmd_q;
  tensor_desc_t r_tensor_q;
  tensor_desc_t r_amax_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= to_engine || (r_valid_q && !req_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (to_engine) begin
      r_slot_q <= d_slot_q;
      r_cmd_q <= d_cmd_q;
      r_tensor_q <= head_tensor;
      r_amax_q <= head_amax;
    end
  end

  assign req_valid_o = r_valid_q;
  assign req_slot_o = SlotWidth'(r_slot_q);
  assign req_cmd_o = r_cmd_q;
  assign req_tensor_o = r_tensor_q;
  assign req_amax_tensor_o = r_amax_q;
  assign abort_o = halted_q;

  // RETIREMENT
  // A command that arrives on a barrier sends its arrival from a register and
  // retires in the cycle its registered answer comes back, so no path runs
  // from the queue through the barriers and back within one cycle.
  logic [IndexWidth-1:0] ret_slot;
  logic [IndexWidth-1:0] next_slot;
  // Header views: only the retirement fields are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_hdr_t ret_hdr;
  cmd_hdr_t next_hdr;
  cmd_hdr_t send_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic retire;
  logic ret_cancel;
  err_e ret_err;
  logic faulted;
  logic ret_ready;
  logic ret_arrives;
  logic next_ready;
  logic next_arrives;
  logic send;
  logic send_next;
  logic [IndexWidth-1:0] send_slot;
  logic answer_q;  // the head's answer is on arrive_err_i
  bar_arrive_t arrive_q;

  assign ret_slot = ret_ptr_q[IndexWidth-1:0];
  assign next_slot = ret_slot + IndexWidth'(1);
  assign ret_hdr = entry_q[ret_slot].hdr;
  assign next_hdr = entry_q[next_slot].hdr;
  assign ret_cancel = cancel_q[ret_slot];
  assign ret_err = err_q[ret_slot];

  assign ret_ready = occupancy != '0 && done_q[ret_slot];
  assign ret_arrives = !ret_cancel && ret_err == ERR_NONE && ret_hdr.arrive_en;
  assign retire = answer_q || (!arrive_q.valid && ret_ready && !ret_arrives);
  assign faulted = retire && !ret_cancel &&
      (ret_err != ERR_NONE || (answer_q && arrive_err_i != ERR_NONE));

  // The next command may send its arrival in the cycle the head retires,
  // unless the head faults and so cancels it.
  assign next_ready = occupancy > ptr_t'(1) && done_q[next_slot];
  assign next_arrives = !cancel_q[next_slot] && err_q[next_slot] == ERR_NONE &&
      next_hdr.arrive_en && !faulted;
  assign send_next = retire && next_ready && next_arrives;
  assign send = send_next || (!arrive_q.valid && !answer_q && ret_ready && ret_arrives);
  assign send_slot = send_next ? next_slot : ret_slot;
  assign send_hdr = send_next ? next_hdr : ret_hdr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q <= '0;
      answer_q <= 1'b0;
    end else begin
      arrive_q.valid <= send;
      if (send) begin
        arrive_q.bar   <= send_hdr.arrive_bar;
        arrive_q.bytes <= send_hdr.opcode == OP_LOAD ? bytes_q[send_slot] : '0;
      end
      answer_q <= arrive_q.valid;
    end
  end

  assign arrive_o = arrive_q;

  assign log_valid_o = faulted;
  assign log_seq_o = retired_q;
  assign log_opcode_o = ret_hdr.opcode;
  assign log_err_o = ret_err != ERR_NONE ? ret_err : arrive_err_i;
  assign log_detail_o = ret_err != ERR_NONE ? detail_q[ret_slot] :
      AxiAddrWidth'(ret_hdr.arrive_bar);
  assign retire_irq_o = retire && !ret_cancel && ret_hdr.irq;

  // POINTERS AND ENTRY STATE
  ptr_t ret_ptr_d;
  ptr_t wr_ptr_d;

  assign ret_ptr_d = ret_ptr_q + ptr_t'(retire);
  assign wr_ptr_d = wr_ptr_q + ptr_t'(push_i);
  assign went_empty_o = occupancy != '0 && (wr_ptr_d - ret_ptr_d) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      fetch_ptr_q <= '0;
      disp_ptr_q <= '0;
      ret_ptr_q <= '0;
      retired_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      fetch_ptr_q <= fetch_ptr_q + ptr_t'(fetch);
      disp_ptr_q <= disp_ptr_q + ptr_t'(d_leave);
      ret_ptr_q <= ret_ptr_d;
      retired_q <= retired_q + 32'(retire);
    end
  end

  // Entries and their fault details are payload and are not reset. An entry
  // is read only between its push and its retirement, and a detail only at
  // the retirement of a command that wrote it.
  always_ff @(posedge clk_i) begin
    if (push_i) entry_q[wr_ptr_q[IndexWidth-1:0]] <= push_cmd_i;
    if (head_done) begin
      detail_q[d_slot_q] <= head_done_err == ERR_WATCHDOG ? AxiAddrWidth'(head_hdr.wait_bar) : '0;
    end
    if (done_i.valid) detail_q[done_slot] <= done_i.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatched_q <= '0;
      in_engine_q <= '0;
      done_q <= '0;
      cancel_q <= '0;
      err_q <= '0;
    end else begin
      if (push_i) begin
        dispatched_q[wr_ptr_q[IndexWidth-1:0]] <= 1'b0;
        done_q[wr_ptr_q[IndexWidth-1:0]] <= 1'b0;
        cancel_q[wr_ptr_q[IndexWidth-1:0]] <= stop;
        err_q[wr_ptr_q[IndexWidth-1:0]] <= ERR_NONE;
      end
      if (d_leave) begin
        dispatched_q[d_slot_q] <= 1'b1;
        if (head_cancel) cancel_q[d_slot_q] <= 1'b1;
      end
      if (head_done) begin
        done_q[d_slot_q] <= 1'b1;
        err_q[d_slot_q]  <= head_done_err;
      end
      if (to_engine) in_engine_q[d_slot_q] <= 1'b1;
      if (done_i.valid) begin
        in_engine_q[done_slot] <= 1'b0;
        done_q[done_slot] <= 1'b1;
        err_q[done_slot] <= done_i.err;
      end
      // Everything still queued behind a faulted command is cancelled,
      // including commands accepted in this cycle.
      if (faulted) cancel_q <= '1;
    end
  end

  // LOAD BYTES
  if (HasBytes) begin : g_bytes
    always_ff @(posedge clk_i) begin
      if (done_i.valid) bytes_q[done_slot] <= done_i.bytes;
    end
  end else begin : g_no_bytes
    assign bytes_q = '0;
  end

  // HALT
  // A write to a drained queue ends the halt in its own cycle, so a command
  // accepted in the next cycle runs. The registered request covers a write
  // made while dispatched commands are still out.
  logic halt_end;

  assign halt_end = halted_q && (clear_req_q || halt_clear_i) && outstanding_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      fault_pending_q <= 1'b0;
      clear_req_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + FreeWidth'(to_engine) - FreeWidth'(done_i.valid);
      if (halt_end) begin
        halted_q <= 1'b0;
        fault_pending_q <= 1'b0;
        clear_req_q <= 1'b0;
      end else begin
        if (faulted) halted_q <= 1'b1;
        if (new_fault) fault_pending_q <= 1'b1;
        if (halt_clear_i && halted_q) clear_req_q <= 1'b1;
      end
    end
  end

  // STATUS
  assign halted_o = halted_q;
  assign empty_o = occupancy == '0;
  assign head_waiting_o = head_waiting;
  assign disp_ptr_o = SlotWidth'(disp_ptr_q[IndexWidth-1:0]);
  assign ret_ptr_o = SlotWidth'(ret_ptr_q[IndexWidth-1:0]);
  assign occupancy_o = FreeWidth'(occupancy);
  assign retired_o = retired_q;

  // CHECKS
  `YWM_STATIC_ASSERT(depth_power_of_two,
                     Depth >= 2 && Depth <= QueueDepth && (Depth & (Depth - 1)) == 0)
  `YWM_ASSERT_HANDSHAKE(engine_req, req_valid_o, req_ready_i, {req_slot_o, req_cmd_o})
  `YWM_ASSERT(no_push_when_full, push_i |-> !full_o)
  `YWM_ASSERT(occupancy_in_range, occupancy <= ptr_t'(Depth))
  `YWM_ASSERT(free_matches_occupancy, 32'(free_o) + 32'(occupancy) == Depth)
  `YWM_ASSERT(dispatch_after_retire, ptr_t'(disp_ptr_q - ret_ptr_q) <= occupancy)
  `YWM_ASSERT(fetch_after_dispatch,
              ptr_t'(fetch_ptr_q - disp_ptr_q) <= ptr_t'(wr_ptr_q - disp_ptr_q))
  `YWM_ASSERT(head_is_dispatch_pointer, d_valid_q |-> d_slot_q == disp_ptr_q[IndexWidth-1:0])
  `YWM_ASSERT(done_once, done_i.valid |-> in_engine_q[done_slot])
  `YWM_ASSERT(done_slot_dispatched, done_i.valid |-> dispatched_q[done_slot])
  `YWM_ASSERT(retire_after_engine, retire |-> !in_engine_q[ret_slot] && dispatched_q[ret_slot])
  `YWM_ASSERT(retire_before_dispatch_pointer, retire |-> ret_ptr_q != disp_ptr_q)
  `YWM_ASSERT(outstanding_matches, 32'(outstanding_q) == 32'($countones(in_engine_q)))
  `YWM_ASSERT(abort_only_when_halted, abort_o |-> halted_q)
  `YWM_ASSERT(halt_ends_drained, halt_end |-> outstanding_q == '0 && !to_engine && !done_i.valid)
  `YWM_ASSERT(clear_only_when_halted, clear_req_q |-> halted_q)
  `YWM_ASSERT(no_arrival_when_halted, arrive_o.valid |-> !halted_q)
  `YWM_ASSERT(head_held_while_arriving, arrive_o.valid |-> !retire)
  `YWM_ASSERT(answer_retires_head, answer_q |-> retire && !arrive_o.valid)
  `YWM_ASSERT(arrival_of_a_ready_head, arrive_o.valid |-> ret_ready && ret_arrives)
  `YWM_ASSERT(init_only_at_retire_pointer, init_o.valid |-> ret_ptr_q == disp_ptr_q)
  `YWM_ASSERT_KNOWN(done_known, done_i.valid)
  `YWM_ASSERT_KNOWN(push_known, push_i)

endmodule
