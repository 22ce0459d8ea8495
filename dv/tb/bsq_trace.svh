// Port trace for the netlist test (+TRACE=file)

string         trace_path = "";
bit            tracing = 1'b0;
longint        trace_cycle = 0;
string         trace_events           [$];
string         trace_beats            [$];

logic          trace_rst_n = 1'bx;
logic          trace_ready = 1'bx;
bit            trace_beat_open = 1'b0;
longint        trace_beat_offer = 0;
logic   [63:0] trace_beat_data;
logic          trace_beat_last;
logic   [ 3:0] trace_beat_user;

typedef struct {
  longint      setup;
  longint      done;
  logic        write;
  logic [11:0] addr;
  logic [31:0] wdata;
  logic [3:0]  strb;
  logic [2:0]  prot;
} trace_apb_t;

trace_apb_t trace_apb            [$];
longint     trace_apb_setup = -1;

initial begin
  if ($value$plusargs("TRACE=%s", trace_path)) begin
    tracing = 1'b1;
    u_apb.keep_finished = 1'b1;
    u_scoreboard.keep_expected = 1'b1;
  end
end

function automatic string trace_beat_line(bit accepted, longint last);
  return $sformatf(
      "beat %0d %0d %0d %016x %0d %x",
      trace_beat_offer,
      last,
      accepted,
      trace_beat_data,
      trace_beat_last,
      trace_beat_user
  );
endfunction

// Stimulus as sampled on every rising edge. The APB outcomes come from the
// tests' own expectations and the records from the reference model, so the
// netlist testbench replays the run without the model.
always @(posedge clk) begin
  if (tracing) begin
    if (rst_n !== trace_rst_n)
      trace_events.push_back($sformatf("reset %0d %b", trace_cycle, rst_n));
    if (m_axis_tready !== trace_ready)
      trace_events.push_back($sformatf("ready %0d %b", trace_cycle, m_axis_tready));
    trace_rst_n = rst_n;
    trace_ready = m_axis_tready;

    // Ingress beats, with a beat taken back (at reset) ending unaccepted
    if (trace_beat_open && (!s_axis_tvalid || s_axis_tdata !== trace_beat_data ||
                            s_axis_tlast !== trace_beat_last || s_axis_tuser !== trace_beat_user)) begin
      trace_beats.push_back(trace_beat_line(1'b0, trace_cycle - 1));
      trace_beat_open = 1'b0;
    end
    if (s_axis_tvalid && !trace_beat_open) begin
      trace_beat_open  = 1'b1;
      trace_beat_offer = trace_cycle;
      trace_beat_data  = s_axis_tdata;
      trace_beat_last  = s_axis_tlast;
      trace_beat_user  = s_axis_tuser;
    end
    if (s_axis_tvalid && s_axis_tready) begin
      trace_beats.push_back(trace_beat_line(1'b1, trace_cycle));
      trace_beat_open = 1'b0;
    end

    // APB accesses at the ports
    if (psel && !penable) trace_apb_setup = trace_cycle;
    if (psel && penable && pready) begin
      trace_apb.push_back('{trace_apb_setup, trace_cycle, pwrite, paddr, pwdata, pstrb, pprot});
      trace_apb_setup = -1;
    end
  end
  trace_cycle++;
end

// Written when the test ends. The scoreboard counts the first edge as
// cycle 1, the trace as cycle 0.
function automatic void trace_write();
  int fd;
  int word = 0;
  if (trace_beat_open) trace_beats.push_back(trace_beat_line(1'b0, trace_cycle - 1));
  trace_beat_open = 1'b0;
  fd = $fopen(trace_path, "w");
  if (fd == 0) begin
    fail({"cannot write the trace ", trace_path});
    return;
  end
  $fdisplay(fd, "bsq_trace 1 %s %0d", test_name, seed);
  foreach (trace_events[k]) $fdisplay(fd, "%s", trace_events[k]);
  foreach (trace_beats[k]) $fdisplay(fd, "%s", trace_beats[k]);

  // APB accesses at the ports beside the requests the tests made
  if (trace_apb.size() != u_apb.finished.size())
    fail($sformatf(
         "trace: %0d APB accesses at the ports, %0d requests finished",
         trace_apb.size(),
         u_apb.finished.size()
         ));
  foreach (trace_apb[k]) begin
    apb_request r;
    string kind;
    if (k >= u_apb.finished.size()) break;
    r = u_apb.finished[k];
    if (r.write != trace_apb[k].write || r.addr != trace_apb[k].addr)
      fail($sformatf("trace: APB access %0d at the ports is not request %0d", k, k));
    case (r.expect_kind)
      ExpectValue: kind = "value";
      ExpectError: kind = "error";
      default: kind = "ok";
    endcase
    $fdisplay(fd, "apb %0d %0d %0d %03x %08x %x %x %s %08x", trace_apb[k].setup, trace_apb[k].done,
              trace_apb[k].write, trace_apb[k].addr, trace_apb[k].wdata, trace_apb[k].strb,
              trace_apb[k].prot, kind, r.expect_kind == ExpectValue ? r.expected : 32'h0);
  end

  // Records as the model expects them
  foreach (u_scoreboard.expected_count[k]) begin
    $fdisplay(fd, "record %0d %0d %0d %0d %0d", u_scoreboard.expected_ready[k] - 1,
              u_scoreboard.expected_bound[k], u_scoreboard.expected_frame_beats[k],
              u_scoreboard.expected_predicted[k], u_scoreboard.expected_count[k]);
    for (int i = 0; i < u_scoreboard.expected_count[k]; i++)
    $fdisplay(fd, "word %016x", u_scoreboard.expected_beats[word++]);
  end
  $fdisplay(fd, "end %0d", trace_cycle);
  $fclose(fd);
endfunction
