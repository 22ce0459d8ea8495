// Record sink with random backpressure
module bsq_sink_bfm
  import bsq_pkg::*;
  import bsq_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_axis_tvalid,
    output logic        m_axis_tready,
    input  logic [63:0] m_axis_tdata,
    input  logic        m_axis_tlast
);

  int unsigned        stall_ppm = 0;
  tb_rng              rng = new(2);

  record_t            records         [$];
  logic        [63:0] beats           [$];
  longint             cycle = 0;
  int                 errors = 0;
  int                 truncated = 0;
  int                 received = 0;
  longint             beats_taken = 0;

  function automatic void set_seed(longint unsigned seed);
    rng = new(seed ^ 64'h00ff_1234);
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("[%0d] SINK ERROR %s", cycle, text);
  endfunction

  // Splits a completed beat list into a record
  function automatic void parse(longint done, longint offered);
    record_t rec;
    int unsigned length;

    length = st_length(beats[$]);
    if (length < 2 || length > beats.size()) begin
      fail($sformatf("record of %0d beats gives length %0d", beats.size(), length));
      beats.delete();
      return;
    end
    if (length < beats.size()) begin
      truncated++;
      $display("[%0d] sink: %0d beats of a truncated record discarded", cycle,
               beats.size() - length);
      while (beats.size() > length) void'(beats.pop_front());
    end

    rec.header = beats[0];
    rec.status = beats[$];
    rec.beats = length;
    rec.done_cycle = done;
    rec.offer_cycle = offered;
    for (int unsigned k = 1; k + 1 < length; k++) rec.body.push_back(beats[k]);

    beats.delete();
    records.push_back(rec);
    received++;
  endfunction

  // Beat capture
  // The cycle in which a beat was first offered is kept as well, because a
  // status beat held by backpressure cannot change its late bit.
  longint beat_first = 0;
  bit     beat_waiting = 1'b0;

  always @(posedge clk) begin
    longint first;
    first = beat_waiting ? beat_first : cycle;
    cycle <= cycle + 1;
    if (m_axis_tvalid && m_axis_tready) begin
      beats.push_back(m_axis_tdata);
      beats_taken++;
      if (m_axis_tlast) parse(cycle, first);
    end
    beat_first   = first;
    beat_waiting = m_axis_tvalid && !m_axis_tready && rst_n;
  end

  // Backpressure
  // Tests can hold a record at its header (hold_header) or its status beat
  // (hold_last), or stop every beat (hold_all), so that a record leaves on a
  // cycle of their choice. With alternate set the sink is ready every other
  // cycle whatever stall_ppm says.
  bit   hold_header = 1'b0;
  bit   hold_last = 1'b0;
  bit   hold_all = 1'b0;
  bit   alternate = 1'b0;
  bit   at_header = 1'b1;
  logic ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else if (alternate) ready_q <= !ready_q;
    else ready_q <= (stall_ppm == 0) ? 1'b1 : !rng.chance(stall_ppm);
  end

  always @(posedge clk) begin
    if (!rst_n) at_header <= 1'b1;
    else if (m_axis_tvalid && m_axis_tready) at_header <= m_axis_tlast;
  end

  assign m_axis_tready = ready_q && !hold_all && !(hold_header && at_header && m_axis_tvalid) &&
      !(hold_last && m_axis_tvalid && m_axis_tlast);

  // Waits for a record, returns it in order
  task automatic next_record(output record_t rec);
    while (records.size() == 0) @(posedge clk);
    rec = records.pop_front();
  endtask

endmodule
