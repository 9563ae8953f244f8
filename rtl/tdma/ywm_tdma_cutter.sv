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

  seg_t seg_q;
  logic seg_valid_q;
  logic dropping, final_piece, advance;
  logic [4:0] beats, to_page, wide_beats, narrow_beats;
  logic [SegBytesWidth-1:0] blocks;
  logic [SegBytesWidth-1:0] piece;
  logic wide;

  // BURST SIZE
  always_comb begin
    blocks  = '0;
    to_page = 5'd16;
    if (seg_q.addr[11:6] > 6'd48) to_page = 5'(7'd64 - 7'(seg_q.addr[11:6]));
    wide_beats = 5'd16;
    if (seg_q.exact) begin
      if (seg_q.bytes[SegBytesWidth-1:6] < (SegBytesWidth - 6)'(16))
        wide_beats = 5'(seg_q.bytes[10:6]);
    end else begin
      blocks = (SegBytesWidth'(seg_q.addr[5:0]) + seg_q.bytes + SegBytesWidth'(63)) >> 6;
      if (blocks < SegBytesWidth'(16)) wide_beats = 5'(blocks);
    end
    if (to_page < wide_beats) wide_beats = to_page;

    narrow_beats = 5'(seg_q.bytes[5:4]);
    if (seg_q.addr[5:4] != 2'd0) begin
      narrow_beats = 5'(3'd4 - 3'(seg_q.addr[5:4]));
      if (seg_q.bytes < SegBytesWidth'(narrow_beats) << 4) narrow_beats = 5'(seg_q.bytes[5:4]);
    end

    wide  = !seg_q.exact || ((seg_q.addr[5:4] == 2'd0) && (seg_q.bytes >= SegBytesWidth'(64)));
    beats = wide ? wide_beats : narrow_beats;
    if (!seg_q.exact) begin
      piece = (SegBytesWidth'(beats) << 6) - SegBytesWidth'(seg_q.addr[5:0]);
      if (piece > seg_q.bytes) piece = seg_q.bytes;
    end else begin
      piece = wide ? SegBytesWidth'(beats) << 6 : SegBytesWidth'(beats) << 4;
    end
  end

  assign dropping = seg_valid_q && drop_i[seg_q.ctx];
  assign final_piece = (piece == seg_q.bytes);
  assign advance = burst_valid_o && burst_ready_i;
  assign seg_ready_o = !seg_valid_q || dropping || (advance && final_piece);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q <= '0;
      seg_valid_q <= 1'b0;
    end else if (seg_valid_i && seg_ready_o) begin
      seg_q <= seg_i;
      seg_valid_q <= 1'b1;
    end else if (dropping || (advance && final_piece)) begin
      seg_valid_q <= 1'b0;
    end else if (advance) begin
      seg_q.addr   <= seg_q.addr + AxiAddrWidth'(piece);
      seg_q.tchunk <= seg_q.tchunk + ChunkAddrWidth'(piece >> 4);
      seg_q.bytes  <= seg_q.bytes - piece;
    end
  end

  // BURST
  assign burst_valid_o = seg_valid_q && !drop_i[seg_q.ctx];
  assign burst_o.ctx = seg_q.ctx;
  assign burst_o.addr = seg_q.addr;
  assign burst_o.tchunk = seg_q.tchunk;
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
  `YWM_ASSERT(segment_not_empty, seg_valid_q |-> (seg_q.bytes != '0))
  `YWM_ASSERT(burst_stable, (burst_valid_o && !burst_ready_i && !drop_i[seg_q.ctx]) |=> $stable
                            (burst_o))

endmodule
