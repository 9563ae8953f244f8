// Output buffer that packs converted value groups into 64-byte beats for the tile DMA.
module ywm_epi_pack
  import ywm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic           start_i,
    input out_fmt_e       fmt_i,
    input logic           amax_en_i,
    input logic     [8:0] cols_i,     // N

    // GROUPS
    input  logic                         push_i,
    input  logic [AccSegWords-1:0][31:0] push_data_i,
    input  logic [            2:0]       push_group_i,
    input  logic                         push_row_last_i,
    input  logic                         push_tile_last_i,
    output logic                         room_o,

    // ABSOLUTE MAXIMUM
    input logic        amax_done_i,
    input logic [31:0] amax_i,

    // BEATS
    output logic      beat_valid_o,
    input  logic      beat_ready_i,
    output epi_beat_t beat_o,
    output logic      done_o
);

  `include "ywm_assert.svh"

  localparam int unsigned Depth = 2;
  localparam int unsigned BeatWords = AxiDataWidth / 32;
  localparam int unsigned HalfBeatBits = AxiDataWidth / 2;

  typedef struct packed {
    logic [AccSegWords-1:0][31:0] data;
    logic [2:0] group;
    logic row_last;
    logic tile_last;
  } group_t;

  // GROUP FIFO
  // The pipeline moves only while an entry is free at the start of the cycle, which keeps
  // its stall enable a register compare and still lets one group in and one out per cycle.
  group_t [Depth-1:0] fifo_q;
  logic rd_ptr_q, wr_ptr_q;
  logic [1:0] count_q;
  logic pop;
  group_t head;

  assign room_o = (count_q < 2'(Depth));
  assign head   = fifo_q[rd_ptr_q];

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      fifo_q[wr_ptr_q] <= '{
          data: push_data_i,
          group: push_group_i,
          row_last: push_row_last_i,
          tile_last: push_tile_last_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= 1'b0;
      wr_ptr_q <= 1'b0;
      count_q  <= '0;
    end else begin
      if (push_i) wr_ptr_q <= !wr_ptr_q;
      if (pop) rd_ptr_q <= !rd_ptr_q;
      count_q <= count_q + 2'(push_i) - 2'(pop);
    end
  end

  // BEAT SELECTION
  logic wide, narrow;
  logic [8:0] words_left;  // columns from the head group to the row end
  logic beat_free, second_half, holds_low, emit, last_of_group;
  logic half_q, amax_wait_q;
  logic [HalfBeatBits-1:0] low_q;
  logic [AxiDataWidth-1:0] data16, data_d;
  logic [HalfBeatBits-1:0] data8;
  logic [6:0] bytes_d;

  assign wide = (fmt_i == OUT_RAW) || (fmt_i == OUT_FP32);
  assign narrow = (fmt_i == OUT_E4M3) || (fmt_i == OUT_E5M2);
  assign words_left = cols_i - {head.group, 5'd0};
  assign beat_free = !beat_valid_o || beat_ready_i;
  assign second_half = wide && (words_left > 9'd16);
  assign last_of_group = !second_half || half_q;

  // An even FP8 group waits in low_q for its odd partner unless it ends the row.
  assign holds_low = narrow && !head.group[0] && !head.row_last;

  always_comb begin
    for (int i = 0; i < AccSegWords; i++) begin
      data16[16*i+:16] = head.data[i][15:0];
      data8[8*i+:8] = head.data[i][7:0];
    end
  end

  always_comb begin
    data_d  = '0;
    bytes_d = '0;
    if (wide) begin
      data_d = half_q ? head.data[2*BeatWords-1:BeatWords] : head.data[BeatWords-1:0];
      if (half_q) bytes_d = (words_left >= 9'd32) ? 7'd64 : 7'((words_left - 9'd16) << 2);
      else bytes_d = (words_left >= 9'd16) ? 7'd64 : 7'(words_left << 2);
    end else if (!narrow) begin
      data_d  = data16;
      bytes_d = (words_left >= 9'd32) ? 7'd64 : 7'(words_left << 1);
    end else if (head.group[0]) begin
      data_d  = {data8, low_q};
      bytes_d = (words_left >= 9'd32) ? 7'd64 : 7'(words_left + 9'd32);
    end else begin
      data_d  = {{HalfBeatBits{1'b0}}, data8};
      bytes_d = 7'(words_left);
    end
  end

  assign emit = (count_q != '0) && !holds_low && beat_free && !amax_wait_q;
  assign pop  = (count_q != '0) && !amax_wait_q && (holds_low || (emit && last_of_group));

  // BEAT REGISTER
  logic beat_valid_q, final_q, amax_load;
  epi_beat_t beat_q;

  assign amax_load = amax_wait_q && amax_done_i && beat_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      final_q <= 1'b0;
      half_q <= 1'b0;
      amax_wait_q <= 1'b0;
      low_q <= '0;
    end else if (start_i) begin
      half_q <= 1'b0;
      amax_wait_q <= 1'b0;
    end else begin
      if (beat_valid_q && beat_ready_i) beat_valid_q <= 1'b0;
      if (holds_low && pop) low_q <= data8;
      if (emit) begin
        beat_valid_q <= 1'b1;
        beat_q.data <= data_d;
        beat_q.bytes <= bytes_d;
        beat_q.row_last <= head.row_last && last_of_group;
        beat_q.amax <= 1'b0;
        final_q <= head.tile_last && last_of_group && !amax_en_i;
        half_q <= !last_of_group;
        amax_wait_q <= head.tile_last && last_of_group && amax_en_i;
      end else if (amax_load) begin
        beat_valid_q <= 1'b1;
        beat_q.data <= AxiDataWidth'(amax_i);
        beat_q.bytes <= 7'd4;
        beat_q.row_last <= 1'b1;
        beat_q.amax <= 1'b1;
        final_q <= 1'b1;
        amax_wait_q <= 1'b0;
      end
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;
  assign done_o = beat_valid_q && beat_ready_i && final_q;

  // CHECKS
  `YWM_ASSERT_HANDSHAKE(pack_beat, beat_valid_o, beat_ready_i, beat_o)
  `YWM_ASSERT(pack_no_overflow, push_i |-> (count_q < 2'(Depth)) || pop)
  `YWM_ASSERT(pack_no_underflow, pop |-> (count_q != '0))
  `YWM_ASSERT(pack_bytes_in_range, beat_valid_o |-> (beat_o.bytes != '0) && (beat_o.bytes <= 7'd64))
  `YWM_ASSERT(pack_idle_at_start, start_i |-> (count_q == '0) && !beat_valid_o && !amax_wait_q)

endmodule
