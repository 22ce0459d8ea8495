// One-port RAM wrapper: a read or a write each cycle
module bsq_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    // Only read where macros are mapped
    /* verilator lint_off UNUSEDPARAM */
    parameter bit          Macro = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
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
  // 256 x 64 is one fakeram_256x64. Other shapes above 4,096 bits, and small
  // ones when the client asks, are tiled from fakeram_64x20, or from
  // fakeram7_64x21 where that takes fewer tiles.
  localparam bit UseWide = Depth == 256 && Width == 64;
  localparam bit UseTiles = !UseWide && (Macro || Depth * Width > 4096);
`else
  localparam bit UseWide = 1'b0;
  localparam bit UseTiles = 1'b0;
`endif

  if (UseWide) begin : g_macro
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
  end else if (UseTiles) begin : g_tiles
`ifdef BSQ_ASAP7_MACROS
    localparam int unsigned TileDepth = 64;
    localparam bit Wide21 = (Width + 20) / 21 < (Width + 19) / 20;
    localparam int unsigned TileW = Wide21 ? 21 : 20;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Banks = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Tiles = (Width + TileW - 1) / TileW;
    logic [Banks-1:0][Tiles*TileW-1:0] rd_wide;
    logic [Tiles*TileW-1:0] wr_wide;
    logic [Banks-1:0] bank_en;

    assign wr_wide = {{(Tiles * TileW - Width) {1'b0}}, wr_data_i};

    if (Banks == 1) begin : g_one_bank
      assign bank_en   = en_i;
      assign rd_data_o = rd_wide[0][Width-1:0];
    end else begin : g_banks
      logic [Banks-1:0] rd_bank_q;
      logic [Banks-1:0][Width-1:0] bank_data;

      for (genvar bank = 0; bank < Banks; bank++) begin : g_select
        assign bank_en[bank]   = en_i && addr_i[AddrW-1:TileAddrW] == bank;
        assign bank_data[bank] = rd_bank_q[bank] ? rd_wide[bank][Width-1:0] : '0;
      end

      // Read data follows the bank of the last read, as the macros hold
      // their output until the next read
      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) rd_bank_q <= bank_en;
      end

      always_comb begin
        rd_data_o = '0;
        for (int bank = 0; bank < Banks; bank++) rd_data_o |= bank_data[bank];
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
        if (Wide21) begin : g_21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_en[bank]),
              .we_in  (we_i),
              .addr_in(addr_i[TileAddrW-1:0]),
              .wd_in  (wr_wide[tile*TileW+:TileW]),
              .rd_out (rd_wide[bank][tile*TileW+:TileW])
          );
        end else begin : g_20
          fakeram_64x20 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_en[bank]),
              .we_in  (we_i),
              .addr_in(addr_i[TileAddrW-1:0]),
              .wd_in  (wr_wide[tile*TileW+:TileW]),
              .rd_out (rd_wide[bank][tile*TileW+:TileW])
          );
        end
      end
    end
`endif
  end else begin : g_flops
    logic [Width-1:0] mem  [Depth];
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
    assert (Depth <= (1 << AddrW))
    else $fatal(1, "bsq_ram_1p: depth does not fit the address");
  end
  always_ff @(posedge clk_i) begin
    if (en_i) assert (int'(addr_i) < Depth);
  end
`endif

endmodule
