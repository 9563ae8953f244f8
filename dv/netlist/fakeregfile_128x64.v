// Simulation model of the ASAP7 fakeregfile_128x64 macro for netlist runs in Icarus.
module fakeregfile_128x64 (
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] mem[0:127];
  integer entry;

  // WRITE PORT
  // A mask bit of 1 writes its data bit. An unknown enable, address or mask
  // bit makes every bit it might have written unknown.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= merge(mem[waddr_in], wdata_in, wmask_in);
    end else if (wen_in !== 1'b0 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= merge(mem[waddr_in], {64{1'bx}}, wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (entry = 0; entry < 128; entry = entry + 1) begin
        mem[entry] <= merge(mem[entry], {64{1'bx}}, wmask_in);
      end
    end
  end

  function [63:0] merge(input [63:0] old, input [63:0] data, input [63:0] mask);
    integer bit_index;
    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
      if (mask[bit_index] === 1'b1) merge[bit_index] = data[bit_index];
      else if (mask[bit_index] === 1'b0) merge[bit_index] = old[bit_index];
      else merge[bit_index] = 1'bx;
    end
  endfunction

  // READ PORT
  // A read of an entry written in the same cycle returns the old word, and
  // the output holds while the port is not enabled.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= {64{1'bx}};
  end

endmodule
