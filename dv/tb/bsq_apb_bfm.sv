// APB4 master
module bsq_apb_bfm
  import bsq_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int         errors = 0;
  int         accesses = 0;
  int         last_wait = 0;
  longint     cycle = 0;
  apb_request requests             [$];
  event       kick;

  // Completed requests in order, kept only when the testbench asks
  bit         keep_finished = 1'b0;
  apb_request finished             [$];

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $display("[%0d] APB ERROR %s", cycle, text);
  endfunction

  function automatic void check(apb_request r);
    string name = r.write ? $sformatf("write of 0x%08x strobe %b at 0x%03x", r.data, r.strb, r.addr)
                          : $sformatf("read at 0x%03x", r.addr);
    case (r.expect_kind)
      ExpectError: begin
        if (!r.err) fail({name, " completed without PSLVERR"});
        if (!r.write && r.rdata != 32'h0)
          fail($sformatf("%s returned 0x%08x with PSLVERR", name, r.rdata));
      end
      ExpectValue: begin
        if (r.err) fail({name, " gave PSLVERR"});
        else if (r.rdata !== r.expected)
          fail($sformatf("%s: read 0x%08x, expected 0x%08x", r.what, r.rdata, r.expected));
      end
      default: if (r.err) fail({name, " gave PSLVERR"});
    endcase
  endfunction

  // Driver
  // Outputs change on the falling edge only, so they never race the slave.
  // A request queued while the clock is low starts at once, which lets a
  // test place a setup phase in the first cycle after reset.
  initial begin
    apb_request r;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    forever begin
      if (requests.size() == 0) begin
        psel    = 1'b0;
        penable = 1'b0;
        @kick;
      end
      r = requests.pop_front();
      if (clk) @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = r.write;
      paddr   = r.addr;
      pwdata  = r.write ? r.data : 32'hdead_beef;
      pstrb   = r.write ? r.strb : 4'h0;
      pprot   = 3'(cycle);
      @(negedge clk);
      penable = 1'b1;
      r.waits = 0;
      forever begin
        @(posedge clk);
        if (pready) break;
        r.waits++;
      end
      r.rdata = prdata;
      r.err = pslverr;
      last_wait = r.waits;
      accesses++;
      check(r);
      if (keep_finished) finished.push_back(r);
      r.done = 1'b1;
      @(negedge clk);
      penable = 1'b0;
    end
  end

  function automatic apb_request request(bit write, logic [11:0] addr, logic [31:0] data,
                                         logic [3:0] strb, expect_e expect_kind,
                                         logic [31:0] expected = 0, string what = "");
    apb_request r = new(write, addr, data, strb, expect_kind, expected, what);
    return r;
  endfunction

  // Queues a request without waiting, for a transfer at a chosen moment
  function automatic void post(apb_request r);
    requests.push_back(r);
    ->kick;
  endfunction

  // Write whose access phase completes at the rising edge numbered at_edge,
  // the value of cycle sampled there. The setup phase starts on the falling
  // edge before the rising edge at_edge - 1, so the driver must be idle then.
  task automatic write_at(logic [11:0] addr, logic [31:0] data, longint at_edge);
    apb_request r = request(1'b1, addr, data, 4'hf, ExpectOk);
    if (clk) @(negedge clk);
    if (cycle > at_edge - 1 || requests.size() != 0) begin
      fail($sformatf("write at 0x%03x cannot complete at edge %0d", addr, at_edge));
      return;
    end
    while (cycle < at_edge - 1) @(negedge clk);
    run(r);
  endtask

  task automatic run(apb_request r);
    post(r);
    while (!r.done) @(posedge clk);
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data);
    run(request(1'b1, addr, data, 4'hf, ExpectOk));
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data);
    apb_request r = request(1'b0, addr, 0, 0, ExpectOk);
    run(r);
    data = r.rdata;
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, string what);
    run(request(1'b0, addr, 0, 0, ExpectValue, expected, what));
  endtask

  task automatic write_expect_error(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    run(request(1'b1, addr, data, strb, ExpectError));
  endtask

  task automatic read_expect_error(logic [11:0] addr);
    run(request(1'b0, addr, 0, 0, ExpectError));
  endtask

  // Registers
  task automatic read_id(output logic [31:0] value);
    read(RegId, value);
  endtask

  task automatic write_ctrl(bit edge_list, bit clear);
    write(RegCtrl, {30'h0, clear, edge_list});
  endtask

  task automatic read_ctrl(output logic [31:0] value);
    read(RegCtrl, value);
  endtask

  task automatic write_distance(int unsigned d);
    write(RegDistance, d);
  endtask

  task automatic write_basis(bit basis);
    write(RegBasis, {31'h0, basis});
  endtask

  task automatic write_commit(int unsigned commit);
    write(RegCommit, commit);
  endtask

  task automatic write_buffer(int unsigned buffer);
    write(RegBuffer, buffer);
  endtask

  task automatic write_weight(int unsigned space, int unsigned time_weight);
    write(RegWeight, {22'h0, 2'(time_weight), 6'h0, 2'(space)});
  endtask

  task automatic write_lat_bound(int unsigned bound);
    write(RegLatBound, bound);
  endtask

  task automatic read_fault(output logic [31:0] value);
    read(RegFault, value);
  endtask

  task automatic clear_fault(logic [6:0] bits);
    write(RegFault, {25'h0, bits});
  endtask

  task automatic write_irq_en(logic [6:0] bits);
    write(RegIrqEn, {25'h0, bits});
  endtask

  task automatic read_status(output logic [31:0] value);
    read(RegStatus, value);
  endtask

  task automatic read_lat_max(output logic [31:0] value);
    read(RegLatMax, value);
  endtask

  task automatic read_lat_last(output logic [31:0] value);
    read(RegLatLast, value);
  endtask

  task automatic read_late_count(output logic [31:0] value);
    read(RegLateCount, value);
  endtask

  task automatic read_windows(output logic [31:0] value);
    read(RegWindows, value);
  endtask

  task automatic read_lost(output logic [31:0] value);
    read(RegLost, value);
  endtask

  task automatic read_defects(output logic [31:0] value);
    read(RegDefects, value);
  endtask

  task automatic read_pairs(output logic [31:0] value);
    read(RegPairs, value);
  endtask

  task automatic read_growth_steps(output logic [31:0] value);
    read(RegGrowthSteps, value);
  endtask

  task automatic read_busy(output logic [31:0] value);
    read(RegBusy, value);
  endtask

  task automatic read_stalls(output logic [31:0] value);
    read(RegStalls, value);
  endtask

  task automatic read_cycles(output logic [31:0] value);
    read(RegCycles, value);
  endtask

  // Session registers, queued back to back
  task automatic set_session(int unsigned d, bit basis, int unsigned commit, int unsigned buffer,
                             int unsigned space = 2, int unsigned time_weight = 2,
                             bit edge_list = 1'b1);
    apb_request last;
    post(request(1'b1, RegDistance, d, 4'hf, ExpectOk));
    post(request(1'b1, RegBasis, {31'h0, basis}, 4'hf, ExpectOk));
    post(request(1'b1, RegCommit, commit, 4'hf, ExpectOk));
    post(request(1'b1, RegBuffer, buffer, 4'hf, ExpectOk));
    post(request(1'b1, RegWeight, {22'h0, 2'(time_weight), 6'h0, 2'(space)}, 4'hf, ExpectOk));
    last = request(1'b1, RegCtrl, {31'h0, edge_list}, 4'hf, ExpectOk);
    run(last);
  endtask

endmodule
