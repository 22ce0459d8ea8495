// Readout store with the stabilizer values and raw observable of the session basis
module bsq_ingress_readout
  import bsq_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [    DistW-1:0] distance_i,
    input  logic                 basis_i,
    input  logic                 clear_i,
    input  logic                 write_i,
    input  logic [          3:0] write_index_i,
    input  logic [         63:0] write_data_i,
    output logic [FrameBits-1:0] frame_o,
    output logic                 observable_o
);

  localparam int unsigned Size = DistMax;

  // Physical data bits, row by row
  logic [Size-1:0] bits_q[Size];
  logic [Size-1:0] col_mask;

  always_comb begin
    for (int c = 0; c < Size; c++) col_mask[c] = c < int'(distance_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < Size; r++) bits_q[r] <= '0;
    end else if (clear_i) begin
      for (int r = 0; r < Size; r++) bits_q[r] <= '0;
    end else if (write_i) begin
      for (int r = 0; r < Size; r++) begin
        if (r / 2 == int'(write_index_i) && r < int'(distance_i)) begin
          bits_q[r] <= write_data_i[32*(r%2)+:Size] & col_mask;
        end
      end
    end
  end

  // Frame qubit (r, c) of each basis, zero outside the grid
  function automatic logic frame_bit(logic [Size-1:0] bits[Size], int basis, int r, int c);
    if (r < 0 || c < 0 || r >= int'(Size) || c >= int'(Size)) return 1'b0;
    return (basis == 0) ? bits[r][c] : bits[c][r];
  endfunction

  // Stabilizer (x, y) sits at frame corner (y, 2x + 2 - rho) and touches the
  // frame qubits on both sides of it in rows y-1 and y.
  logic [FrameBits-1:0] frame_x;
  logic [FrameBits-1:0] frame_z;

  always_comb begin
    frame_x = '0;
    frame_z = '0;
    for (int y = 0; y < int'(RowsMax); y++) begin
      for (int x = 0; x < int'(ColsMax); x++) begin
        automatic int j_x = 2 * x + 2 - (y % 2);
        automatic int j_z = 2 * x + 2 - ((y + 1) % 2);
        frame_x[RowStride*y+x] = frame_bit(bits_q, 0, y - 1, j_x - 1) ^
            frame_bit(bits_q, 0, y - 1, j_x) ^ frame_bit(bits_q, 0, y, j_x - 1) ^
            frame_bit(bits_q, 0, y, j_x);
        frame_z[RowStride*y+x] = frame_bit(bits_q, 1, y - 1, j_z - 1) ^
            frame_bit(bits_q, 1, y - 1, j_z) ^ frame_bit(bits_q, 1, y, j_z - 1) ^
            frame_bit(bits_q, 1, y, j_z);
      end
    end
  end

  // Frame column 0 holds the logical operator
  logic parity_col;
  logic parity_row;

  always_comb begin
    parity_col = 1'b0;
    for (int r = 0; r < Size; r++) parity_col ^= bits_q[r][0];
  end

  assign parity_row = ^bits_q[0];
  assign frame_o = basis_i ? frame_z : frame_x;
  assign observable_o = basis_i ? parity_row : parity_col;

endmodule
