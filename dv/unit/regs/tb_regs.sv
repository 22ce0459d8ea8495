// Counters and latency registers around a CLEAR write
module tb_regs;
  import bsq_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrLatMax = 12'h02C;
  localparam logic [11:0] AddrLatLast = 12'h030;
  localparam logic [11:0] AddrLateCount = 12'h034;
  localparam logic [11:0] AddrWindows = 12'h040;
  localparam int Counters = 8;
  localparam int Offsets = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic             psel = 1'b0;
  logic             penable = 1'b0;
  logic             pwrite = 1'b0;
  logic      [11:0] paddr = '0;
  logic      [31:0] pwdata = '0;
  logic      [31:0] prdata;
  logic             pready;
  logic             pslverr;
  sess_cfg_t        reg_cfg;
  logic      [15:0] latency_bound;
  event_t           events = '0;
  logic             retire_valid = 1'b0;
  retire_t          retire = '0;
  logic             irq;

  bsq_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .reg_cfg_o      (reg_cfg),
      .latency_bound_o(latency_bound),
      .event_i        (events),
      .retire_valid_i (retire_valid),
      .retire_i       (retire),
      .session_open_i (1'b0),
      .engine_busy_i  (1'b0),
      .irq_o          (irq)
  );

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
  endfunction

  // Counters in the order of the statistics addresses after LATE_COUNT. An
  // event of the growth engine, the ingress or the retire state of the
  // record source arrives one cycle after it happened. DEFECTS and PAIRS
  // are counted out after their phase, and BUSY is the controller's own
  // signal, so their events count in the cycle they arrive.
  typedef enum int {
    Late = 0,
    Windows,
    Lost,
    Defects,
    Pairs,
    GrowthSteps,
    Busy,
    Stalls
  } counter_e;

  localparam bit Delay[Counters] = '{1, 1, 1, 0, 0, 1, 0, 1};

  function automatic logic [11:0] counter_addr(int k);
    return k == Late ? AddrLateCount : AddrWindows + 12'(4 * (k - 1));
  endfunction

  // Event inputs of one counter for the coming cycle
  task automatic drive_event(int k, bit on);
    events <= '0;
    retire_valid <= 1'b0;
    retire <= '0;
    if (!on) return;
    unique case (k)
      Late: begin
        retire_valid <= 1'b1;
        retire.late <= 1'b1;
        retire.latency <= 16'd1300;
      end
      Windows: events.window_done <= 1'b1;
      Lost: events.window_lost <= 1'b1;
      Defects: events.defect <= 1'b1;
      Pairs: events.pair <= 1'b1;
      GrowthSteps: events.growth_step <= 1'b1;
      Busy: events.engine_busy <= 1'b1;
      Stalls: events.ingress_stall <= 1'b1;
      default: ;
    endcase
  endtask

  // One APB access, completed in its first access cycle
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata);
    psel   <= 1'b1;
    pwrite <= write;
    paddr  <= addr;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    rdata = prdata;
    if (!pready || pslverr) fail($sformatf("access to 0x%03h failed", addr));
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  logic [31:0] rdata;
  int unsigned reached_lost = 0;
  int unsigned reached_kept = 0;

  // An event arrives at offset cycles from the access cycle of the CLEAR
  // write, with one event long before and one long after. The event counts
  // when it happened after the cycle of the write.
  task automatic clear_case(int k, int offset);
    int unsigned expected;
    int happened;

    drive_event(k, 1'b1);
    @(posedge clk);
    drive_event(k, 1'b0);
    repeat (5) @(posedge clk);

    // Setup phase, then the access phase in cycle 0 with the event placed
    // around it
    pwrite <= 1'b1;
    paddr  <= AddrCtrl;
    pwdata <= 32'h3;
    for (int c = -Offsets; c <= Offsets; c++) begin
      if (c == -1) psel <= 1'b1;
      if (c == 0) penable <= 1'b1;
      if (c == 1) begin
        psel <= 1'b0;
        penable <= 1'b0;
      end
      drive_event(k, c == offset);
      @(posedge clk);
    end
    drive_event(k, 1'b0);
    repeat (5) @(posedge clk);

    drive_event(k, 1'b1);
    @(posedge clk);
    drive_event(k, 1'b0);
    repeat (3) @(posedge clk);

    happened = offset - int'(Delay[k]);
    expected = 1 + (happened > 0 ? 1 : 0);
    if (happened == 0) reached_lost++;
    if (happened == 1) reached_kept++;
    apb(1'b0, counter_addr(k), '0, rdata);
    if (rdata != expected)
      fail($sformatf(
           "counter %0d, event %0d cycles from CLEAR: read %0d, expected %0d",
           k,
           offset,
           rdata,
           expected
           ));
    if (k == Late) begin
      apb(1'b0, AddrLatLast, '0, rdata);
      if (rdata != 32'd1300) fail($sformatf("LAT_LAST %0d after CLEAR", rdata));
    end
  endtask

  // A record accepted in the cycle of the CLEAR leaves the latency
  // registers at zero
  task automatic latency_case();
    psel   <= 1'b1;
    pwrite <= 1'b1;
    paddr  <= AddrCtrl;
    pwdata <= 32'h3;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    drive_event(Late, 1'b1);
    @(posedge clk);
    drive_event(Late, 1'b0);
    repeat (3) @(posedge clk);
    apb(1'b0, AddrLatLast, '0, rdata);
    if (rdata != 0) fail($sformatf("LAT_LAST %0d, record of the CLEAR cycle kept", rdata));
    apb(1'b0, AddrLatMax, '0, rdata);
    if (rdata != 0) fail($sformatf("LAT_MAX %0d, record of the CLEAR cycle kept", rdata));
  endtask

  initial begin
    if (!Cfg.stats) $fatal(1, "TEST FAILED: the default build has no statistics");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int k = 0; k < Counters; k++) begin
      for (int offset = -Offsets; offset <= Offsets; offset++) clear_case(k, offset);
    end
    latency_case();

    $display("events lost in the CLEAR cycle %0d, kept in the cycle after %0d", reached_lost,
             reached_kept);
    if (reached_lost != Counters || reached_kept != Counters) fail("a CLEAR case was not reached");
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (100_000) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
