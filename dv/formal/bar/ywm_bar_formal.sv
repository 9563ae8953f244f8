// Formal harness for the barriers: free INITs and arrivals checked against a reference.
module ywm_bar_formal
  import ywm_pkg::*;
(
    input logic                        clk_i,
    input bar_init_t                   init_i,
    input bar_arrive_t [NumQueues-1:0] arrive_i,
    input logic        [ BarWidth-1:0] select_i
);

  localparam int unsigned Barriers = 2;

  // RESET IN THE FIRST CYCLE
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Every index names an existing barrier, as in the full-size build.
  always_comb begin
    assume (32'(init_i.bar) < Barriers);
    assume (32'(arrive_i[0].bar) < Barriers);
    assume (32'(arrive_i[1].bar) < Barriers);
    assume (32'(arrive_i[2].bar) < Barriers);
    assume (32'(select_i) < Barriers);
  end

  // DESIGN
  err_e [NumQueues-1:0] arrive_err;
  logic [NumBarriers-1:0] phase;
  bar_status_t status;

  ywm_bar #(
      .Barriers(Barriers)
  ) u_bar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (init_i),
      .arrive_i    (arrive_i),
      .arrive_err_o(arrive_err),
      .phase_o     (phase),
      .select_i    (select_i),
      .status_o    (status)
  );

  // REFERENCE
  // Applies the INIT, then each arrival in queue order to a working copy.
  logic [Barriers-1:0] ref_phase_q, ref_init_q;
  logic [Barriers-1:0][15:0] ref_left_q, ref_reload_q;
  logic [Barriers-1:0][31:0] ref_bytes_q, ref_bytes_reload_q;
  logic [Barriers-1:0] ref_phase_d, ref_init_d;
  logic [Barriers-1:0][15:0] ref_left_d, ref_reload_d;
  logic [Barriers-1:0][31:0] ref_bytes_d, ref_bytes_reload_d;
  err_e [NumQueues-1:0] ref_err;
  err_e [NumQueues-1:0] ref_err_q;
  logic [ Barriers-1:0] completed;  // an accepted arrival met both counts

  always_comb begin
    ref_phase_d = ref_phase_q;
    ref_init_d = ref_init_q;
    ref_left_d = ref_left_q;
    ref_reload_d = ref_reload_q;
    ref_bytes_d = ref_bytes_q;
    ref_bytes_reload_d = ref_bytes_reload_q;
    completed = '0;
    if (init_i.valid) begin
      ref_phase_d[init_i.bar[0]] = 1'b0;
      ref_init_d[init_i.bar[0]] = 1'b1;
      ref_left_d[init_i.bar[0]] = init_i.arrivals;
      ref_reload_d[init_i.bar[0]] = init_i.arrivals;
      ref_bytes_d[init_i.bar[0]] = init_i.bytes;
      ref_bytes_reload_d[init_i.bar[0]] = init_i.bytes;
    end
    for (int k = 0; k < NumQueues; k++) begin
      logic b;
      b = arrive_i[k].bar[0];
      ref_err[k] = ERR_NONE;
      if (arrive_i[k].valid) begin
        if (!ref_init_d[b]) begin
          ref_err[k] = ERR_BAR_UNINIT;
        end else if (ref_left_d[b] == 16'd0) begin
          ref_err[k] = ERR_BAR_COUNT;
        end else if (arrive_i[k].bytes > ref_bytes_d[b]) begin
          ref_err[k] = ERR_BAR_BYTES;
        end else begin
          ref_left_d[b]  = ref_left_d[b] - 16'd1;
          ref_bytes_d[b] = ref_bytes_d[b] - arrive_i[k].bytes;
          if (ref_left_d[b] == 16'd0 && ref_bytes_d[b] == 32'd0) begin
            ref_phase_d[b] = ~ref_phase_d[b];
            ref_left_d[b]  = ref_reload_d[b];
            ref_bytes_d[b] = ref_bytes_reload_d[b];
            completed[b]   = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_phase_q <= '0;
      ref_init_q <= '0;
      ref_left_q <= '0;
      ref_reload_q <= '0;
      ref_bytes_q <= '0;
      ref_bytes_reload_q <= '0;
      ref_err_q <= {NumQueues{ERR_NONE}};
    end else begin
      ref_phase_q <= ref_phase_d;
      ref_init_q <= ref_init_d;
      ref_left_q <= ref_left_d;
      ref_reload_q <= ref_reload_d;
      ref_bytes_q <= ref_bytes_d;
      ref_bytes_reload_q <= ref_bytes_reload_d;
      ref_err_q <= ref_err;
    end
  end

  // PREVIOUS CYCLE
  logic past_valid_q = 1'b0;
  logic [Barriers-1:0] phase_prev_q;
  logic [Barriers-1:0] init_prev_q;
  logic [Barriers-1:0] completed_prev_q;
  logic select_prev_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    phase_prev_q <= phase[Barriers-1:0];
    completed_prev_q <= completed;
    select_prev_q <= rst_ni ? select_i[0] : 1'b0;
    for (int b = 0; b < Barriers; b++) init_prev_q[b] <= init_i.valid && 32'(init_i.bar) == b;
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      for (int b = 0; b < Barriers; b++) begin
        // state and counts equal the reference
        assert (u_bar.state_q[b].phase == ref_phase_q[b]);
        assert (u_bar.state_q[b].initialized == ref_init_q[b]);
        assert (u_bar.state_q[b].arrivals_left == ref_left_q[b]);
        assert (u_bar.state_q[b].bytes_left == ref_bytes_q[b]);
        assert (u_bar.state_q[b].arrivals_reload == ref_reload_q[b]);
        assert (u_bar.state_q[b].bytes_reload == ref_bytes_reload_q[b]);
        // counts never exceed their reload values
        assert (!u_bar.state_q[b].initialized ||
                u_bar.state_q[b].arrivals_left <= u_bar.state_q[b].arrivals_reload);
        assert (!u_bar.state_q[b].initialized ||
                u_bar.state_q[b].bytes_left <= u_bar.state_q[b].bytes_reload);
        // a barrier never initialized stays idle
        assert (u_bar.state_q[b].initialized || (!phase[b] &&
                u_bar.state_q[b].arrivals_left == '0 && u_bar.state_q[b].bytes_left == '0));
        // the phase flips only with both counts met, or on INIT
        assert (!past_valid_q || phase[b] == phase_prev_q[b] || completed_prev_q[b] ||
                init_prev_q[b]);
      end
      // each arrival gets its own answer, registered for the next cycle
      assert (u_bar.arrive_err == ref_err);
      assert (arrive_err == ref_err_q);
      assert (phase[NumBarriers-1:Barriers] == '0);
      // the status register shows the barrier selected in the cycle before
      assert (status.phase == phase[select_prev_q]);
      assert (status.initialized == ref_init_q[select_prev_q]);
      assert (status.arrivals_left == ref_left_q[select_prev_q]);
      assert (status.bytes_left == ref_bytes_q[select_prev_q]);
      assert (status.arrivals_reload == ref_reload_q[select_prev_q]);
      assert (status.bytes_reload == ref_bytes_reload_q[select_prev_q]);
    end
  end

endmodule
