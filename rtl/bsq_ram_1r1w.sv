// Two-port RAM wrapper: one read port, one write port, one clock
module bsq_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    // Only read where macros are mapped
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

`ifdef BSQ_ASAP7_MACROS
  // Small arrays become macros too when the client asks, because they would
  // otherwise cost more cells than the whole client
  localparam bit UseMacro = Macro || Depth * Width > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef BSQ_ASAP7_MACROS
    // Tile ASAP7 register files, 64 bits a macro, 64 or 128 words deep, and
    // stack banks of 128 words for deeper memories
    localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 128;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Tiles = (Width + 63) / 64;
    logic [Banks-1:0][Tiles*64-1:0] rd_wide;
    logic [Tiles*64-1:0] wr_wide;
    logic [Tiles*64-1:0] mask_wide;
    logic [MacroAddrW-1:0] rd_addr_m;
    logic [MacroAddrW-1:0] wr_addr_m;
    logic [Banks-1:0] rd_bank;
    logic [Banks-1:0] wr_bank;

    assign wr_wide   = {{(Tiles * 64 - Width) {1'b0}}, wr_data_i};
    assign mask_wide = {{(Tiles * 64 - Width) {1'b0}}, wr_mask_i};
    assign rd_addr_m = MacroAddrW'(rd_addr_i);
    assign wr_addr_m = MacroAddrW'(wr_addr_i);

    if (Banks == 1) begin : g_one_bank
      assign rd_bank   = 1'b1;
      assign wr_bank   = 1'b1;
      assign rd_data_o = rd_wide[0][Width-1:0];
    end else begin : g_banks
      logic [Banks-1:0] rd_bank_q;

      for (genvar bank = 0; bank < Banks; bank++) begin : g_select
        assign rd_bank[bank] = rd_addr_i[AddrW-1:MacroAddrW] == bank;
        assign wr_bank[bank] = wr_addr_i[AddrW-1:MacroAddrW] == bank;
      end

      // Read data follows the bank of the last read, as the macros hold
      // their output until the next read
      always_ff @(posedge clk_i) begin
        if (rd_en_i) rd_bank_q <= rd_bank;
      end

      logic [Banks-1:0][Width-1:0] bank_data;

      for (genvar bank = 0; bank < Banks; bank++) begin : g_data
        assign bank_data[bank] = rd_bank_q[bank] ? rd_wide[bank][Width-1:0] : '0;
      end

      always_comb begin
        rd_data_o = '0;
        for (int bank = 0; bank < Banks; bank++) rd_data_o |= bank_data[bank];
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
        if (MacroDepth == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_en_i && rd_bank[bank]),
              .raddr_in (rd_addr_m),
              .rdata_out(rd_wide[bank][tile*64+:64]),
              .wen_in   (wr_en_i && wr_bank[bank]),
              .waddr_in (wr_addr_m),
              .wdata_in (wr_wide[tile*64+:64]),
              .wmask_in (mask_wide[tile*64+:64])
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_en_i && rd_bank[bank]),
              .raddr_in (rd_addr_m),
              .rdata_out(rd_wide[bank][tile*64+:64]),
              .wen_in   (wr_en_i && wr_bank[bank]),
              .waddr_in (wr_addr_m),
              .wdata_in (wr_wide[tile*64+:64]),
              .wmask_in (mask_wide[tile*64+:64])
          );
        end
      end
    end
`endif
  end else begin : g_flops
    logic [Width-1:0] mem  [Depth];
    logic [Width-1:0] rd_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= (mem[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    // A read of the word written in the same cycle is undefined in the bits
    // being written, so clients must forward those. Bits outside the mask
    // keep their stored value, as in the register-file cells. The model
    // returns X in the written bits to make a missing bypass visible.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
`ifndef SYNTHESIS
        if (wr_en_i && wr_addr_i == rd_addr_i)
          rd_q <= (mem[rd_addr_i] & ~wr_mask_i) | ('x & wr_mask_i);
        else rd_q <= mem[rd_addr_i];
`else
        rd_q <= mem[rd_addr_i];
`endif
      end
    end

    assign rd_data_o = rd_q;
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Depth <= (1 << AddrW))
    else $fatal(1, "bsq_ram_1r1w: depth does not fit the address");
  end
  always_ff @(posedge clk_i) begin
    if (rd_en_i) assert (int'(rd_addr_i) < Depth);
    if (wr_en_i) assert (int'(wr_addr_i) < Depth);
  end
`endif

endmodule
