// Vertex plane and frontier list RAMs of the decode engine.
// Six vertex banks hold one row pair of one layer per word, and the frontier
// RAM holds four list entries per word. The growth engine (client a) and the
// peeler (client b) take turns on every port, selected by owner_i, and do
// their own read-modify-write and forwarding. A write changes only the 64-bit
// columns whose enable is set. A sweep writes every vertex word back to
// untouched after reset and on request.
module bsq_vertex_plane
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned VpCols = vp_cols(Cfg),
    localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4,
    localparam int unsigned FrAddrW = $clog2(FrDepth)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            owner_i,
    // Client a (growth engine)
    input  logic [VpBanks-1:0]              a_rd_en_i,
    input  logic [VpBanks-1:0][VpAddrW-1:0] a_rd_addr_i,
    output logic [VpBanks-1:0][VpWordW-1:0] a_rd_data_o,
    input  logic [VpBanks-1:0]              a_wr_en_i,
    input  logic [VpBanks-1:0][ VpCols-1:0] a_wr_col_i,
    input  logic [VpBanks-1:0][VpAddrW-1:0] a_wr_addr_i,
    input  logic [VpBanks-1:0][VpWordW-1:0] a_wr_data_i,
    input  logic                            a_fr_rd_en_i,
    input  logic [FrAddrW-1:0]              a_fr_rd_addr_i,
    output logic [       63:0]              a_fr_rd_data_o,
    input  logic                            a_fr_wr_en_i,
    input  logic [FrAddrW-1:0]              a_fr_wr_addr_i,
    input  logic [       63:0]              a_fr_wr_data_i,
    // Client b (peeler)
    input  logic [VpBanks-1:0]              b_rd_en_i,
    input  logic [VpBanks-1:0][VpAddrW-1:0] b_rd_addr_i,
    output logic [VpBanks-1:0][VpWordW-1:0] b_rd_data_o,
    input  logic [VpBanks-1:0]              b_wr_en_i,
    input  logic [VpBanks-1:0][ VpCols-1:0] b_wr_col_i,
    input  logic [VpBanks-1:0][VpAddrW-1:0] b_wr_addr_i,
    input  logic [VpBanks-1:0][VpWordW-1:0] b_wr_data_i,
    input  logic                            b_fr_rd_en_i,
    input  logic [FrAddrW-1:0]              b_fr_rd_addr_i,
    output logic [       63:0]              b_fr_rd_data_o,
    input  logic                            b_fr_wr_en_i,
    input  logic [FrAddrW-1:0]              b_fr_wr_addr_i,
    input  logic [       63:0]              b_fr_wr_data_i,
    // Clear sweep
    input  logic                            sweep_start_i,
    output logic                            sweep_busy_o,
    output logic                            init_done_o
);

  localparam logic [VpAddrW-1:0] LastAddr = VpAddrW'(VpDepth - 1);
  localparam logic [VpWordW-1:0] ClearWord = VpWordW'(vp_clear_word(Cfg));

  // Sweep sequencer
  logic               sweeping_q;
  logic [VpAddrW-1:0] sweep_addr_q;
  logic               init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q   <= 1'b1;
      sweep_addr_q <= '0;
      init_done_q  <= 1'b0;
    end else if (sweeping_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == LastAddr) begin
        sweeping_q  <= 1'b0;
        init_done_q <= 1'b1;
      end
    end else if (sweep_start_i) begin
      sweeping_q   <= 1'b1;
      sweep_addr_q <= '0;
    end
  end

  assign sweep_busy_o = sweeping_q;
  assign init_done_o  = init_done_q;

  // Vertex banks
  for (genvar bank = 0; bank < VpBanks; bank++) begin : g_bank
    logic               rd_en;
    logic [VpAddrW-1:0] rd_addr;
    logic [VpWordW-1:0] rd_data;
    logic               wr_en;
    logic [ VpCols-1:0] wr_col;
    logic [VpAddrW-1:0] wr_addr;
    logic [VpWordW-1:0] wr_data;

    always_comb begin
      if (sweeping_q) begin
        rd_en   = 1'b0;
        rd_addr = '0;
        wr_en   = 1'b1;
        wr_col  = '1;
        wr_addr = sweep_addr_q;
        wr_data = ClearWord;
      end else if (owner_i) begin
        rd_en   = b_rd_en_i[bank];
        rd_addr = b_rd_addr_i[bank];
        wr_en   = b_wr_en_i[bank];
        wr_col  = b_wr_col_i[bank];
        wr_addr = b_wr_addr_i[bank];
        wr_data = b_wr_data_i[bank];
      end else begin
        rd_en   = a_rd_en_i[bank];
        rd_addr = a_rd_addr_i[bank];
        wr_en   = a_wr_en_i[bank];
        wr_col  = a_wr_col_i[bank];
        wr_addr = a_wr_addr_i[bank];
        wr_data = a_wr_data_i[bank];
      end
    end

    // One register file per column, so a write leaves the other columns and
    // a read of them in the same cycle untouched
    for (genvar col = 0; col < VpCols; col++) begin : g_col
      bsq_ram_1r1w #(
          .Depth(VpDepth),
          .Width(VpColW),
          .Macro(1'b1)
      ) u_ram (
          .clk_i    (clk_i),
          .rd_en_i  (rd_en),
          .rd_addr_i(rd_addr),
          .rd_data_o(rd_data[col*VpColW+:VpColW]),
          .wr_en_i  (wr_en && wr_col[col]),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data[col*VpColW+:VpColW]),
          .wr_mask_i({VpColW{1'b1}})
      );
    end

    assign a_rd_data_o[bank] = rd_data;
    assign b_rd_data_o[bank] = rd_data;
  end

  // Frontier list RAM
  logic               fr_rd_en;
  logic [FrAddrW-1:0] fr_rd_addr;
  logic [       63:0] fr_rd_data;
  logic               fr_wr_en;
  logic [FrAddrW-1:0] fr_wr_addr;
  logic [       63:0] fr_wr_data;

  assign fr_rd_en   = owner_i ? b_fr_rd_en_i : a_fr_rd_en_i;
  assign fr_rd_addr = owner_i ? b_fr_rd_addr_i : a_fr_rd_addr_i;
  assign fr_wr_en   = owner_i ? b_fr_wr_en_i : a_fr_wr_en_i;
  assign fr_wr_addr = owner_i ? b_fr_wr_addr_i : a_fr_wr_addr_i;
  assign fr_wr_data = owner_i ? b_fr_wr_data_i : a_fr_wr_data_i;

  bsq_ram_1r1w #(
      .Depth(FrDepth),
      .Width(64)
  ) u_frontier_ram (
      .clk_i    (clk_i),
      .rd_en_i  (fr_rd_en),
      .rd_addr_i(fr_rd_addr),
      .rd_data_o(fr_rd_data),
      .wr_en_i  (fr_wr_en),
      .wr_addr_i(fr_wr_addr),
      .wr_data_i(fr_wr_data),
      .wr_mask_i({64{1'b1}})
  );

  assign a_fr_rd_data_o = fr_rd_data;
  assign b_fr_rd_data_o = fr_rd_data;

  // Assertions
`ifndef SYNTHESIS
  logic [VpBanks-1:0] wr_col_any;

  for (genvar bank = 0; bank < VpBanks; bank++) begin : g_col_any
    assign wr_col_any[bank] = |(owner_i ? b_wr_col_i[bank] : a_wr_col_i[bank]);
  end

  a_no_access_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweeping_q |-> !(owner_i ? |b_wr_en_i : |a_wr_en_i));
  a_sweep_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweeping_q && sweep_addr_q == LastAddr |=> !sweeping_q);
  a_write_has_columns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sweeping_q |-> ((owner_i ? b_wr_en_i : a_wr_en_i) & ~wr_col_any) == '0);
  a_init_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q);
`endif

endmodule
