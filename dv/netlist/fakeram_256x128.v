// Simulation model of the ASAP7 fakeram_256x128 macro for netlist runs in Icarus.
module fakeram_256x128 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [127:0] wd_in,
    output reg [127:0] rd_out
);

  reg [127:0] mem[0:255];
  integer entry;

  // A read returns the word before a write in the same cycle, and the output
  // holds while the macro is not enabled. An unknown enable, write enable or
  // address makes every word it might have written unknown, so that an X that
  // reaches a RAM is not lost.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && !$isunknown(addr_in)) begin
      if (we_in === 1'b1) mem[addr_in] <= wd_in;
      else if (we_in !== 1'b0) mem[addr_in] <= {128{1'bx}};
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        for (entry = 0; entry < 256; entry = entry + 1) mem[entry] <= {128{1'bx}};
      end
      rd_out <= {128{1'bx}};
    end
  end

endmodule
