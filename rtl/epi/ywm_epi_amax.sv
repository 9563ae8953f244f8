// Running absolute maximum of the in-bounds values of a tile, as a pipelined max tree.
module ywm_epi_amax #(
    parameter int unsigned Lanes = 32
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic                   valid_i,
    input  logic                   last_i,   // last group of the tile
    input  logic [Lanes-1:0]       mask_i,   // lanes inside the tensor
    input  logic [Lanes-1:0][31:0] value_i,
    output logic                   done_o,
    output logic [     31:0]       amax_o
);

  `include "ywm_assert.svh"

  // With the sign cleared, FP32 codes order like their magnitudes, and every NaN the fma
  // produces is 0x7FC00000, which is above infinity. An integer maximum therefore also
  // returns the canonical NaN whenever one is present.
  typedef logic [30:0] mag_t;

  localparam int unsigned Stage1Width = Lanes / 4;
  localparam int unsigned Stage2Width = Stage1Width / 4;

  `YWM_STATIC_ASSERT(amax_lanes_supported, Lanes == 32)

  function automatic mag_t larger(input mag_t x, input mag_t y);
    return (x > y) ? x : y;
  endfunction

  // TREE LEVELS 1 AND 2
  mag_t [Stage1Width-1:0] level2;

  always_comb begin
    for (int i = 0; i < Stage1Width; i++) begin
      mag_t m0, m1, m2, m3;
      m0 = mask_i[4*i] ? value_i[4*i][30:0] : '0;
      m1 = mask_i[4*i+1] ? value_i[4*i+1][30:0] : '0;
      m2 = mask_i[4*i+2] ? value_i[4*i+2][30:0] : '0;
      m3 = mask_i[4*i+3] ? value_i[4*i+3][30:0] : '0;
      level2[i] = larger(larger(m0, m1), larger(m2, m3));
    end
  end

  mag_t [Stage1Width-1:0] t1_q;
  logic t1_valid_q, t1_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_last_q  <= 1'b0;
    end else begin
      t1_valid_q <= valid_i && !clear_i;
      t1_last_q  <= valid_i && last_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) t1_q <= level2;
  end

  // TREE LEVELS 3 AND 4
  mag_t [Stage2Width-1:0] level4;

  always_comb begin
    for (int i = 0; i < Stage2Width; i++) begin
      level4[i] = larger(larger(t1_q[4*i], t1_q[4*i+1]), larger(t1_q[4*i+2], t1_q[4*i+3]));
    end
  end

  mag_t [Stage2Width-1:0] t2_q;
  logic t2_valid_q, t2_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      t2_last_q  <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q && !clear_i;
      t2_last_q  <= t1_last_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_valid_q) t2_q <= level4;
  end

  // LAST LEVEL AND RUNNING MAXIMUM
  mag_t running_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      running_q <= '0;
      done_q <= 1'b0;
    end else if (t2_valid_q) begin
      running_q <= larger(running_q, larger(t2_q[0], t2_q[1]));
      done_q <= t2_last_q;
    end
  end

  assign done_o = done_q;
  assign amax_o = {1'b0, running_q};

  // CHECKS
  `YWM_ASSERT(amax_last_is_valid, last_i |-> valid_i)
  `YWM_ASSERT(amax_no_input_after_last, done_q |-> !valid_i && !t1_valid_q && !t2_valid_q)
  `YWM_ASSERT(amax_nan_canonical, (running_q > 31'h7F80_0000) |-> (running_q == 31'h7FC0_0000))

endmodule
