// Two-port RAM wrapper with one read and one write port on a single clock.
module ywm_ram_1r1w #(
    parameter int unsigned Words = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  `include "ywm_assert.svh"

  localparam int unsigned FlopLimitBits = 4096;  // larger arrays must map to a macro
  localparam bit IsMacro128x64 = (Words == 128) && (Width == 64);

  `YWM_STATIC_ASSERT(ram_1r1w_size_supported, IsMacro128x64 || (Words * Width <= FlopLimitBits))

`ifdef SYNTHESIS
  localparam bit UseMacro = IsMacro128x64;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // STORAGE
  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({Width{1'b1}})
    );
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // A read of the word written in the same cycle returns the old value.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // CHECKS
  `YWM_ASSERT_KNOWN(re_known, re_i, clk_i, 1'b1)
  `YWM_ASSERT_KNOWN(we_known, we_i, clk_i, 1'b1)
  `YWM_ASSERT(raddr_in_range, re_i |-> !$isunknown(raddr_i) && (32'(raddr_i) < Words), clk_i, 1'b1)
  `YWM_ASSERT(waddr_in_range, we_i |-> !$isunknown(waddr_i) && (32'(waddr_i) < Words), clk_i, 1'b1)

endmodule
