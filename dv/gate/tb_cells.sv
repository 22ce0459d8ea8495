`timescale 1ns / 10ps
// Flop cell check: the ASAP7 models as Icarus runs them at zero delay
module tb_cells;

  reg clk = 1'b0;
  reg d = 1'b0;
  reg resetn = 1'b1;
  reg setn = 1'b1;

  // Chains on one clock: plain flop, inverter, reset flop, plain flop, and
  // two plain flops back to back. A flop that took its input after the edge
  // would shift two stages at once.
  wire q0, n0, qn1, q2;
  wire qn_set;
  wire q_pair;

  DFFHQx4_ASAP7_75t_R u_first (
      .Q  (q0),
      .D  (d),
      .CLK(clk)
  );
  INVx1_ASAP7_75t_R u_inv (
      .Y(n0),
      .A(q0)
  );
  DFFASRHQNx1_ASAP7_75t_R u_reset (
      .QN    (qn1),
      .D     (n0),
      .RESETN(resetn),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFHQx4_ASAP7_75t_R u_last (
      .Q  (q2),
      .D  (qn1),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_pair (
      .Q  (q_pair),
      .D  (q0),
      .CLK(clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_set (
      .QN    (qn_set),
      .D     (1'b0),
      .RESETN(1'b1),
      .SETN  (setn),
      .CLK   (clk)
  );

  integer errors = 0;
  reg [2:0] history = 3'b000;

  task automatic expect_value(input string what, input logic actual, input logic expected);
    if (actual !== expected) begin
      errors++;
      $display("CELLS ERROR %s: %b, expected %b", what, actual, expected);
    end
  endtask

  // One clock period, data changed 1 ns after the falling edge
  task automatic step(input logic value);
    #1 d = value;
    #4 clk = 1'b1;
    history = {history[1:0], value};
    #5 clk = 1'b0;
  endtask

  initial begin
    // Unknown start, then the asynchronous reset and set without a clock
    #1;
    expect_value("plain flop before the first edge", q0, 1'bx);
    expect_value("reset flop before reset", qn1, 1'bx);
    expect_value("set flop before set", qn_set, 1'bx);
    resetn = 1'b0;
    setn   = 1'b0;
    #1;
    expect_value("reset flop in reset (QN)", qn1, 1'b1);
    expect_value("set flop in set (QN)", qn_set, 1'b0);
    #1 resetn = 1'b1;
    setn = 1'b1;
    #1 clk = 1'b0;

    // Shift a pattern: q0 follows d by one edge, QN of the reset flop is q0
    // by one more, and q2 is that QN by a third
    step(1'b1);
    expect_value("plain flop at the first edge", q0, 1'b1);
    expect_value("reset flop takes the unknown of the plain flop (QN)", qn1, 1'bx);
    expect_value("set flop takes D at its edge (QN)", qn_set, 1'b1);
    for (integer k = 0; k < 24; k++) begin
      step(k % 3 == 0 || k % 5 == 1);
      expect_value($sformatf("plain flop, edge %0d", k), q0, history[0]);
      expect_value($sformatf("reset flop, edge %0d (QN)", k), qn1, history[1]);
      expect_value($sformatf("second plain flop, edge %0d", k), q_pair, history[1]);
      if (k > 0) expect_value($sformatf("last flop, edge %0d", k), q2, history[2]);
    end

    // No capture on the falling edge
    #1 d = ~q0;
    #4 clk = 1'b1;
    #1 d = ~d;
    #4 clk = 1'b0;
    #1;
    expect_value("plain flop on the falling edge", q0, ~d);

    // The reset acts at once in the middle of a cycle and holds over an edge
    #1 resetn = 1'b0;
    #1 expect_value("reset flop reset mid-cycle (QN)", qn1, 1'b1);
    #3 clk = 1'b1;
    #1 expect_value("reset flop in reset over an edge (QN)", qn1, 1'b1);
    #4 clk = 1'b0;
    resetn = 1'b1;

    if (errors == 0) $display("CELLS PASS");
    else $display("CELLS FAIL %0d errors", errors);
    $finish;
  end

endmodule
