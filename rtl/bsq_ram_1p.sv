// One-port RAM wrapper: a read or a write each cycle
module bsq_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wr_data_i,
    output logic [Width-1:0] rd_data_o
);

`ifdef BSQ_ASAP7_MACROS
  localparam bit UseMacro = Depth == 256 && Width == 64;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef BSQ_ASAP7_MACROS
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wr_data_i),
        .rd_out (rd_data_o)
    );
`endif
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rd_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) mem[addr_i] <= wr_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) rd_q <= mem[addr_i];
    end

    assign rd_data_o = rd_q;
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Depth * Width <= 4096 || (Depth == 256 && Width == 64))
    else $fatal(1, "bsq_ram_1p: no macro for this shape");
  end
  always_ff @(posedge clk_i) begin
    if (en_i) assert (int'(addr_i) < Depth);
  end
`endif

endmodule
