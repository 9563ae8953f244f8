// Transaction barriers with same-cycle arrivals from the three queues.
module ywm_bar
  import ywm_pkg::*;
#(
    parameter int unsigned Barriers = NumBarriers  // reduced for formal runs and layout
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  bar_init_t                     init_i,
    input  bar_arrive_t [  NumQueues-1:0] arrive_i,
    output err_e        [  NumQueues-1:0] arrive_err_o,
    output logic        [NumBarriers-1:0] phase_o,
    input  logic        [   BarWidth-1:0] select_i,
    output bar_status_t                   status_o
);

  `include "ywm_assert.svh"

  `YWM_STATIC_ASSERT(barriers_in_range, Barriers >= 1 && Barriers <= NumBarriers)

  typedef struct packed {
    logic phase;
    logic initialized;
    logic [15:0] arrivals_left;
    logic [31:0] bytes_left;
    logic [15:0] arrivals_reload;
    logic [31:0] bytes_reload;
  } bar_state_t;

  bar_state_t [Barriers-1:0] state_q;
  bar_state_t [Barriers-1:0] state_d;

  // INIT APPLIED FIRST
  bar_state_t [Barriers-1:0] after_init;

  always_comb begin
    for (int b = 0; b < Barriers; b++) begin
      after_init[b] = state_q[b];
      if (init_i.valid && 32'(init_i.bar) == b) begin
        after_init[b].phase = 1'b0;
        after_init[b].initialized = 1'b1;
        after_init[b].arrivals_left = init_i.arrivals;
        after_init[b].bytes_left = init_i.bytes;
        after_init[b].arrivals_reload = init_i.arrivals;
        after_init[b].bytes_reload = init_i.bytes;
      end
    end
  end

  // ARRIVALS IN QUEUE ORDER
  // Arrival k sees the state left by the earlier arrivals of this cycle on
  // the same barrier, so the three updates are chained rather than merged.
  bar_state_t [NumQueues-1:0] seen;
  bar_state_t [NumQueues-1:0] next;
  err_e [NumQueues-1:0] arrive_err;
  logic [NumQueues-1:0] in_range;

  always_comb begin
    bar_state_t [NumQueues-1:0] seen_l;
    bar_state_t [NumQueues-1:0] next_l;
    seen_l = '0;
    next_l = '0;
    for (int k = 0; k < NumQueues; k++) begin
      in_range[k] = 32'(arrive_i[k].bar) < Barriers;
      for (int b = 0; b < Barriers; b++) begin
        if (32'(arrive_i[k].bar) == b) seen_l[k] = after_init[b];
      end
      for (int j = 0; j < k; j++) begin
        if (arrive_i[j].valid && arrive_i[j].bar == arrive_i[k].bar) seen_l[k] = next_l[j];
      end

      next_l[k] = seen_l[k];
      arrive_err[k] = ERR_NONE;
      if (arrive_i[k].valid) begin
        if (!seen_l[k].initialized || !in_range[k]) begin
          arrive_err[k] = ERR_BAR_UNINIT;
        end else if (seen_l[k].arrivals_left == '0) begin
          arrive_err[k] = ERR_BAR_COUNT;
        end else if (arrive_i[k].bytes > seen_l[k].bytes_left) begin
          arrive_err[k] = ERR_BAR_BYTES;
        end else begin
          next_l[k].arrivals_left = seen_l[k].arrivals_left - 16'd1;
          next_l[k].bytes_left = seen_l[k].bytes_left - arrive_i[k].bytes;
          if (next_l[k].arrivals_left == '0 && next_l[k].bytes_left == '0) begin
            next_l[k].phase = !seen_l[k].phase;
            next_l[k].arrivals_left = seen_l[k].arrivals_reload;
            next_l[k].bytes_left = seen_l[k].bytes_reload;
          end
        end
      end
    end
    seen = seen_l;
    next = next_l;
  end

  // Each arrival is answered from a register in the next cycle, so the
  // queues act on the answer without a path back through this unit.
  err_e [NumQueues-1:0] answer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= {NumQueues{ERR_NONE}};
    end else begin
      answer_q <= arrive_err;
    end
  end

  assign arrive_err_o = answer_q;

  // STATE UPDATE
  always_comb begin
    state_d = after_init;
    for (int k = 0; k < NumQueues; k++) begin
      for (int b = 0; b < Barriers; b++) begin
        if (arrive_i[k].valid && 32'(arrive_i[k].bar) == b) state_d[b] = next[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  // OUTPUTS
  always_comb begin
    phase_o = '0;
    for (int b = 0; b < Barriers; b++) phase_o[b] = state_q[b].phase;
  end

  // The status register takes the selected barrier as this cycle leaves it,
  // so it equals that barrier's state from the next cycle on without a path
  // from the select input through this unit to the register read data. The
  // barrier is picked ahead of the arrival chain and replaced by the last
  // arrival on it, to keep the select mux off the chain's end.
  bar_status_t status_d;
  bar_status_t status_q;

  always_comb begin
    bar_state_t selected;
    selected = '0;
    for (int b = 0; b < Barriers; b++) begin
      if (32'(select_i) == b) selected = after_init[b];
    end
    for (int k = 0; k < NumQueues; k++) begin
      if (arrive_i[k].valid && arrive_i[k].bar == select_i && in_range[k]) selected = next[k];
    end
    status_d.phase = selected.phase;
    status_d.initialized = selected.initialized;
    status_d.arrivals_left = selected.arrivals_left;
    status_d.bytes_left = selected.bytes_left;
    status_d.arrivals_reload = selected.arrivals_reload;
    status_d.bytes_reload = selected.bytes_reload;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  assign status_o = status_q;

  // CHECKS
  for (genvar k = 0; k < NumQueues; k++) begin : g_arrive_checks
    `YWM_ASSERT(arrive_known, arrive_i[k].valid |-> !$isunknown(arrive_i[k].bar))
    `YWM_ASSERT(no_error_when_idle, !arrive_i[k].valid |-> arrive_err[k] == ERR_NONE)
  end

  for (genvar b = 0; b < Barriers; b++) begin : g_state_checks
    logic completed;  // an arrival of this cycle met both counts
    always_comb begin
      completed = 1'b0;
      for (int k = 0; k < NumQueues; k++) begin
        if (arrive_i[k].valid && 32'(arrive_i[k].bar) == b && arrive_err[k] == ERR_NONE &&
            next[k].phase != seen[k].phase) begin
          completed = 1'b1;
        end
      end
    end

    `YWM_ASSERT(uninit_is_idle,
                !state_q[b].initialized |-> state_q[b].phase == 1'b0 &&
                state_q[b].arrivals_left == '0 && state_q[b].bytes_left == '0)
    `YWM_ASSERT(arrivals_within_reload,
                state_q[b].initialized |-> state_q[b].arrivals_left <= state_q[b].arrivals_reload)
    `YWM_ASSERT(bytes_within_reload,
                state_q[b].initialized |-> state_q[b].bytes_left <= state_q[b].bytes_reload)
    `YWM_ASSERT(phase_flips_on_completion,
                state_d[b].phase != state_q[b].phase |->
                completed || (init_i.valid && 32'(init_i.bar) == b))
    `YWM_ASSERT(never_uninitialized_again, state_q[b].initialized |=> state_q[b].initialized)
  end

endmodule
