// Internal transactions of the tile DMA.
package ywm_tdma_pkg;

  import ywm_pkg::*;

  localparam int unsigned CtxWidth = 2;
  localparam int unsigned NumCtx = 4;
  localparam int unsigned RowBytesWidth = 15;
  localparam int unsigned RowChunksWidth = RowBytesWidth - 4;
  localparam int unsigned SegBytesWidth = 24;
  localparam int unsigned UnitAddrWidth = AxiAddrWidth - 4;
  localparam int unsigned AxiEndWidth = AxiAddrWidth + 1;  // exclusive end, up to 2^40
  localparam int unsigned ReadTagWidth = 5;
  localparam int unsigned WriteTagWidth = 4;
  localparam int unsigned ByteCountWidth = 32;

  // Largest merged run of rows. A run is handed to the cutter once the next row would not
  // fit, so the first bursts of a long contiguous box do not wait for the walker's last row.
  localparam int unsigned MergeBytes = 2048;

  localparam logic [3:0] AxiCacheValue = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AxiProtValue = 3'b000;
  localparam logic [3:0] AxiQosValue = 4'b0000;
  localparam logic [2:0] AxiSizeWide = 3'd6;
  localparam logic [2:0] AxiSizeNarrow = 3'd4;

  // Walker command
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic drain;  // walk every row even when killed
    logic more;  // another walk of the same command follows
    logic amax;  // one-element box of the absolute maximum
    tensor_desc_t tensor;
    box_t box;
    tmem_desc_t tmem;
  } walk_cmd_t;

  // One box row
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic in;  // some bytes of the row are inside the tensor
    logic last;
    logic amax;
    logic [AxiAddrWidth-1:0] addr;  // first in-bounds byte
    logic [AxiAddrWidth-1:0] row_addr;  // box element 0 of the row
    logic [ChunkAddrWidth-1:0] tchunk;  // tmem chunk of the row start
    logic [RowBytesWidth-1:0] lead;  // bytes before the in-bounds part
    logic [RowBytesWidth-1:0] in_bytes;
    logic [RowBytesWidth-1:0] row_bytes;
    logic [ChunkAddrWidth-1:0] stride;  // tmem chunks between rows
  } row_t;

  // Rows of a run in tmem
  typedef struct packed {
    logic [RowChunksWidth-1:0] chunks;  // in-bounds chunks of a row
    logic [ChunkAddrWidth-1:0] skip;    // stride less chunks
    logic [ChunkAddrWidth-1:0] skip3;   // three times skip
  } run_shape_t;

  // Place of a chunk of a run in tmem
  typedef struct packed {
    logic [ChunkAddrWidth-1:0] chunk;
    logic [RowChunksWidth-1:0] col;    // chunks before it in its row
  } tmem_pos_t;

  // Contiguous in-bounds bytes
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic exact;
    logic [AxiAddrWidth-1:0] addr;
    logic [ChunkAddrWidth-1:0] tchunk;
    logic [RowChunksWidth-1:0] col;
    run_shape_t shape;
    logic [SegBytesWidth-1:0] bytes;
  } seg_t;

  // One AXI burst
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic [AxiAddrWidth-1:0] addr;
    logic [ChunkAddrWidth-1:0] tchunk;
    logic [RowChunksWidth-1:0] col;
    logic [3:0] len;
    logic wide;  // 64-byte beats, the first may start inside its beat
    logic [10:0] bytes;  // bytes of the box inside the burst
  } burst_t;

  // Burst that still owes W beats
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic [3:0] len;
    logic from_acc;
    logic phantom;  // no AW was sent; data beats are only consumed
  } wburst_t;

  localparam int unsigned ChunkCountWidth = 10;

  // Zero fill of one row, lead piece then tail piece
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic [ChunkAddrWidth-1:0] lead_chunk;
    logic [ChunkCountWidth-1:0] lead_count;
    logic [ChunkAddrWidth-1:0] tail_chunk;
    logic [ChunkCountWidth-1:0] tail_count;
  } fill_t;

  // Up to four chunk writes
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic [DmaLanes-1:0] en;
    logic [DmaLanes-1:0][ChunkAddrWidth-1:0] chunk;
    logic [DmaLanes-1:0][ChunkWidth-1:0] data;
  } chunk_wr_t;

  // Place of the chunk that lies steps chunks after pos in its run, for steps up to 4. A row of
  // up to 3 chunks can end more than once within the steps.
  function automatic tmem_pos_t tmem_step(input tmem_pos_t pos, input run_shape_t shape,
                                          input logic [2:0] steps);
    logic [RowChunksWidth:0] sum;
    logic [2:0] wraps;
    logic [ChunkAddrWidth-1:0] skipped;
    tmem_pos_t next;
    sum = (RowChunksWidth + 1)'(pos.col) + (RowChunksWidth + 1)'(steps);
    next.col = pos.col;
    if (shape.chunks == RowChunksWidth'(1)) begin
      wraps = steps;
      next.col = '0;
    end else if (shape.chunks == RowChunksWidth'(2)) begin
      wraps = 3'(sum[2:1]);
      next.col = RowChunksWidth'(sum[0]);
    end else if (shape.chunks == RowChunksWidth'(3)) begin
      wraps = (sum >= (RowChunksWidth + 1)'(6)) ? 3'd2 : (sum >= (RowChunksWidth + 1)'(3)) ? 3'd1 : 3'd0;
      next.col = RowChunksWidth'(sum - (RowChunksWidth + 1)'({wraps[1:0], 1'b0} + wraps[1:0]));
    end else if (sum >= (RowChunksWidth + 1)'(shape.chunks)) begin
      wraps = 3'd1;
      next.col = RowChunksWidth'(sum - (RowChunksWidth + 1)'(shape.chunks));
    end else begin
      wraps = 3'd0;
      next.col = RowChunksWidth'(sum);
    end
    unique case (wraps)
      3'd0: skipped = '0;
      3'd1: skipped = shape.skip;
      3'd2: skipped = shape.skip << 1;
      3'd3: skipped = shape.skip3;
      default: skipped = shape.skip << 2;
    endcase
    next.chunk = pos.chunk + ChunkAddrWidth'(steps) + skipped;
    return next;
  endfunction

endpackage
