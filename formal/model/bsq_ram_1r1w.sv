// Two-port RAM of the proofs: a read of the word written in the same cycle returns any value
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

  // The proof keeps only the low words, which hold every label it uses. A
  // read of any other word returns any value, so keeping fewer words can
  // only make the proof harder.
`ifdef BSQ_RAM_KEPT
  localparam int unsigned Kept = (`BSQ_RAM_KEPT < Depth) ? `BSQ_RAM_KEPT : Depth;
`else
  localparam int unsigned Kept = Depth;
`endif
  localparam int unsigned RandomW = (Width + 31) / 32 * 32;

  logic [Width-1:0] mem      [Kept];
  logic [Width-1:0] rd_q;
  logic [Width-1:0] any_word;
  logic             unknown;

  // Any word: free in the proof, random in simulation
`ifdef FORMAL
  (* anyseq *) logic [Width-1:0] free_word;
  assign any_word = free_word;
`else
  function automatic logic [Width-1:0] random_word();
    logic [RandomW-1:0] word;
    for (int unsigned bit_index = 0; bit_index < RandomW; bit_index += 32) begin
      word[bit_index+:32] = $urandom;
    end
    return word[Width-1:0];
  endfunction

  always_ff @(posedge clk_i) any_word <= random_word();
`endif

  always_ff @(posedge clk_i) begin
    if (wr_en_i && int'(wr_addr_i) < Kept) begin
      mem[wr_addr_i] <= (mem[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  // The register file leaves open what a read returns for a word written in
  // the same cycle, the unwritten bits included, so the whole word is unknown
  assign unknown = (wr_en_i && wr_addr_i == rd_addr_i) || int'(rd_addr_i) >= Kept;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) rd_q <= unknown ? any_word : mem[rd_addr_i];
  end

  assign rd_data_o = rd_q;

endmodule
