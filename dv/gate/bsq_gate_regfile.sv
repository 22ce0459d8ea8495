// Register-file macro model for the netlist test
module bsq_gate_regfile #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  wire             rclk,
    input  wire             wclk,
    input  wire             ren_in,
    input  wire [AddrW-1:0] raddr_in,
    output reg  [Width-1:0] rdata_out,
    input  wire             wen_in,
    input  wire [AddrW-1:0] waddr_in,
    input  wire [Width-1:0] wdata_in,
    input  wire [Width-1:0] wmask_in
);

  reg  [Width-1:0] mem             [Depth];

  // Last read and write edge, to find a read and a write of one word in the
  // same cycle whichever clock block runs first
  time             read_time = -1;
  reg  [AddrW-1:0] read_addr;
  time             write_time = -1;
  reg  [AddrW-1:0] write_addr;
  reg              write_en;
  reg  [Width-1:0] write_mask;

  // The first read of a word written in the same cycle is logged
  bit              hit_seen = 1'b0;

  function automatic void note_hit();
    if (hit_seen || ^read_addr === 1'bx || ^write_addr === 1'bx) return;
    hit_seen = 1'b1;
    $display("note: %m: read of the word written in the same cycle at %0t", $time);
  endfunction

  // Unknown addresses match every word
  function automatic bit same_word(input [AddrW-1:0] a, input [AddrW-1:0] b);
    return (^a === 1'bx) || (^b === 1'bx) || a == b;
  endfunction

  // Write
  // An unknown enable makes the word unknown, or the whole array with an
  // unknown address
  always @(posedge wclk) begin
    write_time = $time;
    write_addr = waddr_in;
    write_en   = wen_in;
    write_mask = wmask_in;
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= 'x;
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < Depth; word++) mem[word] <= 'x;
    end
    if (read_time == $time && write_en !== 1'b0 && same_word(read_addr, write_addr)) begin
      note_hit();
      rdata_out <= mem[read_addr] & ~wmask_in | {Width{1'bx}} & wmask_in;
    end
  end

  // Read
  // The Liberty does not say what a read of the word being written returns.
  // As in the RAM wrapper's simulation model, the written bits turn X and the
  // others keep their stored value, which the plane relies on (README, Known
  // issues).
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      read_time = $time;
      read_addr = raddr_in;
      if (^raddr_in === 1'bx) rdata_out <= 'x;
      else if (write_time == $time && write_en !== 1'b0 && same_word(raddr_in, write_addr)) begin
        note_hit();
        rdata_out <= mem[raddr_in] & ~write_mask | {Width{1'bx}} & write_mask;
      end else rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      read_time = $time;
      read_addr = 'x;
      rdata_out <= 'x;
    end
  end

endmodule
