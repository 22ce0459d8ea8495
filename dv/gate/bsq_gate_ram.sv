// Single-port SRAM macro model for the netlist test
module bsq_gate_ram #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  wire             clk,
    input  wire             ce_in,
    input  wire             we_in,
    input  wire [AddrW-1:0] addr_in,
    input  wire [Width-1:0] wd_in,
    output reg  [Width-1:0] rd_out
);

  reg [Width-1:0] mem[Depth];

  // The Liberty promises no read data in a write cycle, so rd_out turns X
  // there. It holds in an idle cycle, which the RAM wrappers rely on. Where
  // an unknown enable may write, the word becomes unknown, or the whole
  // array with an unknown address.
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in === 1'b0) begin
      rd_out <= (ce_in === 1'b1 && ^addr_in !== 1'bx) ? mem[addr_in] : 'x;
    end else if (ce_in !== 1'b0) begin
      if (^addr_in === 1'bx) for (int word = 0; word < Depth; word++) mem[word] <= 'x;
      else if (ce_in === 1'b1 && we_in === 1'b1) mem[addr_in] <= wd_in;
      else mem[addr_in] <= 'x;
      rd_out <= 'x;
    end
  end

endmodule
