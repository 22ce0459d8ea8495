// Stream, APB and reset protocol assertions on the top's ports
module bsq_protocol_checks (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic [ 3:0] s_axis_tuser,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  // Internal reset leaves two cycles after rst_n, then the 64-cycle sweep
  localparam int ReleaseCycles = 2;
  localparam int SweepCycles = 64;

  int errors = 0;
  int since_reset = 0;
  int first_ready = -1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      first_ready <= -1;
    end else begin
      if (since_reset < 1_000_000) since_reset <= since_reset + 1;
      if (s_axis_tready && first_ready < 0) first_ready <= since_reset;
    end
  end

  // Ports idle in reset
  always @(posedge clk) begin
    if (!rst_n && (s_axis_tready || m_axis_tvalid || pready || irq)) begin
      errors++;
      $display("%t PROTOCOL ERROR port active while rst_n is low", $time);
    end
  end

  // Record stream
  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else errors++;

  a_m_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> $stable(m_axis_tdata) && $stable(m_axis_tlast))
  else errors++;

  // Syndrome stream, driven by the controller model
  a_s_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else errors++;

  a_s_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=>
      $stable(s_axis_tdata) && $stable(s_axis_tlast) && $stable(s_axis_tuser))
  else errors++;

  // No beat accepted before the clear sweep has ended
  a_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset < ReleaseCycles + SweepCycles |-> !s_axis_tready)
  else errors++;

  // APB master
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else errors++;

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=>
      psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb))
  else errors++;

  a_apb_end :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else errors++;

  // APB slave: no wait states once the internal reset is released
  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && since_reset >= ReleaseCycles |-> pready)
  else errors++;

endmodule
