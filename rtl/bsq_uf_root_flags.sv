// Lost flag per cluster label, set when the label loses a union and cleared
// for a new window, two lookups and one write a cycle
module bsq_uf_root_flags #(
    parameter int unsigned LabelW = 8,
    parameter int unsigned Labels = 1 << LabelW,
    parameter int unsigned Ports  = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          lose_i,
    input  logic [LabelW-1:0]             lose_label_i,
    input  logic [ Ports-1:0][LabelW-1:0] label_i,
    output logic [ Ports-1:0]             root_o
);

  localparam int unsigned LowW = LabelW / 2;
  localparam int unsigned HighW = LabelW - LowW;
  localparam int unsigned Lows = 1 << LowW;
  localparam int unsigned Highs = 1 << HighW;

  typedef logic [Lows-1:0] low_t;
  typedef logic [Highs-1:0] high_t;

  // Labels are decoded in two halves, and a flag is selected by the and of
  // one line of each, so a lookup is an and-or rather than a mux tree
  function automatic low_t low_lines(logic [LowW-1:0] part);
    low_t lines;
    lines = '0;
    lines[part] = 1'b1;
    return lines;
  endfunction

  function automatic high_t high_lines(logic [HighW-1:0] part);
    high_t lines;
    lines = '0;
    lines[part] = 1'b1;
    return lines;
  endfunction

  logic  [Labels-1:0] lost_q;
  low_t               lose_low;
  high_t              lose_high;

  assign lose_low  = low_lines(lose_label_i[LowW-1:0]);
  assign lose_high = high_lines(lose_label_i[LabelW-1:LowW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (clear_i) begin
      lost_q <= '0;
    end else if (lose_i) begin
      for (int unsigned label = 0; label < Labels; label++) begin
        if (lose_high[label/Lows] && lose_low[label%Lows]) lost_q[label] <= 1'b1;
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port
    low_t               low;
    high_t              high;
    logic  [Labels-1:0] hit;

    assign low  = low_lines(label_i[port][LowW-1:0]);
    assign high = high_lines(label_i[port][LabelW-1:LowW]);

    for (genvar label = 0; label < Labels; label++) begin : g_hit
      assign hit[label] = lost_q[label] && high[label/Lows] && low[label%Lows];
    end

    assign root_o[port] = !(|hit);
  end

`ifndef SYNTHESIS
  a_lose_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lose_i |-> !$isunknown(lose_label_i));
  a_lose_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lose_i |-> int'(lose_label_i) < Labels);
  a_lose_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lose_i |-> !lost_q[lose_label_i]);
`endif

endmodule
