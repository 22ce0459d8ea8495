// Register-file model for the plane tests: a read of a word written in the
// same cycle returns X in the bits the write mask sets and the stored value
// in every other bit, as a 1R1W register file with a bit mask does. It
// stands in for bsq_ram_1r1w, whose model marks the whole word X.
module bsq_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    /* verilator lint_off UNUSEDPARAM */
    parameter bit          Macro = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic [Width-1:0] wr_mask_i
);

  logic [Width-1:0] mem  [Depth];
  logic [Width-1:0] rd_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem[wr_addr_i] <= (mem[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      if (wr_en_i && wr_addr_i == rd_addr_i) begin
        for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
          rd_q[bit_index] <= wr_mask_i[bit_index] ? 1'bx : mem[rd_addr_i][bit_index];
        end
      end else begin
        rd_q <= mem[rd_addr_i];
      end
    end
  end

  assign rd_data_o = rd_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) assert (int'(rd_addr_i) < Depth);
    if (wr_en_i) assert (int'(wr_addr_i) < Depth);
  end

endmodule
