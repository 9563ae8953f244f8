// Burst cutter for contiguous in-bounds byte ranges.
module ywm_tdma_cutter
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              seg_valid_i,
    output logic              seg_ready_o,
    input  seg_t              seg_i,
    input  logic [NumCtx-1:0] drop_i,

    output logic   burst_valid_o,
    input  logic   burst_ready_i,
    output burst_t burst_o,
    output logic   busy_o
);

  `include "ywm_assert.svh"

  localparam int unsigned OwedWidth = 7;  // chunks of one burst

  seg_t seg_q;
  logic seg_valid_q;
  logic dropping, final_piece, advance;
  logic [4:0] beats, to_page, wide_beats, narrow_beats;
  logic [SegBytesWidth-1:0] blocks;
  logic [SegBytesWidth-1:0] piece;
  logic wide;

  // BURST SIZE
  // An exact run takes 64-byte beats up to its last 64-byte boundary and 16-byte beats past
  // it. Other runs take 64-byte beats to their end.
  always_comb begin
    to_page = 5'd16;
    if (seg_q.addr[11:6] > 6'd48) to_page = 5'(7'd64 - 7'(seg_q.addr[11:6]));
    blocks = (SegBytesWidth'(seg_q.addr[5:0]) + seg_q.bytes
              + (seg_q.exact ? SegBytesWidth'(0) : SegBytesWidth'(63))) >> 6;
    wide = (blocks != '0);
    wide_beats = 5'd16;
    if (blocks < SegBytesWidth'(16)) wide_beats = 5'(blocks);
    if (to_page < wide_beats) wide_beats = to_page;
    narrow_beats = 5'(seg_q.bytes[5:4]);

    beats = wide ? wide_beats : narrow_beats;
    if (wide) begin
      piece = (SegBytesWidth'(beats) << 6) - SegBytesWidth'(seg_q.addr[5:0]);
      if (!seg_q.exact && (piece > seg_q.bytes)) piece = seg_q.bytes;
    end else begin
      piece = SegBytesWidth'(beats) << 4;
    end
  end

  assign dropping = seg_valid_q && drop_i[seg_q.ctx];
  assign final_piece = (piece == seg_q.bytes);
  assign advance = burst_valid_o && burst_ready_i;
  assign seg_ready_o = !seg_valid_q || dropping || (advance && final_piece);

  // TMEM PLACE OF THE NEXT BURST
  // The chunks of an issued burst are stepped over in the cycles after it, at least four a
  // cycle and up to a whole row, so the next burst follows at the rate of its data beats. A
  // divide by the row length would find the place at once.
  logic [OwedWidth-1:0] owed_q, run_step;
  logic [RowChunksWidth-1:0] to_row_end;
  logic row_jump, row_ends;
  tmem_pos_t pos, small_next, next_pos;

  assign pos.chunk = seg_q.tchunk;
  assign pos.col = seg_q.col;
  assign to_row_end = seg_q.shape.chunks - seg_q.col;
  assign row_jump = (RowChunksWidth'(owed_q) <= to_row_end) || (to_row_end > RowChunksWidth'(4));
  assign small_next = tmem_step(pos, seg_q.shape, (owed_q > OwedWidth'(4)) ? 3'd4 : 3'(owed_q));

  always_comb begin
    run_step = (RowChunksWidth'(owed_q) <= to_row_end) ? owed_q : OwedWidth'(to_row_end);
    row_ends = (RowChunksWidth'(run_step) == to_row_end);
    next_pos.chunk = seg_q.tchunk + ChunkAddrWidth'(run_step)
                     + (row_ends ? seg_q.shape.skip : ChunkAddrWidth'(0));
    next_pos.col = row_ends ? '0 : seg_q.col + RowChunksWidth'(run_step);
    if (!row_jump) begin
      next_pos = small_next;
      run_step = (owed_q > OwedWidth'(4)) ? OwedWidth'(4) : owed_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q <= '0;
      seg_valid_q <= 1'b0;
      owed_q <= '0;
    end else if (seg_valid_i && seg_ready_o) begin
      seg_q <= seg_i;
      seg_valid_q <= 1'b1;
      owed_q <= '0;
    end else if (dropping || (advance && final_piece)) begin
      seg_valid_q <= 1'b0;
      owed_q <= '0;
    end else if (advance) begin
      seg_q.addr <= seg_q.addr + AxiAddrWidth'(piece);
      seg_q.bytes <= seg_q.bytes - piece;
      owed_q <= seg_q.exact ? OwedWidth'(piece >> 4) : '0;
    end else if (owed_q != '0) begin
      seg_q.tchunk <= next_pos.chunk;
      seg_q.col <= next_pos.col;
      owed_q <= owed_q - run_step;
    end
  end

  // BURST
  assign burst_valid_o = seg_valid_q && !drop_i[seg_q.ctx] && (owed_q == '0);
  assign burst_o.ctx = seg_q.ctx;
  assign burst_o.addr = seg_q.addr;
  assign burst_o.tchunk = seg_q.tchunk;
  assign burst_o.col = seg_q.col;
  assign burst_o.len = 4'(beats - 1'b1);
  assign burst_o.wide = wide;
  assign burst_o.bytes = 11'(piece);
  assign busy_o = seg_valid_q;

  // CHECKS
  `YWM_ASSERT(beats_in_range, seg_valid_q |-> (beats != '0) && (beats <= 5'd16))
  `YWM_ASSERT(
      no_page_cross,
      burst_valid_o |-> ({1'b0, seg_q.addr[11:0]} + (wide ? 13'(beats) << 6 : 13'(beats) << 4) - (wide ? 13'(seg_q.addr[5:0]) : 13'(seg_q.addr[3:0]))) <= 13'd4096)
  `YWM_ASSERT(exact_is_chunked,
              (seg_valid_q && seg_q.exact) |-> (seg_q.addr[3:0] == '0) && (seg_q.bytes[3:0] == '0))
  `YWM_ASSERT(narrow_in_block,
              (seg_valid_q && !wide) |-> (7'(seg_q.addr[5:0]) + 7'(piece) <= 7'd64))
  `YWM_ASSERT(wide_ends_on_block,
              (seg_valid_q && seg_q.exact && wide) |-> (6'(seg_q.addr[5:0] + 6'(piece)) == '0))
  `YWM_ASSERT(segment_not_empty, seg_valid_q |-> (seg_q.bytes != '0))
  `YWM_ASSERT(col_in_row, (seg_valid_q && seg_q.exact) |-> (seg_q.col < seg_q.shape.chunks))
  `YWM_ASSERT(burst_stable, (burst_valid_o && !burst_ready_i && !drop_i[seg_q.ctx]) |=> $stable
                            (burst_o))

endmodule
