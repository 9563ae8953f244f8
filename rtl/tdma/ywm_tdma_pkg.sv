// Internal transactions of the tile DMA.
package ywm_tdma_pkg;

  import ywm_pkg::*;

  localparam int unsigned CtxWidth = 2;
  localparam int unsigned NumCtx = 4;
  localparam int unsigned RowBytesWidth = 15;
  localparam int unsigned SegBytesWidth = 24;
  localparam int unsigned UnitAddrWidth = AxiAddrWidth - 4;
  localparam int unsigned AxiEndWidth = AxiAddrWidth + 1;  // exclusive end, up to 2^40
  localparam int unsigned ReadTagWidth = 5;
  localparam int unsigned WriteTagWidth = 4;
  localparam int unsigned ByteCountWidth = 32;

  // A merged run of rows is handed to the cutter once it holds this many bytes, so the first
  // bursts of a long contiguous box do not wait for the walker to reach its last row.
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
  } row_t;

  // Contiguous in-bounds bytes
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic exact;
    logic [AxiAddrWidth-1:0] addr;
    logic [ChunkAddrWidth-1:0] tchunk;
    logic [SegBytesWidth-1:0] bytes;
  } seg_t;

  // One AXI burst
  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic [AxiAddrWidth-1:0] addr;
    logic [ChunkAddrWidth-1:0] tchunk;
    logic [3:0] len;
    logic wide;  // 64-byte beats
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

endpackage
