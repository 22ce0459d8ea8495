// Root flag per cluster label, two lookups and one write a cycle
module bsq_uf_root_flags #(
    parameter int unsigned LabelW = 8,
    parameter int unsigned Ports  = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          write_i,
    input  logic [LabelW-1:0]             write_label_i,
    input  logic                          write_value_i,
    input  logic [ Ports-1:0][LabelW-1:0] label_i,
    output logic [ Ports-1:0]             root_o
);

  localparam int unsigned Labels = 1 << LabelW;

  logic [Labels-1:0] flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else if (write_i) begin
      flag_q[write_label_i] <= write_value_i;
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign root_o[port] = flag_q[label_i[port]];
  end

`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !$isunknown(
      {write_label_i, write_value_i}
  ));
`endif

endmodule
