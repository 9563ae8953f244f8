// Epilogue that turns accumulator rows into output beats for the tile DMA.
module ywm_epi
  import ywm_pkg::*;
#(
    parameter bit EnFp8Out = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  epi_req_t req_i,

    // ACCUMULATOR ROW SEGMENTS
    output acc_seg_req_t acc_rd_req_o,
    input  logic         acc_rd_ready_i,
    input  acc_seg_rsp_t acc_rd_rsp_i,

    // SCALE AND BIAS VECTORS
    output tmem_rd_req_t                tmem_rd_req_o,
    input  logic         [DmaLanes-1:0] tmem_rd_rdy_i,
    input  tmem_rd_rsp_t                tmem_rd_rsp_i,

    // BEATS TO THE DMA
    output logic      beat_valid_o,
    input  logic      beat_ready_i,
    output epi_beat_t beat_o
);

  `include "ywm_assert.svh"

  localparam int unsigned Lanes = AccSegWords;
  localparam int unsigned SegDepth = 4;
  localparam int unsigned SegPtrWidth = $clog2(SegDepth);
  localparam int unsigned PosWidth = 9;
  localparam int unsigned LastRow = AccRows - 1;
  localparam int unsigned Stages = 9;  // lane registers after the group register
  localparam int unsigned ValueStage = 7;  // fma result after ReLU
  localparam logic [31:0] ScaleOne = 32'h3F80_0000;
  localparam logic [31:0] BiasNegZero = 32'h8000_0000;

  typedef logic [Lanes-1:0][AccWordWidth-1:0] segment_t;

  typedef struct packed {
    logic valid;
    logic [2:0] group;
    logic row_in;  // row inside the tensor
    logic row_last;  // last group of its row
    logic tile_last;
  } meta_t;

  // REQUEST
  out_fmt_e out_fmt_q;
  logic tile_q, relu_q, scale_en_q, bias_en_q, amax_en_q, acc_int_q;
  logic busy_q, start, finish, raw, lanes_on;
  logic [PosWidth-1:0] cols_q;  // N
  logic [3:0] row_segs_q;
  logic [2:0] groups_m1_q;
  logic spans_q;  // the last group of a row takes words from one more segment
  logic [1:0] first_offset_q;  // column offset inside the first segment, in 8-word steps
  logic [2:0] first_seg_q;
  logic [6:0] row_lo_q, row_hi_q;
  logic [8:0] col_lo_q, col_hi_q;

  assign req_ready_o = !busy_q;
  assign start = req_valid_i && req_ready_o;
  assign raw = (out_fmt_q == OUT_RAW);
  assign lanes_on = !raw || amax_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      out_fmt_q <= OUT_RAW;
      tile_q <= 1'b0;
      relu_q <= 1'b0;
      scale_en_q <= 1'b0;
      bias_en_q <= 1'b0;
      amax_en_q <= 1'b0;
      acc_int_q <= 1'b0;
      cols_q <= '0;
      row_segs_q <= '0;
      groups_m1_q <= '0;
      spans_q <= 1'b0;
      first_offset_q <= '0;
      first_seg_q <= '0;
      row_lo_q <= '0;
      row_hi_q <= '0;
      col_lo_q <= '0;
      col_hi_q <= '0;
    end else if (start) begin
      logic [PosWidth-1:0] cols, row_end;
      logic [3:0] groups;
      busy_q <= 1'b1;
      out_fmt_q <= req_i.params.out_fmt;
      tile_q <= req_i.params.tile;
      relu_q <= req_i.params.relu;
      scale_en_q <= req_i.params.scale_en;
      bias_en_q <= req_i.params.bias_en;
      amax_en_q <= req_i.params.amax_en;
      acc_int_q <= req_i.params.acc_int;
      cols = PosWidth'({req_i.params.n_blocks_m1, 3'b111}) + 1'b1;
      row_end = PosWidth'({req_i.params.col_block[1:0], 3'b000}) + cols;
      groups = 4'(req_i.params.n_blocks_m1[4:2]) + 4'd1;
      cols_q <= cols;
      row_segs_q <= 4'((row_end + PosWidth'(31)) >> 5);
      groups_m1_q <= req_i.params.n_blocks_m1[4:2];
      spans_q <= row_end > {groups, 5'd0};
      first_offset_q <= req_i.params.col_block[1:0];
      first_seg_q <= req_i.params.col_block[4:2];
      row_lo_q <= req_i.row_lo;
      row_hi_q <= req_i.row_hi;
      col_lo_q <= req_i.col_lo;
      col_hi_q <= req_i.col_hi;
    end else if (finish) begin
      busy_q <= 1'b0;
    end
  end

  // SEGMENT READS
  logic issuing_q;
  logic [5:0] rd_row_q;
  logic [3:0] rd_seg_q;
  logic rd_fire, rd_last, pop;
  logic [SegPtrWidth:0] credits_used_q;

  assign rd_last = (rd_row_q == 6'(LastRow)) && (rd_seg_q == row_segs_q - 1'b1);
  assign acc_rd_req_o.valid = issuing_q && (credits_used_q < (SegPtrWidth + 1)'(SegDepth));
  assign acc_rd_req_o.tile = tile_q;
  assign acc_rd_req_o.row = rd_row_q;
  assign acc_rd_req_o.seg = first_seg_q + 3'(rd_seg_q);
  assign rd_fire = acc_rd_req_o.valid && acc_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      rd_row_q <= '0;
      rd_seg_q <= 4'd0;
      credits_used_q <= '0;
    end else begin
      if (start) begin
        issuing_q <= 1'b1;
        rd_row_q  <= '0;
        rd_seg_q  <= 4'd0;
      end else if (rd_fire) begin
        if (rd_last) issuing_q <= 1'b0;
        if (rd_seg_q == row_segs_q - 1'b1) begin
          rd_seg_q <= '0;
          rd_row_q <= rd_row_q + 1'b1;
        end else begin
          rd_seg_q <= rd_seg_q + 1'b1;
        end
      end
      credits_used_q <= credits_used_q + (SegPtrWidth + 1)'(rd_fire) - (SegPtrWidth + 1)'(pop);
    end
  end

  // SEGMENT BUFFER
  segment_t [SegDepth-1:0] seg_q;
  logic [SegPtrWidth-1:0] seg_rd_q, seg_wr_q;
  logic [SegPtrWidth:0] seg_count_q;
  segment_t head;
  logic head_ok;

  assign head = seg_q[seg_rd_q];
  assign head_ok = (seg_count_q != '0);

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
      if (pop) seg_rd_q <= seg_rd_q + 1'b1;
      seg_count_q <= seg_count_q + (SegPtrWidth + 1)'(acc_rd_rsp_i.valid) - (SegPtrWidth + 1)'(pop);
    end
  end

  // GROUP FORMING
  // Group g of a row holds region columns 32g to 32g + 31. With a column offset inside the
  // segment it takes the tail of one segment (held in prev_q) and the head of the next.
  // The first segment of such a row only primes prev_q, and a last group that ends inside
  // prev_q goes out without a new segment while the next row is primed.
  logic advance, vec_ready, run, forming_q, have_prev_q, offset, group_last, needs_next;
  logic form, prime, flush;
  logic [5:0] fm_row_q;
  logic [2:0] fm_group_q;
  segment_t formed;
  logic [Lanes-9:0][AccWordWidth-1:0] prev_q;  // words 8 to 31 of the previous segment
  meta_t formed_meta;

  assign run = busy_q && forming_q && advance && vec_ready;
  assign offset = (first_offset_q != '0);
  assign group_last = (fm_group_q == groups_m1_q);
  assign needs_next = !group_last || spans_q;
  assign prime = run && offset && !have_prev_q && head_ok;
  assign flush = run && offset && have_prev_q && !needs_next;
  assign form = run && (offset ? (have_prev_q && (!needs_next || head_ok)) : head_ok);
  assign pop = prime || (form && (!offset || needs_next)) || (flush && head_ok);

  always_comb begin
    logic [Lanes+15:0][AccWordWidth-1:0] pair;
    pair = {head[Lanes-9:0], prev_q};
    unique case (first_offset_q)
      2'd0: formed = head;
      2'd1: formed = pair[Lanes-1:0];
      2'd2: formed = pair[Lanes+7:8];
      default: formed = pair[Lanes+15:16];
    endcase
  end

  always_comb begin
    formed_meta.valid = form;
    formed_meta.group = fm_group_q;
    formed_meta.row_in = ({1'b0, fm_row_q} >= row_lo_q) && ({1'b0, fm_row_q} < row_hi_q);
    formed_meta.row_last = group_last;
    formed_meta.tile_last = group_last && (fm_row_q == 6'(LastRow));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forming_q <= 1'b0;
      have_prev_q <= 1'b0;
      fm_row_q <= '0;
      fm_group_q <= '0;
    end else if (start) begin
      forming_q <= 1'b1;
      have_prev_q <= 1'b0;
      fm_row_q <= '0;
      fm_group_q <= '0;
    end else begin
      if (prime || (flush && head_ok)) have_prev_q <= 1'b1;
      else if ((form && group_last) || flush) have_prev_q <= 1'b0;
      if (form) begin
        fm_group_q <= group_last ? 3'd0 : fm_group_q + 1'b1;
        if (group_last) fm_row_q <= fm_row_q + 1'b1;
        if (formed_meta.tile_last) forming_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop && offset) prev_q <= head[Lanes-1:8];
  end

  // VALUE PIPELINE
  // Every stage register moves together on advance, which comes from the output buffer.
  meta_t [Stages:0] meta_q;
  segment_t words_q;
  logic [Lanes-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else if (advance) begin
      meta_q[0] <= formed_meta;
      for (int s = 1; s <= Stages; s++) begin
        meta_q[s] <= meta_q[s-1];
      end
      meta_q[1].valid <= meta_q[0].valid && lanes_on;
      meta_q[ValueStage+1].valid <= meta_q[ValueStage].valid && !raw;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) words_q <= formed;
  end

  // In-bounds columns of the group reaching the fma output
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int l = 0; l < Lanes; l++) begin
        logic [8:0] column;
        column = 9'({meta_q[ValueStage-1].group, 5'(l)});
        mask_q[l] <= meta_q[ValueStage-1].row_in && (column >= col_lo_q) && (column < col_hi_q);
      end
    end
  end

  // SCALE AND BIAS
  logic [Lanes-1:0][31:0] vec_scale, vec_bias;

  ywm_epi_vec u_vec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .scale_en_i   (req_i.params.scale_en && (req_i.params.out_fmt != OUT_RAW)),
      .bias_en_i    (req_i.params.bias_en && (req_i.params.out_fmt != OUT_RAW)),
      .scale_base_i (req_i.params.scale_base),
      .bias_base_i  (req_i.params.bias_base),
      .n_blocks_m1_i(req_i.params.n_blocks_m1),
      .ready_o      (vec_ready),
      .tmem_rd_req_o(tmem_rd_req_o),
      .tmem_rd_rdy_i(tmem_rd_rdy_i),
      .tmem_rd_rsp_i(tmem_rd_rsp_i),
      .group_i      (meta_q[1].group),
      .scale_o      (vec_scale),
      .bias_o       (vec_bias)
  );

  // LANES
  // A raw tile without the maximum leaves the lanes idle.
  logic [Lanes-1:0][31:0] lane_value, lane_out;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    ywm_epi_lane #(
        .EnFp8Out(EnFp8Out)
    ) u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (advance && lanes_on),
        .int_i  (acc_int_q),
        .relu_i (relu_q && !raw),
        .fmt_i  (out_fmt_q),
        .word_i (words_q[l]),
        .scale_i((scale_en_q && !raw) ? vec_scale[l] : ScaleOne),
        .bias_i ((bias_en_q && !raw) ? vec_bias[l] : BiasNegZero),
        .value_o(lane_value[l]),
        .out_o  (lane_out[l])
    );
  end

  // ABSOLUTE MAXIMUM
  logic amax_done;
  logic [31:0] amax;

  ywm_epi_amax #(
      .Lanes(Lanes)
  ) u_amax (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start),
      .valid_i(advance && meta_q[ValueStage].valid && amax_en_q),
      .last_i (advance && meta_q[ValueStage].valid && amax_en_q && meta_q[ValueStage].tile_last),
      .mask_i (mask_q),
      .value_i(lane_value),
      .done_o (amax_done),
      .amax_o (amax)
  );

  // OUTPUT BEATS
  // Raw words skip the lanes, which then run only for the absolute maximum.
  logic push, push_row_last, push_tile_last;
  logic [2:0] push_group;

  assign push = advance && (raw ? meta_q[0].valid : meta_q[Stages].valid);
  assign push_group = raw ? meta_q[0].group : meta_q[Stages].group;
  assign push_row_last = raw ? meta_q[0].row_last : meta_q[Stages].row_last;
  assign push_tile_last = raw ? meta_q[0].tile_last : meta_q[Stages].tile_last;

  ywm_epi_pack u_pack (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start),
      .fmt_i           (out_fmt_q),
      .amax_en_i       (amax_en_q),
      .cols_i          (cols_q),
      .push_i          (push),
      .push_data_i     (raw ? words_q : lane_out),
      .push_group_i    (push_group),
      .push_row_last_i (push_row_last),
      .push_tile_last_i(push_tile_last),
      .room_o          (advance),
      .amax_done_i     (amax_done),
      .amax_i          (amax),
      .beat_valid_o    (beat_valid_o),
      .beat_ready_i    (beat_ready_i),
      .beat_o          (beat_o),
      .done_o          (finish)
  );

  // CHECKS
  `YWM_ASSERT_HANDSHAKE(acc_rd_hs, acc_rd_req_o.valid, acc_rd_ready_i, acc_rd_req_o)
  `YWM_ASSERT(segment_room, acc_rd_rsp_i.valid |-> (seg_count_q < (SegPtrWidth + 1)'(SegDepth)))
  `YWM_ASSERT(pop_available, pop |-> head_ok)
  `YWM_ASSERT(columns_in_tile,
              start |-> ({1'b0, req_i.params.col_block} + {1'b0, req_i.params.n_blocks_m1}) < 6'd32)
  `YWM_ASSERT(format_known, start |-> (req_i.params.out_fmt <= OUT_E5M2))
  `YWM_ASSERT(fp8_built, start |-> EnFp8Out || !(req_i.params.out_fmt inside {OUT_E4M3, OUT_E5M2}))
  `YWM_ASSERT(bounds_ordered,
              start |-> (req_i.row_lo <= req_i.row_hi) && (req_i.col_lo <= req_i.col_hi))
  logic [Stages:0] stage_valid;

  always_comb begin
    for (int s = 0; s <= Stages; s++) stage_valid[s] = meta_q[s].valid;
  end

  `YWM_ASSERT(pipeline_empty_at_start,
              start |-> (stage_valid == '0) && (seg_count_q == '0) && !have_prev_q)
  for (genvar l = 0; l < Lanes; l++) begin : g_lane_checks
    `YWM_ASSERT(value_nan_canonical,
                (meta_q[ValueStage].valid && (lane_value[l][30:23] == 8'hFF) &&
                                      (lane_value[l][22:0] != '0)) |-> (lane_value[l] == 32'h7FC0_0000))
  end

endmodule
