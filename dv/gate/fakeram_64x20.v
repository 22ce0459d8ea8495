// fakeram_64x20 SRAM macro, pins as in its Liberty and LEF
module fakeram_64x20 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [19:0] wd_in,
    output wire [19:0] rd_out
);

  bsq_gate_ram #(
      .Depth(64),
      .Width(20)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
