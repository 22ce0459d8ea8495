// Erasure word scanner: one erased data qubit per cycle, lowest bit first
module bsq_ingress_erasure
  import bsq_pkg::*;
#(
    parameter type ers_t = bsq_pkg::ers_entry_t
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ DistW-1:0] distance_i,
    input  logic [RoundW-1:0] round_i,
    input  logic              load_i,
    input  logic [       3:0] load_index_i,
    input  logic [      63:0] load_data_i,
    output logic              free_o,
    output logic              idle_o,
    output logic              ers_valid_o,
    input  logic              ers_full_i,
    output ers_t              ers_o,
    output logic              lost_o
);

  logic [  63:0] scan_q;
  logic [YW-1:0] base_row_q;
  logic          valid_q;
  ers_t          entry_q;

  // Bits of data qubits outside the d by d grid are ignored
  logic [  31:0] col_mask;
  logic [YW-1:0] row_low;
  logic [YW-1:0] row_high;
  logic [  63:0] load_masked;

  always_comb begin
    for (int c = 0; c < 32; c++) col_mask[c] = c < int'(distance_i);
  end

  assign row_low = {load_index_i, 1'b0};
  assign row_high = {load_index_i, 1'b1};
  assign load_masked = load_data_i & {
    (row_high < YW'(distance_i)) ? col_mask : 32'd0,
    (row_low < YW'(distance_i)) ? col_mask : 32'd0
  };

  // Lowest set bit, by groups of eight
  logic [7:0] group_any;
  logic [7:0] group_first;
  logic [7:0] bit_first   [8];
  logic [63:0] lowest;
  logic [2:0] group_index;
  logic [2:0] bit_index;
  logic [63:0] rest;

  always_comb begin
    for (int g = 0; g < 8; g++) begin
      group_any[g] = |scan_q[8*g+:8];
      for (int b = 0; b < 8; b++) begin
        bit_first[g][b] = scan_q[8*g+b] && ((scan_q[8*g+:8] & ((8'd1 << b) - 8'd1)) == 8'd0);
      end
    end
    for (int g = 0; g < 8; g++) begin
      group_first[g] = group_any[g] && ((group_any & ((8'd1 << g) - 8'd1)) == 8'd0);
    end
    group_index = '0;
    for (int g = 0; g < 8; g++) begin
      if (group_first[g]) group_index |= 3'(g);
      for (int b = 0; b < 8; b++) lowest[8*g+b] = group_first[g] && bit_first[g][b];
    end
    bit_index = '0;
    for (int b = 0; b < 8; b++) begin
      for (int g = 0; g < 8; g++) begin
        if (lowest[8*g+b]) bit_index |= 3'(b);
      end
    end
    rest = scan_q & ~lowest;
  end

  assign free_o = rest == '0;
  assign idle_o = scan_q == '0 && !valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      base_row_q <= '0;
      valid_q <= 1'b0;
    end else begin
      valid_q <= scan_q != '0;
      if (load_i) begin
        scan_q <= load_masked;
        base_row_q <= YW'({load_index_i, 1'b0});
      end else begin
        scan_q <= rest;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_q != '0) begin
      entry_q.round <= round_i;
      entry_q.row   <= base_row_q + YW'(group_index[2]);
      entry_q.col   <= YW'({group_index[1:0], bit_index});
    end
  end

  assign ers_valid_o = valid_q;
  assign ers_o = entry_q;
  assign lost_o = valid_q && ers_full_i;

  // Assertions
`ifndef SYNTHESIS
  a_load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_i || free_o);
  a_one_bit_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lowest));
  a_entry_in_grid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_q || (entry_q.row < YW'(distance_i) && entry_q.col < YW'(distance_i)));
`endif

endmodule
