// Box walker that turns a 4-D box into tensor rows with their tmem placement.
module ywm_tdma_walker
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   cmd_valid_i,
    output logic                   cmd_ready_o,
    input  walk_cmd_t              cmd_i,
    input  logic      [NumCtx-1:0] killed_i,

    // START GATE
    output logic                wait_o,      // setup done, waiting for start_i
    output logic [CtxWidth-1:0] wait_ctx_o,
    output logic [        15:0] tmem_lo_o,   // chunk range [lo, hi) of the box
    output logic [        15:0] tmem_hi_o,
    input  logic                start_i,

    // ROWS
    output logic                row_valid_o,
    input  logic                row_ready_i,
    output row_t                row_o,
    output logic                abandon_o,      // walk given up after a kill
    output logic [CtxWidth-1:0] abandon_ctx_o,
    output logic                busy_o
);

  `include "ywm_assert.svh"

  localparam int unsigned SetupCycles = 10;
  localparam int unsigned DigitWidth = 4;
  localparam int unsigned SCoordWidth = CoordWidth + 1;
  localparam int unsigned RangeWidth = 52;

  typedef enum logic [1:0] {
    StIdle,
    StSetup,
    StWait,
    StWalk
  } state_e;

  state_e state_q, state_d;
  walk_cmd_t cmd_q;
  logic [3:0] setup_count_q;

  // SERIAL MULTIPLIERS
  logic [NumDims-1:1][UnitAddrWidth-1:0] coord_mcand_q, coord_acc_q;
  logic [NumDims-1:1][StrideWidth-1:0] coord_mplier_q;
  logic [RangeWidth-1:0] range_mcand_q, range_acc_q;
  logic [15:0] range_mplier_q;

  // DIM 0 SPLIT
  logic signed [SCoordWidth-1:0] start0, end0, lo_el, hi_el, extent0;
  logic [RowBytesWidth-1:0] lead_d, in_d, row_bytes_d;
  logic [RowBytesWidth-1:0] lead_q, in_q, row_bytes_q;
  logic [23:0] lo_bytes_d, lo_bytes_q;
  logic signed [23:0] start_bytes_d, start_bytes_q;
  logic [2:0] esize_shift;

  // WALK STATE
  logic [NumDims-1:1][BoxSizeWidth-1:0] index_q;
  logic [NumDims-1:1][SCoordWidth-1:0] coord_q;
  logic [NumDims-1:1][UnitAddrWidth-1:0] base_q;  // row base at each loop level
  logic [ChunkAddrWidth-1:0] tchunk_q;
  logic [NumDims-1:1] coord_in, index_end;
  logic row_load, walk_last, killed_now;
  row_t row_q;
  logic row_valid_q;

  // Shift-and-add product with one hex digit
  function automatic logic [RangeWidth-1:0] times_digit(input logic [RangeWidth-1:0] value,
                                                        input logic [DigitWidth-1:0] digit);
    logic [RangeWidth-1:0] sum;
    sum = '0;
    for (int b = 0; b < DigitWidth; b++) begin
      if (digit[b]) sum = sum + (value << b);
    end
    return sum;
  endfunction

  assign esize_shift = {1'b0, cmd_q.tensor.esize};
  assign killed_now  = killed_i[cmd_q.ctx] && !cmd_q.drain;

  // DIM 0 BOUNDS
  always_comb begin
    start0 = SCoordWidth'(signed'(cmd_q.box.start[0]));
    end0 = start0 + SCoordWidth'(cmd_q.box.size[0]);
    extent0 = SCoordWidth'(cmd_q.tensor.extent[0]);
    lo_el = (start0 < 0) ? '0 : start0;
    hi_el = (end0 > extent0) ? extent0 : end0;
    row_bytes_d = RowBytesWidth'(cmd_q.box.size[0]) << esize_shift;
    if (hi_el <= lo_el) begin
      lead_d = row_bytes_d;
      in_d   = '0;
    end else begin
      lead_d = RowBytesWidth'(lo_el - start0) << esize_shift;
      in_d   = RowBytesWidth'(hi_el - lo_el) << esize_shift;
    end
    lo_bytes_d = 24'(lo_el) << esize_shift;
    start_bytes_d = 24'(start0) <<< esize_shift;
  end

  // FSM
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (cmd_valid_i) state_d = StSetup;
      StSetup: begin
        if (killed_now) state_d = StIdle;
        else if (setup_count_q == 4'(SetupCycles - 1)) state_d = StWait;
      end
      StWait: begin
        if (start_i) state_d = StWalk;
        else if (killed_now) state_d = StIdle;
      end
      StWalk: begin
        if (killed_now || (row_load && walk_last)) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
  end

  assign cmd_ready_o = (state_q == StIdle);
  assign wait_o = (state_q == StWait);
  assign wait_ctx_o = cmd_q.ctx;
  assign busy_o = (state_q != StIdle) || row_valid_q;
  assign abandon_o = killed_now && ((state_q == StSetup) || (state_q == StWalk)
                                    || ((state_q == StWait) && !start_i));
  assign abandon_ctx_o = cmd_q.ctx;

  // SETUP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cmd_q <= '0;
      setup_count_q <= '0;
      range_mcand_q <= '0;
      range_mplier_q <= '0;
      range_acc_q <= '0;
      lead_q <= '0;
      in_q <= '0;
      row_bytes_q <= '0;
      lo_bytes_q <= '0;
      start_bytes_q <= '0;
    end else begin
      state_q <= state_d;
      if (cmd_valid_i && cmd_ready_o) begin
        cmd_q <= cmd_i;
        setup_count_q <= '0;
        range_mcand_q <= RangeWidth'(cmd_i.box.size[1]);
        range_mplier_q <= 16'(cmd_i.box.size[2]);
        range_acc_q <= '0;
      end else if (state_q == StSetup) begin
        setup_count_q <= setup_count_q + 1'b1;
        if (setup_count_q == 4'd0) begin
          lead_q <= lead_d;
          in_q <= in_d;
          row_bytes_q <= row_bytes_d;
          lo_bytes_q <= lo_bytes_d;
          start_bytes_q <= start_bytes_d;
        end

        // Rows times tmem stride: s1*s2 in cycles 0-2, *s3 in 3-5, (rows-1)*stride in 6-9
        if (setup_count_q == 4'd2) begin
          range_mcand_q <= range_acc_q + times_digit(range_mcand_q, range_mplier_q[DigitWidth-1:0]);
          range_mplier_q <= 16'(cmd_q.box.size[3]);
          range_acc_q <= '0;
        end else if (setup_count_q == 4'd5) begin
          range_mcand_q <= range_acc_q + times_digit(
              range_mcand_q, range_mplier_q[DigitWidth-1:0]
          ) - 1'b1;
          range_mplier_q <= 16'(cmd_q.tmem.stride);
          range_acc_q <= '0;
        end else begin
          range_acc_q <= range_acc_q + times_digit(range_mcand_q, range_mplier_q[DigitWidth-1:0]);
          range_mcand_q <= range_mcand_q << DigitWidth;
          range_mplier_q <= range_mplier_q >> DigitWidth;
        end
      end
    end
  end

  // Coordinate times stride, one hex digit a cycle. The operands are loaded with the
  // command before any step, so they carry no reset.
  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      for (int d = 1; d < NumDims; d++) begin
        coord_mcand_q[d] <= UnitAddrWidth'(signed'(cmd_i.box.start[d]));
        coord_mplier_q[d] <= cmd_i.tensor.stride[d];
        coord_acc_q[d] <= '0;
      end
    end
    if (state_q == StSetup) begin
      for (int d = 1; d < NumDims; d++) begin
        coord_acc_q[d] <= coord_acc_q[d] + UnitAddrWidth'(times_digit(
            RangeWidth'(coord_mcand_q[d]), coord_mplier_q[d][DigitWidth-1:0]
        ));
        coord_mcand_q[d] <= coord_mcand_q[d] << DigitWidth;
        coord_mplier_q[d] <= coord_mplier_q[d] >> DigitWidth;
      end
    end
  end

  // TMEM RANGE
  logic [RangeWidth-1:0] range_end;
  assign range_end = range_acc_q + RangeWidth'(cmd_q.tmem.base) + RangeWidth'(row_bytes_q >> 4);
  assign tmem_lo_o = 16'(cmd_q.tmem.base);
  assign tmem_hi_o = (range_end > RangeWidth'(16'hFFFF)) ? 16'hFFFF : range_end[15:0];

  // ROW ENUMERATION
  always_comb begin
    for (int d = 1; d < NumDims; d++) begin
      coord_in[d] = ($signed(coord_q[d]) >= 0) &&
          ($signed(coord_q[d]) < $signed(SCoordWidth'(cmd_q.tensor.extent[d])));
      index_end[d] = (index_q[d] == cmd_q.box.size[d] - 1'b1);
    end
  end

  assign walk_last = &index_end;
  assign row_load  = (state_q == StWalk) && !killed_now && (!row_valid_q || row_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      coord_q <= '0;
      base_q <= '0;
      tchunk_q <= '0;
      row_q <= '0;
      row_valid_q <= 1'b0;
    end else begin
      if (row_valid_q && row_ready_i) row_valid_q <= 1'b0;

      // First row
      if (state_q == StWait) begin
        index_q <= '0;
        for (int d = 1; d < NumDims; d++) begin
          coord_q[d] <= SCoordWidth'(signed'(cmd_q.box.start[d]));
          base_q[d]  <= cmd_q.tensor.base + coord_acc_q[1] + coord_acc_q[2] + coord_acc_q[3];
        end
        tchunk_q <= cmd_q.tmem.base;
      end

      // Next row
      if (row_load) begin
        row_valid_q <= 1'b1;
        row_q.ctx <= cmd_q.ctx;
        row_q.in <= (&coord_in) && (in_q != '0);
        row_q.last <= walk_last && !cmd_q.more;
        row_q.amax <= cmd_q.amax;
        row_q.addr <= {base_q[1], 4'b0} + AxiAddrWidth'(lo_bytes_q);
        row_q.row_addr <= {base_q[1], 4'b0} + AxiAddrWidth'(start_bytes_q);
        row_q.tchunk <= tchunk_q;
        row_q.lead <= lead_q;
        row_q.in_bytes <= in_q;
        row_q.row_bytes <= row_bytes_q;
        row_q.stride <= cmd_q.tmem.stride;
        tchunk_q <= tchunk_q + cmd_q.tmem.stride;
        if (!index_end[1]) begin
          index_q[1] <= index_q[1] + 1'b1;
          coord_q[1] <= coord_q[1] + 1'b1;
          base_q[1]  <= base_q[1] + UnitAddrWidth'(cmd_q.tensor.stride[1]);
        end else if (!index_end[2]) begin
          index_q[1] <= '0;
          coord_q[1] <= SCoordWidth'(signed'(cmd_q.box.start[1]));
          index_q[2] <= index_q[2] + 1'b1;
          coord_q[2] <= coord_q[2] + 1'b1;
          base_q[2]  <= base_q[2] + UnitAddrWidth'(cmd_q.tensor.stride[2]);
          base_q[1]  <= base_q[2] + UnitAddrWidth'(cmd_q.tensor.stride[2]);
        end else begin
          index_q[1] <= '0;
          index_q[2] <= '0;
          coord_q[1] <= SCoordWidth'(signed'(cmd_q.box.start[1]));
          coord_q[2] <= SCoordWidth'(signed'(cmd_q.box.start[2]));
          index_q[3] <= index_q[3] + 1'b1;
          coord_q[3] <= coord_q[3] + 1'b1;
          base_q[3]  <= base_q[3] + UnitAddrWidth'(cmd_q.tensor.stride[3]);
          base_q[2]  <= base_q[3] + UnitAddrWidth'(cmd_q.tensor.stride[3]);
          base_q[1]  <= base_q[3] + UnitAddrWidth'(cmd_q.tensor.stride[3]);
        end
      end
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_o = row_q;

  // CHECKS
  `YWM_ASSERT_HANDSHAKE(row_hs, row_valid_o, row_ready_i, row_o)
  `YWM_ASSERT(
      box_not_empty,
      (state_q == StWalk) |-> (cmd_q.box.size[1] != '0) && (cmd_q.box.size[2] != '0) && (cmd_q.box.size[3] != '0))

endmodule
