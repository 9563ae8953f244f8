// Single-port RAM wrapper with one access per cycle and registered read data.
module ywm_ram_1p #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  `include "ywm_assert.svh"

  localparam int unsigned FlopLimitBits = 4096;  // larger arrays must map to a macro
  localparam bit IsMacro256x128 = (Words == 256) && (Width == 128);

  `YWM_STATIC_ASSERT(ram_1p_size_supported, IsMacro256x128 || (Words * Width <= FlopLimitBits))

`ifdef SYNTHESIS
  localparam bit UseMacro = IsMacro256x128;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // STORAGE
  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // CHECKS
  `YWM_ASSERT_KNOWN(req_known, req_i, clk_i, 1'b1)
  `YWM_ASSERT(addr_in_range, req_i |-> !$isunknown(addr_i) && (32'(addr_i) < Words), clk_i, 1'b1)
  `YWM_ASSERT(we_known, req_i |-> !$isunknown(we_i), clk_i, 1'b1)

endmodule
