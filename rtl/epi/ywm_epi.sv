// Epilogue that streams accumulator rows to the tile DMA as 64-byte beats.
module ywm_epi
  import ywm_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // selects the FP8 converters, which raw mode does not need
    parameter bit EnFp8Out = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     req_valid_i,
    output logic     req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // in-bounds ranges bound the absolute maximum only
    input  epi_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // ACCUMULATOR ROW SEGMENTS
    output acc_seg_req_t acc_rd_req_o,
    input  logic         acc_rd_ready_i,
    input  acc_seg_rsp_t acc_rd_rsp_i,

    // SCALE AND BIAS VECTORS
    output tmem_rd_req_t                tmem_rd_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // scale and bias loads are not built in raw mode
    input  logic         [DmaLanes-1:0] tmem_rd_gnt_i,
    input  tmem_rd_rsp_t                tmem_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // BEATS TO THE DMA
    output logic      beat_valid_o,
    input  logic      beat_ready_i,
    output epi_beat_t beat_o
);

  `include "ywm_assert.svh"

  localparam int unsigned SegDepth = 4;
  localparam int unsigned SegPtrWidth = $clog2(SegDepth);
  localparam int unsigned BeatWords = AxiDataWidth / AccWordWidth;
  localparam int unsigned PosWidth = 9;
  localparam int unsigned LastRow = AccRows - 1;

  typedef logic [AccSegWords-1:0][AccWordWidth-1:0] segment_t;

  // REQUEST
  /* verilator lint_off UNUSEDSIGNAL */  // format and scaling fields wait for the converters
  epi_params_t params_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic busy_q, issuing_q;
  logic [PosWidth-1:0] row_end_q;  // last word position + 1, from the first segment start
  logic [3:0] row_segs_q;
  logic [1:0] first_offset_q;  // column offset inside the first segment, in 8-word steps
  logic [2:0] first_seg_q;
  logic finish;

  assign req_ready_o = !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      params_q <= '0;
      row_end_q <= '0;
      row_segs_q <= '0;
      first_offset_q <= '0;
      first_seg_q <= '0;
    end else if (req_valid_i && req_ready_o) begin
      logic [PosWidth-1:0] row_end;
      busy_q   <= 1'b1;
      params_q <= req_i.params;
      row_end = PosWidth'({req_i.params.col_block[1:0], 3'b000})
                + PosWidth'({req_i.params.n_blocks_m1, 3'b111}) + 1'b1;
      row_end_q <= row_end;
      row_segs_q <= 4'((row_end + PosWidth'(31)) >> 5);
      first_offset_q <= req_i.params.col_block[1:0];
      first_seg_q <= req_i.params.col_block[4:2];
    end else if (finish) begin
      busy_q <= 1'b0;
    end
  end

  // SEGMENT READS
  logic [5:0] rd_row_q;
  logic [3:0] rd_seg_q;
  logic rd_fire, rd_last;
  logic [SegPtrWidth:0] credits_used_q;
  logic [1:0] pop_count;

  assign rd_last = (rd_row_q == 6'(LastRow)) && (rd_seg_q == row_segs_q - 1'b1);
  assign acc_rd_req_o.valid = issuing_q && (credits_used_q < (SegPtrWidth + 1)'(SegDepth));
  assign acc_rd_req_o.tile = params_q.tile;
  assign acc_rd_req_o.row = rd_row_q;
  assign acc_rd_req_o.seg = first_seg_q + 3'(rd_seg_q);
  assign rd_fire = acc_rd_req_o.valid && acc_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      rd_row_q <= '0;
      rd_seg_q <= '0;
      credits_used_q <= '0;
    end else begin
      if (req_valid_i && req_ready_o) begin
        issuing_q <= 1'b1;
        rd_row_q  <= '0;
        rd_seg_q  <= '0;
      end else if (rd_fire) begin
        if (rd_last) issuing_q <= 1'b0;
        if (rd_seg_q == row_segs_q - 1'b1) begin
          rd_seg_q <= '0;
          rd_row_q <= rd_row_q + 1'b1;
        end else begin
          rd_seg_q <= rd_seg_q + 1'b1;
        end
      end
      credits_used_q <= credits_used_q + (SegPtrWidth + 1)'(rd_fire) - (SegPtrWidth + 1)'(pop_count);
    end
  end

  // SEGMENT BUFFER
  segment_t [SegDepth-1:0] seg_q;
  logic [SegPtrWidth-1:0] seg_rd_q, seg_wr_q;
  logic [SegPtrWidth:0] seg_count_q;
  segment_t seg_head;
  /* verilator lint_off UNUSEDSIGNAL */  // a beat takes at most one column block from it
  segment_t seg_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seg_head = seg_q[seg_rd_q];
  assign seg_next = seg_q[seg_rd_q+1'b1];

  always_ff @(posedge clk_i) begin
    if (acc_rd_rsp_i.valid) seg_q[seg_wr_q] <= acc_rd_rsp_i.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_rd_q <= '0;
      seg_wr_q <= '0;
      seg_count_q <= '0;
    end else begin
      if (acc_rd_rsp_i.valid) seg_wr_q <= seg_wr_q + 1'b1;
      seg_rd_q <= seg_rd_q + SegPtrWidth'(pop_count);
      seg_count_q <= seg_count_q + (SegPtrWidth + 1)'(acc_rd_rsp_i.valid)
                     - (SegPtrWidth + 1)'(pop_count);
    end
  end

  // BEAT PACKING
  // Positions count words from the start of the row's first segment. A beat that starts at word
  // 24 of a segment takes its upper half from the next segment.
  logic [5:0] pk_row_q;
  logic [PosWidth-1:0] pos_q, pos_next;
  logic [3:0] pk_seg_q;
  logic [4:0] in_seg;
  logic spans, row_done, pk_ready, beat_load, beat_valid_q;
  logic [PosWidth-1:0] words_left;
  logic [BeatWords-1:0][AccWordWidth-1:0] beat_words;
  epi_beat_t beat_q;

  assign in_seg = 5'(pos_q - {pk_seg_q, 5'd0});
  assign words_left = row_end_q - pos_q;
  assign spans = (in_seg > 5'(AccSegWords - BeatWords)) && (words_left > PosWidth'(AccSegWords) - PosWidth'(in_seg));
  assign row_done = (words_left <= PosWidth'(BeatWords));
  assign pk_ready = busy_q && (spans ? (seg_count_q >= 2) : (seg_count_q >= 1));
  assign beat_load = pk_ready && (!beat_valid_q || beat_ready_i);
  assign pos_next = pos_q + PosWidth'(BeatWords);

  // Beats start on 8-word steps, so a 4-way select of the two oldest segments is enough
  always_comb begin
    logic [AccSegWords+BlockCols-1:0][AccWordWidth-1:0] pair;
    pair = {seg_next[BlockCols-1:0], seg_head};
    unique case (in_seg[4:3])
      2'd0: beat_words = pair[15:0];
      2'd1: beat_words = pair[23:8];
      2'd2: beat_words = pair[31:16];
      default: beat_words = pair[39:24];
    endcase
  end

  always_comb begin
    pop_count = '0;
    if (beat_load) begin
      if (row_done) pop_count = spans ? 2'd2 : 2'd1;
      else if (4'(pos_next >> 5) != pk_seg_q) pop_count = 2'd1;
    end
  end

  assign finish = beat_load && row_done && (pk_row_q == 6'(LastRow));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_row_q <= '0;
      pos_q <= '0;
      pk_seg_q <= '0;
      beat_valid_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (req_valid_i && req_ready_o) begin
        pk_row_q <= '0;
        pos_q <= PosWidth'({req_i.params.col_block[1:0], 3'b000});
        pk_seg_q <= '0;
      end else if (beat_load) begin
        if (row_done) begin
          pk_row_q <= pk_row_q + 1'b1;
          pos_q <= PosWidth'({first_offset_q, 3'b000});
          pk_seg_q <= '0;
        end else begin
          pos_q <= pos_next;
          pk_seg_q <= 4'(pos_next >> 5);
        end
      end

      if (beat_valid_q && beat_ready_i) beat_valid_q <= 1'b0;
      if (beat_load) begin
        beat_valid_q <= 1'b1;
        beat_q.data <= beat_words;
        beat_q.bytes <= row_done ? 7'(words_left << 2) : 7'd64;
        beat_q.row_last <= row_done;
        beat_q.amax <= 1'b0;
      end
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;

  // SCALE AND BIAS PORT
  // Scale, bias, activation and conversion are not built yet; the port stays idle.
  assign tmem_rd_req_o = '0;

  // CHECKS
  `YWM_ASSERT_HANDSHAKE(beat_hs, beat_valid_o, beat_ready_i, beat_o)
  `YWM_ASSERT_HANDSHAKE(acc_rd_hs, acc_rd_req_o.valid, acc_rd_ready_i, acc_rd_req_o)
  `YWM_ASSERT(segment_room, acc_rd_rsp_i.valid |-> (seg_count_q < (SegPtrWidth + 1)'(SegDepth)))
  `YWM_ASSERT(pop_available, (SegPtrWidth + 1)'(pop_count) <= seg_count_q)
  `YWM_ASSERT(
      columns_in_tile,
      (req_valid_i && req_ready_o) |-> ({1'b0, req_i.params.col_block} + {1'b0, req_i.params.n_blocks_m1}) < 6'd32)
  `YWM_ASSERT(
      only_raw_built,
      (req_valid_i && req_ready_o) |-> (req_i.params.out_fmt == OUT_RAW) && !req_i.params.scale_en && !req_i.params.bias_en && !req_i.params.relu && !req_i.params.amax_en)

endmodule
