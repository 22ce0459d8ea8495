// Readout word folding: final stabilizer values and raw observable of the session basis.
// We never store the data bits. Word k holds data rows 2k and 2k+1, which
// touch only frame rows 2k to 2k+2 of the X frame and frame columns k-1 and k
// of the Z frame, so each word's share of the final layer is XORed into the
// running raw frame as the word goes by.
module bsq_ingress_readout
  import bsq_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 basis_i,
    input  logic                 clear_i,
    input  logic                 write_i,
    input  logic [          3:0] write_index_i,
    input  logic [         63:0] write_data_i,
    output logic [FrameBits-1:0] share_o,
    output logic                 observable_o
);

  localparam int unsigned Rows = RowsMax;
  localparam int unsigned Cols = RowStride;
  localparam int unsigned HalfW = DataStride;

  // Data rows 2k and 2k+1, already zero outside the d by d grid
  logic [HalfW-1:0] low_row;
  logic [HalfW-1:0] high_row;

  assign low_row  = write_data_i[HalfW-1:0];
  assign high_row = write_data_i[2*HalfW-1:HalfW];

  // X frame. Stabilizer (x, y) sits at corner (y, 2x + 2 - y mod 2), so row
  // 2k takes data row 2k, row 2k+1 both rows and row 2k+2 data row 2k+1.
  logic [Cols-1:0] x_first;
  logic [Cols-1:0] x_middle;
  logic [Cols-1:0] x_last;

  always_comb begin
    for (int x = 0; x < int'(Cols); x++) begin
      x_first[x]  = low_row[2*x+1] ^ low_row[2*x+2];
      x_middle[x] = low_row[2*x] ^ low_row[2*x+1] ^ high_row[2*x] ^ high_row[2*x+1];
      x_last[x]   = high_row[2*x+1] ^ high_row[2*x+2];
    end
  end

  // Z frame, the transpose. Data row 2k is frame column 2k, so an odd frame
  // row y gets its share in columns k-1 (data row 2k) and k (data row 2k+1),
  // and an even frame row gets both data rows in column k.
  logic [Rows-1:0] z_left;
  logic [Rows-1:0] z_right;

  function automatic logic pair_bits(logic [HalfW-1:0] row, int y);
    return ((y >= 1) ? row[y-1] : 1'b0) ^ row[y];
  endfunction

  always_comb begin
    for (int y = 0; y < int'(Rows); y++) begin
      if (y % 2 == 1) begin
        z_left[y]  = pair_bits(low_row, y);
        z_right[y] = pair_bits(high_row, y);
      end else begin
        z_left[y]  = 1'b0;
        z_right[y] = pair_bits(low_row, y) ^ pair_bits(high_row, y);
      end
    end
  end

  // Placement by word index
  logic [FrameBits-1:0] x_share;
  logic [FrameBits-1:0] z_share;

  always_comb begin
    for (int y = 0; y < int'(Rows); y++) begin
      for (int x = 0; x < int'(Cols); x++) begin
        if (y % 2 == 1) begin
          x_share[Cols*y+x] = write_index_i == 4'(y / 2) && x_middle[x];
        end else begin
          x_share[Cols*y+x] = (write_index_i == 4'(y / 2) && x_first[x]) ||
              (y >= 2 && write_index_i == 4'(y / 2 - 1) && x_last[x]);
        end
        z_share[Cols*y+x] = (write_index_i == 4'(x) && z_right[y]) ||
            (write_index_i == 4'(x + 1) && z_left[y]);
      end
    end
  end

  assign share_o = basis_i ? z_share : x_share;

  // The logical operator is frame column 0: data column 0 for X, data row 0 for Z
  logic observable_q;
  logic observable_share;

  assign observable_share = basis_i ? (write_index_i == 4'd0 && ^low_row) :
      low_row[0] ^ high_row[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) observable_q <= 1'b0;
    else if (clear_i) observable_q <= 1'b0;
    else if (write_i) observable_q <= observable_q ^ observable_share;
  end

  assign observable_o = observable_q;

endmodule
