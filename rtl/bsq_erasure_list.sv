// Erasure list.
// Erased data qubits are kept in flops as {round, physical row, col} entries,
// in a ring filled in round order and freed from its oldest end. A point
// query looks up one frame qubit of one basis. A layer scan walks the entries
// of one round with a priority encoder, one entry a cycle, to build that
// layer's bitmap of stabilizers touching an erased edge.
module bsq_erasure_list
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type entry_t = ers_entry_t,
    parameter type query_t = ers_query_t,
    parameter type answer_t = ers_answer_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    ins_valid_i,
    input  entry_t                  ins_i,
    output logic                    full_o,
    input  logic    [   RoundW-1:0] keep_round_i,
    input  logic                    query_valid_i,
    input  query_t                  query_i,
    output answer_t                 answer_o,
    input  logic                    scan_start_i,
    input  logic    [   RoundW-1:0] scan_round_i,
    input  logic                    scan_basis_i,
    input  logic    [    DistW-1:0] scan_distance_i,
    output logic                    scan_busy_o,
    output logic    [FrameBits-1:0] erased_o
);

  localparam int unsigned Entries = int'(Cfg.erasure_entries);
  localparam int unsigned IdxW = $clog2(Entries);

  logic   [Entries-1:0] valid_q;
  entry_t               entry_q      [Entries];
  logic   [   IdxW-1:0] head_q;
  logic   [   IdxW-1:0] tail_q;
  logic   [     IdxW:0] count_q;
  logic                 insert;
  logic                 release_head;
  logic   [ RoundW-1:0] head_age;

  // Entries come in round order, so the list is a ring. The head entry is
  // freed once its round is older than the keep round, one entry a cycle.
  assign full_o       = count_q == (IdxW + 1)'(Entries);
  assign insert       = ins_valid_i && !full_o;
  assign head_age     = entry_q[head_q].round - keep_round_i;
  assign release_head = count_q != '0 && head_age[RoundW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (release_head) begin
        valid_q[head_q] <= 1'b0;
        head_q <= (int'(head_q) == Entries - 1) ? '0 : head_q + 1'b1;
      end
      if (insert) begin
        valid_q[tail_q] <= 1'b1;
        tail_q <= (int'(tail_q) == Entries - 1) ? '0 : tail_q + 1'b1;
      end
      count_q <= count_q + (IdxW + 1)'(insert) - (IdxW + 1)'(release_head);
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert) entry_q[tail_q] <= ins_i;
  end

  // Point query, answered one cycle later
  logic [YW-1:0] query_row;
  logic [YW-1:0] query_col;
  logic          hit;
  logic          hit_q;

  assign query_row = query_i.basis ? query_i.col : query_i.row;
  assign query_col = query_i.basis ? query_i.row : query_i.col;

  always_comb begin
    hit = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (valid_q[i] && entry_q[i].round == query_i.round && entry_q[i].row == query_row &&
          entry_q[i].col == query_col) begin
        hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hit_q <= 1'b0;
    else hit_q <= query_valid_i && hit;
  end

  always_comb begin
    answer_o     = '0;
    answer_o.hit = hit_q;
  end

  // Layer scan: pick one matching entry a cycle
  logic [  Entries-1:0] match_q;
  logic [  Entries-1:0] match_start;
  logic [  Entries-1:0] pick;
  logic                 scan_basis_q;
  logic [    DistW-1:0] scan_distance_q;
  logic                 sel_valid_q;
  logic [       YW-1:0] sel_row_q;
  logic [       YW-1:0] sel_col_q;
  logic [       YW-1:0] pick_row;
  logic [       YW-1:0] pick_col;
  logic [FrameBits-1:0] erased_q;
  logic [FrameBits-1:0] edge_bits;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      match_start[i] = valid_q[i] && entry_q[i].round == scan_round_i;
    end
  end

  assign pick = match_q & (~match_q + 1'b1);

  always_comb begin
    pick_row = '0;
    pick_col = '0;
    for (int i = 0; i < Entries; i++) begin
      pick_row |= {YW{pick[i]}} & entry_q[i].row;
      pick_col |= {YW{pick[i]}} & entry_q[i].col;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q         <= '0;
      scan_basis_q    <= 1'b0;
      scan_distance_q <= '0;
      sel_valid_q     <= 1'b0;
      sel_row_q       <= '0;
      sel_col_q       <= '0;
      erased_q        <= '0;
    end else if (scan_start_i) begin
      match_q         <= match_start;
      scan_basis_q    <= scan_basis_i;
      scan_distance_q <= scan_distance_i;
      sel_valid_q     <= 1'b0;
      erased_q        <= '0;
    end else begin
      match_q     <= match_q & ~pick;
      sel_valid_q <= |match_q;
      sel_row_q   <= pick_row;
      sel_col_q   <= pick_col;
      if (sel_valid_q) erased_q <= erased_q | edge_bits;
    end
  end

  assign scan_busy_o = |match_q || sel_valid_q;
  assign erased_o    = erased_q;

  // Stabilizers joined by the selected qubit. In the frame, qubit (r, c)
  // touches corners (r, c) and (r+1, c+1) when r + c has the parity of the
  // basis, and corners (r, c+1) and (r+1, c) otherwise. A corner outside
  // columns 1 to d-1 is the boundary and sets nothing.
  logic [YW-1:0] frame_row;
  logic [YW-1:0] frame_col;
  logic          diagonal;
  logic [YW-1:0] corner_i  [2];
  logic [YW-1:0] corner_j  [2];

  assign frame_row = scan_basis_q ? sel_col_q : sel_row_q;
  assign frame_col = scan_basis_q ? sel_row_q : sel_col_q;
  assign diagonal = (frame_row[0] ^ frame_col[0]) == scan_basis_q;

  assign corner_i[0] = frame_row;
  assign corner_j[0] = diagonal ? frame_col : frame_col + 1'b1;
  assign corner_i[1] = frame_row + 1'b1;
  assign corner_j[1] = diagonal ? frame_col + 1'b1 : frame_col;

  logic [YW-1:0]                corner_x  [2];
  logic [   1:0]                corner_ok;
  logic [   1:0][  RowsMax-1:0] row_hot;
  logic [   1:0][RowStride-1:0] col_hot;
  logic                         qubit_ok;

  // The bit of each corner is set from a row decode and a column decode, to
  // avoid a full 144-way decode per corner.
  for (genvar k = 0; k < 2; k++) begin : g_corner
    assign corner_x[k]  = (corner_j[k] - YW'(2) + YW'(corner_j[k][0])) >> 1;
    assign corner_ok[k] = corner_j[k] >= YW'(1) && corner_j[k] <= YW'(scan_distance_q) - 1'b1;
    for (genvar y = 0; y < RowsMax; y++) begin : g_row
      assign row_hot[k][y] = corner_ok[k] && corner_i[k] == YW'(y);
    end
    for (genvar x = 0; x < RowStride; x++) begin : g_col
      assign col_hot[k][x] = corner_x[k][XW-1:0] == XW'(x);
    end
  end

  assign qubit_ok = frame_row < YW'(scan_distance_q) && frame_col < YW'(scan_distance_q);

  for (genvar y = 0; y < RowsMax; y++) begin : g_bits_row
    for (genvar x = 0; x < RowStride; x++) begin : g_bits_col
      assign edge_bits[y*RowStride+x] = qubit_ok &&
          ((row_hot[0][y] && col_hot[0][x]) || (row_hot[1][y] && col_hot[1][x]));
    end
  end

  // Unused fields
  logic unused;
  assign unused = ^{corner_x[0][YW-1:XW], corner_x[1][YW-1:XW]};

`ifndef SYNTHESIS
  logic [RoundW-1:0] last_round_q;
  logic [RoundW-1:0] order_gap;
  logic              inserted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_round_q <= '0;
      inserted_q   <= 1'b0;
    end else if (insert) begin
      last_round_q <= ins_i.round;
      inserted_q   <= 1'b1;
    end
  end

  assign order_gap = ins_i.round - last_round_q;

  a_round_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(insert && inserted_q && order_gap[RoundW-1]));
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) == int'(count_q));
  a_scan_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(scan_start_i && (scan_distance_i > DistW'(DistMax) || scan_distance_i < DistW'(3))));
  a_scan_idle_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scan_start_i && scan_busy_o));
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick));
`endif

endmodule
