// Checks every peeler write of the vertex plane against a shadow copy
module tb_plane_write_check
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned VpCols = vp_cols(Cfg)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            owner_i,
    input logic                            sweep_busy_i,
    input logic [VpBanks-1:0]              a_wr_en_i,
    input logic [VpBanks-1:0][ VpCols-1:0] a_wr_col_i,
    input logic [VpBanks-1:0][VpAddrW-1:0] a_wr_addr_i,
    input logic [VpBanks-1:0][VpWordW-1:0] a_wr_data_i,
    input logic [VpBanks-1:0]              b_wr_en_i,
    input logic [VpBanks-1:0][ VpCols-1:0] b_wr_col_i,
    input logic [VpBanks-1:0][VpAddrW-1:0] b_wr_addr_i,
    input logic [VpBanks-1:0][VpWordW-1:0] b_wr_data_i
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam logic [LabelW-1:0] MarkBase = LabelW'((1 << LabelW) - 8);
  localparam logic [LabelW-1:0] Untouched = LabelW'((1 << LabelW) - 1);
  localparam int unsigned History = 4;

  typedef logic [VpWordW-1:0] word_t;

  // Plane content as the writes left it
  word_t shadow[VpBanks][VpDepth];

  // Peeler writes of the last few cycles, by bank: address and the lanes
  // whose label changed
  logic [History-1:0][VpBanks-1:0] recent_valid;
  logic [History-1:0][VpBanks-1:0][VpAddrW-1:0] recent_addr;
  logic [History-1:0][VpBanks-1:0][PairVerts-1:0] recent_lanes;

  int unsigned peel_writes;
  int unsigned label_changes;
  int unsigned pending_flips;
  int unsigned straddle_writes;
  int unsigned shared_after;

  function automatic word_t merge(word_t old, word_t data, logic [VpCols-1:0] cols);
    word_t result;
    result = old;
    for (int c = 0; c < int'(VpCols); c++) begin
      if (cols[c]) result[c*VpColW+:VpColW] = data[c*VpColW+:VpColW];
    end
    return result;
  endfunction

  // Lanes whose label spans two columns
  function automatic logic [PairVerts-1:0] straddling();
    logic [PairVerts-1:0] lanes;
    lanes = '0;
    for (int l = 0; l < int'(PairVerts); l++) begin
      lanes[l] = (l * LabelW) / VpColW != (l * LabelW + LabelW - 1) / VpColW;
    end
    return lanes;
  endfunction

  localparam logic [PairVerts-1:0] Straddling = straddling();

  // Rows of a word share a column when one lane of each row has label bits in it
  function automatic logic shares_column(logic [PairVerts-1:0] first, logic [PairVerts-1:0] second);
    for (int a = 0; a < int'(PairVerts); a++) begin
      for (int b = 0; b < int'(PairVerts); b++) begin
        if (first[a] && second[b] && (a < 8) != (b < 8)) begin
          for (int i = 0; i < int'(LabelW); i++) begin
            for (int j = 0; j < int'(LabelW); j++) begin
              if ((a * LabelW + i) / VpColW == (b * LabelW + j) / VpColW) return 1'b1;
            end
          end
        end
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i) begin
    logic [VpBanks-1:0][PairVerts-1:0] changed_now;
    changed_now = '0;
    if (rst_ni && !sweep_busy_i) begin
      for (int b = 0; b < int'(VpBanks); b++) begin
        if (owner_i && b_wr_en_i[b]) begin
          word_t old_word;
          word_t new_word;
          int flips;
          old_word = shadow[b][b_wr_addr_i[b]];
          new_word = merge(old_word, b_wr_data_i[b], b_wr_col_i[b]);
          flips = 0;
          peel_writes++;
          for (int l = 0; l < int'(PairVerts); l++) begin
            vp_vertex_t old_vertex;
            vp_vertex_t new_vertex;
            old_vertex = vp_get(Cfg, vp_word_t'(old_word), 4'(l));
            new_vertex = vp_get(Cfg, vp_word_t'(new_word), 4'(l));
            if (new_vertex.label != old_vertex.label) begin
              changed_now[b][l] = 1'b1;
              label_changes++;
              if (!(LabelW'(old_vertex.label) < MarkBase && LabelW'(new_vertex.label) >= MarkBase &&
                    LabelW'(new_vertex.label) != Untouched))
                $fatal(
                    1,
                    "peel write bank %0d addr %0d lane %0d: label %0d becomes %0d",
                    b,
                    b_wr_addr_i[b],
                    l,
                    old_vertex.label,
                    new_vertex.label
                );
            end
            if (new_vertex.grow != old_vertex.grow || new_vertex.erased != old_vertex.erased)
              $fatal(
                  1,
                  "peel write bank %0d addr %0d lane %0d changes g or the erasure flag",
                  b,
                  b_wr_addr_i[b],
                  l
              );
            if (new_vertex.pending != old_vertex.pending) flips++;
          end
          if (flips > 1)
            $fatal(
                1, "peel write bank %0d addr %0d changes %0d pending bits", b, b_wr_addr_i[b], flips
            );
          pending_flips += flips;

          // A straddling label written soon after a label of the other row
          // in a column they share
          if ((changed_now[b] & Straddling) != '0) begin
            straddle_writes++;
            for (int h = 0; h < int'(History); h++) begin
              if (recent_valid[h][b] && recent_addr[h][b] == b_wr_addr_i[b] && shares_column(
                      recent_lanes[h][b], changed_now[b]
                  ))
                shared_after++;
            end
          end
          shadow[b][b_wr_addr_i[b]] <= new_word;
        end else if (!owner_i && a_wr_en_i[b]) begin
          shadow[b][a_wr_addr_i[b]] <=
              merge(shadow[b][a_wr_addr_i[b]], a_wr_data_i[b], a_wr_col_i[b]);
        end
      end
    end else begin
      // A sweep leaves every word untouched, and nothing else writes meanwhile
      for (int b = 0; b < int'(VpBanks); b++) begin
        for (int a = 0; a < int'(VpDepth); a++) shadow[b][a] <= word_t'(vp_clear_word(Cfg));
      end
    end

    for (int b = 0; b < int'(VpBanks); b++) begin
      recent_valid[0][b] <= changed_now[b] != '0;
      recent_addr[0][b]  <= b_wr_addr_i[b];
      recent_lanes[0][b] <= changed_now[b];
    end
    for (int h = 1; h < int'(History); h++) begin
      recent_valid[h] <= recent_valid[h-1];
      recent_addr[h]  <= recent_addr[h-1];
      recent_lanes[h] <= recent_lanes[h-1];
    end
    if (!rst_ni) recent_valid <= '0;
  end

  // A build whose labels straddle columns must have met the case it checks
  final begin
    $display("plane writes of the peel: %0d writes, %0d marks, %0d pending flips", peel_writes,
             label_changes, pending_flips);
    $display(
        "plane writes of the peel: %0d straddling labels, %0d of them after a write of the other row in a shared column",
        straddle_writes, shared_after);
    if (Straddling != '0 && shared_after == 0) begin
      $display("TEST FAILED: no straddling label was written after the other row's shared column");
    end
  end

endmodule

bind bsq_vertex_plane tb_plane_write_check #(
    .Cfg(Cfg)
) u_write_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .owner_i     (owner_i),
    .sweep_busy_i(sweep_busy_o),
    .a_wr_en_i   (a_wr_en_i),
    .a_wr_col_i  (a_wr_col_i),
    .a_wr_addr_i (a_wr_addr_i),
    .a_wr_data_i (a_wr_data_i),
    .b_wr_en_i   (b_wr_en_i),
    .b_wr_col_i  (b_wr_col_i),
    .b_wr_addr_i (b_wr_addr_i),
    .b_wr_data_i (b_wr_data_i)
);
