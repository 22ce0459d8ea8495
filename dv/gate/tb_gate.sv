`timescale 1ns / 10ps
// Netlist testbench: replays a top-level trace (+TRACE=file) on the synthesized block
module tb_gate;

  // Ports
  reg         clk = 1'b0;
  reg         rst_n = 1'b1;
  reg         s_axis_tvalid = 1'b0;
  wire        s_axis_tready;
  reg  [63:0] s_axis_tdata = 64'h0;
  reg         s_axis_tlast = 1'b0;
  reg  [ 3:0] s_axis_tuser = 4'h0;
  wire        m_axis_tvalid;
  reg         m_axis_tready = 1'b0;
  wire [63:0] m_axis_tdata;
  wire        m_axis_tlast;
  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg         pwrite = 1'b0;
  reg  [11:0] paddr = 12'h0;
  reg  [31:0] pwdata = 32'h0;
  reg  [ 3:0] pstrb = 4'h0;
  reg  [ 2:0] pprot = 3'h0;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;

  bsq_decoder u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // Verdict
  integer cycle = -1;
  integer errors = 0;
  integer mismatches = 0;
  integer timing_diffs = 0;
  string  first_error = "";

  task automatic fail(input string text);
    errors++;
    if (first_error == "") first_error = $sformatf("cycle %0d: %s", cycle, text);
    if (errors <= 100) $display("[%0d] GATE ERROR %s", cycle, text);
  endtask

  // Trace
  string         trace_path;
  integer        end_cycle = -1;

  integer        event_cycle     [$];
  bit            event_is_reset  [$];
  bit            event_value     [$];

  integer        beat_offer      [$];
  integer        beat_last       [$];
  bit            beat_accepted   [$];
  logic   [63:0] beat_data       [$];
  bit            beat_tlast      [$];
  logic   [ 3:0] beat_user       [$];

  integer        apb_setup       [$];
  integer        apb_done        [$];
  bit            apb_write       [$];
  logic   [11:0] apb_addr        [$];
  logic   [31:0] apb_wdata       [$];
  logic   [ 3:0] apb_strb        [$];
  logic   [ 2:0] apb_prot        [$];
  integer        apb_kind        [$];
  logic   [31:0] apb_rdata       [$];

  integer        record_ready    [$];
  integer        record_bound    [$];
  integer        record_frame    [$];
  bit            record_predicted[$];
  integer        record_count    [$];
  integer        record_first    [$];
  logic   [63:0] record_words    [$];

  localparam integer KindOk = 0;
  localparam integer KindValue = 1;
  localparam integer KindError = 2;

  // Reads the whole trace. Any line that does not parse fails the run.
  task automatic read_trace();
    integer fd;
    integer line_number = 0;
    integer words_left = 0;
    integer version;
    integer seed;
    integer a, b, c, d, e;
    logic [63:0] data;
    logic [31:0] value;
    logic [11:0] addr;
    logic [ 3:0] nibble;
    logic [ 2:0] prot;
    string line, word, name, kind;
    bit header = 1'b0;

    fd = $fopen(trace_path, "r");
    if (fd == 0) begin
      fail({"cannot open the trace ", trace_path});
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if ($sscanf(line, "%s", word) != 1) word = "";
      if (!header && word != "bsq_trace") begin
        fail($sformatf("trace line %0d: no bsq_trace header", line_number));
        break;
      end
      if (words_left != 0 && word != "word") begin
        fail($sformatf("trace line %0d: record ends %0d words early", line_number, words_left));
        break;
      end
      // Icarus cannot take a string in a case statement
      if (word == "bsq_trace") begin
        if ($sscanf(
                line, "bsq_trace %d %s %d", version, name, seed
            ) != 3 || version != 1 || header) begin
          fail($sformatf("trace line %0d: bad header", line_number));
          break;
        end
        header = 1'b1;
        $display("trace of test %s seed %0d", name, seed);
      end else if (word == "reset" || word == "ready") begin
        if ($sscanf(line, "%s %d %d", kind, a, b) != 3 || b > 1) begin
          fail($sformatf("trace line %0d: unparsed", line_number));
          break;
        end
        event_cycle.push_back(a);
        event_is_reset.push_back(word == "reset");
        event_value.push_back(b[0]);
      end else if (word == "beat") begin
        if ($sscanf(line, "beat %d %d %d %h %d %h", a, b, c, data, d, nibble) != 6) begin
          fail($sformatf("trace line %0d: unparsed", line_number));
          break;
        end
        beat_offer.push_back(a);
        beat_last.push_back(b);
        beat_accepted.push_back(c != 0);
        beat_data.push_back(data);
        beat_tlast.push_back(d != 0);
        beat_user.push_back(nibble);
      end else if (word == "apb") begin
        if ($sscanf(
                line,
                "apb %d %d %d %h %h %h %h %s %h",
                a,
                b,
                c,
                addr,
                value,
                nibble,
                prot,
                kind,
                data
            ) != 9 || (kind != "ok" && kind != "value" && kind != "error")) begin
          fail($sformatf("trace line %0d: unparsed", line_number));
          break;
        end
        apb_setup.push_back(a);
        apb_done.push_back(b);
        apb_write.push_back(c != 0);
        apb_addr.push_back(addr);
        apb_wdata.push_back(value);
        apb_strb.push_back(nibble);
        apb_prot.push_back(prot);
        apb_kind.push_back(kind == "ok" ? KindOk : kind == "value" ? KindValue : KindError);
        apb_rdata.push_back(data[31:0]);
      end else if (word == "record") begin
        if ($sscanf(line, "record %d %d %d %d %d", a, b, c, d, e) != 5 || e < 2) begin
          fail($sformatf("trace line %0d: unparsed", line_number));
          break;
        end
        record_ready.push_back(a);
        record_bound.push_back(b);
        record_frame.push_back(c);
        record_predicted.push_back(d != 0);
        record_count.push_back(e);
        record_first.push_back(record_words.size());
        words_left = e;
      end else if (word == "word") begin
        if (words_left == 0 || $sscanf(line, "word %h", data) != 1) begin
          fail($sformatf("trace line %0d: unparsed", line_number));
          break;
        end
        record_words.push_back(data);
        words_left--;
      end else if (word == "end") begin
        if ($sscanf(line, "end %d", a) != 1) begin
          fail($sformatf("trace line %0d: unparsed", line_number));
          break;
        end
        end_cycle = a;
      end else begin
        fail($sformatf("trace line %0d: unparsed", line_number));
        break;
      end
      if (end_cycle >= 0) break;
    end
    if (errors == 0 && end_cycle < 0) fail("trace has no end line");
    if (errors == 0 && $fgets(line, fd) != 0) fail("trace goes on after its end line");
    $fclose(fd);
    $display("trace: %0d cycles, %0d ingress beats, %0d APB accesses, %0d records", end_cycle,
             beat_offer.size(), apb_setup.size(), record_count.size());
  endtask

  // Reset check
  // Before reset some control output must be X, which shows that the flops
  // start unknown. While rst_n is low the four outputs that the interface
  // specification names must be 0, and from the release on all six control
  // outputs must be 0 or 1 in every cycle.
  bit     released = 1'b0;
  integer known_checks = 0;
  integer unknown_cycles = 0;
  integer reset_checks = 0;

  localparam string ControlNames = "s_axis_tready m_axis_tvalid m_axis_tlast pready pslverr irq";
  wire [5:0] controls = {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};

  task automatic check_controls();
    if (!rst_n) begin
      reset_checks++;
      if (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0)
        fail($sformatf(
             "reset: s_axis_tready %b m_axis_tvalid %b pready %b irq %b while rst_n is low",
             s_axis_tready,
             m_axis_tvalid,
             pready,
             irq
             ));
    end
    if (!released) return;
    known_checks++;
    if (^controls !== 1'bx) return;

    // Only the first few cycles with an unknown output are listed
    unknown_cycles++;
    if (unknown_cycles <= 3)
      fail($sformatf("reset: control output unknown after release (%s): %b", ControlNames, controls
           ));
  endtask

  // Ingress
  integer beat_index = 0;
  bit     offering = 1'b0;

  task automatic drive_ingress();
    while (beat_index < beat_offer.size()) begin
      if (offering && !beat_accepted[beat_index] && cycle > beat_last[beat_index]) begin
        offering = 1'b0;
        beat_index++;
      end else if (!offering && beat_offer[beat_index] <= cycle) begin
        offering = 1'b1;
        if (beat_offer[beat_index] != cycle) timing_diffs++;
        s_axis_tdata = beat_data[beat_index];
        s_axis_tlast = beat_tlast[beat_index];
        s_axis_tuser = beat_user[beat_index];
      end else break;
    end
    s_axis_tvalid = offering;
    if (!offering) s_axis_tlast = 1'b0;
  endtask

  task automatic sample_ingress(output bit taken);
    taken = 1'b0;
    if (!offering || s_axis_tready !== 1'b1 || !rst_n) return;
    taken = 1'b1;
    if (!beat_accepted[beat_index])
      fail($sformatf("ingress beat %0d accepted, the trace has it taken back", beat_index));
    else if (cycle != beat_last[beat_index]) begin
      timing_diffs++;
      fail($sformatf(
           "ingress beat %0d accepted at cycle %0d, in the trace at %0d",
           beat_index,
           cycle,
           beat_last[beat_index]
           ));
    end
  endtask

  // APB
  integer apb_index = 0;
  integer apb_state = 0;

  task automatic drive_apb();
    if (apb_state == 1) begin
      penable   = 1'b1;
      apb_state = 2;
    end else if (apb_state == 0 && apb_index < apb_setup.size() && apb_setup[apb_index] <= cycle) begin
      if (apb_setup[apb_index] != cycle) begin
        timing_diffs++;
        fail($sformatf(
             "APB access %0d set up at cycle %0d, in the trace at %0d",
             apb_index,
             cycle,
             apb_setup[apb_index]
             ));
      end
      psel      = 1'b1;
      penable   = 1'b0;
      pwrite    = apb_write[apb_index];
      paddr     = apb_addr[apb_index];
      pwdata    = apb_wdata[apb_index];
      pstrb     = apb_strb[apb_index];
      pprot     = apb_prot[apb_index];
      apb_state = 1;
    end else if (apb_state == 0) begin
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic sample_apb(output bit done);
    string what;
    done = 1'b0;
    if (apb_state != 2 || pready !== 1'b1) return;
    done = 1'b1;
    // A ternary of two string literals pads the shorter one in Icarus
    if (apb_write[apb_index]) what = "write";
    else what = "read";
    what = $sformatf("APB access %0d (%s at 0x%03x)", apb_index, what, apb_addr[apb_index]);
    if (cycle != apb_done[apb_index]) begin
      timing_diffs++;
      fail($sformatf("%s done at cycle %0d, in the trace at %0d", what, cycle, apb_done[apb_index]
           ));
    end
    case (apb_kind[apb_index])
      KindError: begin
        if (pslverr !== 1'b1) fail($sformatf("%s: pslverr %b, expected 1", what, pslverr));
        if (!apb_write[apb_index] && prdata !== 32'h0)
          fail($sformatf("%s: prdata 0x%08x with pslverr, expected 0", what, prdata));
      end
      KindValue: begin
        if (pslverr !== 1'b0) fail($sformatf("%s: pslverr %b, expected 0", what, pslverr));
        if (prdata !== apb_rdata[apb_index]) begin
          mismatches++;
          fail($sformatf("%s: prdata 0x%08x, expected 0x%08x", what, prdata, apb_rdata[apb_index]));
        end
      end
      default: begin
        if (pslverr !== 1'b0) fail($sformatf("%s: pslverr %b, expected 0", what, pslverr));
        if (!apb_write[apb_index] && ^prdata === 1'bx)
          fail($sformatf("%s: prdata 0x%08x has unknown bits", what, prdata));
      end
    endcase
  endtask

  // Records
  integer        record_index = 0;
  integer        status_offer = -1;
  logic   [63:0] taken             [$];

  // Edge entries of a record's edge beats, three a beat, empty ones left out
  logic   [20:0] expected_edges    [$];
  logic   [20:0] actual_edges      [$];

  task automatic edge_entries(input bit actual, input integer first, input integer count,
                              input string where);
    logic [63:0] beat;
    logic [20:0] entry;
    for (integer k = 0; k < count; k++) begin
      beat = actual ? taken[1+k] : record_words[first+1+k];
      if (beat[63] !== 1'b0) fail($sformatf("%s: edge beat %0d has bit 63 set", where, k));
      for (integer third = 0; third < 3; third++) begin
        entry = beat[21*third+:21];
        if (entry[20] === 1'b1) begin
          if (third > 0 && beat[21*third-1] !== 1'b1)
            fail($sformatf("%s: edge entry after an empty one in beat %0d", where, k));
          if (actual) actual_edges.push_back(entry);
          else expected_edges.push_back(entry);
        end else if (entry !== 21'h0)
          fail($sformatf("%s: empty edge entry 0x%06x in beat %0d", where, entry, k));
        else if (k != count - 1 || third == 0)
          fail($sformatf("%s: empty edge entry before the last beat's tail", where));
      end
    end
  endtask

  task automatic compare_record();
    integer count, first, frame, edge_beats, found;
    logic [63:0] status;
    bit late;
    string where;
    integer errors_before;

    errors_before = errors;
    where = $sformatf("record %0d", record_index);
    if (record_index >= record_count.size()) begin
      fail(
          $sformatf(
          "%s of %0d beats, the model expects %0d records", where, taken.size(), record_count.size()
          ));
      return;
    end
    count = record_count[record_index];
    first = record_first[record_index];
    frame = record_frame[record_index];
    if (!record_predicted[record_index]) begin
      fail({where, ": the model could not predict it, so the trace cannot judge it"});
      return;
    end
    if (taken.size() != count) begin
      fail($sformatf("%s: %0d beats, the model expects %0d", where, taken.size(), count));
      mismatches++;
      return;
    end

    // Header, and status with the late bit from this run's own timing
    if (taken[0] !== record_words[first])
      fail($sformatf("%s: header 0x%016x, expected 0x%016x", where, taken[0], record_words[first]));
    late   = status_offer - record_ready[record_index] > record_bound[record_index];
    status = record_words[first+count-1] | ({63'h0, late} << 11);
    if (taken[count-1] !== status)
      fail($sformatf("%s: status 0x%016x, expected 0x%016x", where, taken[count-1], status));

    // Frame words in place, edges as a set because their order is free
    for (integer k = 0; k < frame; k++)
      if (taken[count-1-frame+k] !== record_words[first+count-1-frame+k])
        fail($sformatf(
             "%s: frame word %0d 0x%016x, expected 0x%016x",
             where,
             k,
             taken[count-1-frame+k],
             record_words[first+count-1-frame+k]
             ));
    edge_beats = count - 2 - frame;
    if (edge_beats > 0) begin
      expected_edges.delete();
      actual_edges.delete();
      edge_entries(1'b0, first, edge_beats, {where, " (model)"});
      edge_entries(1'b1, first, edge_beats, where);
      foreach (expected_edges[k]) begin
        found = -1;
        foreach (actual_edges[j]) if (found < 0 && actual_edges[j] === expected_edges[k]) found = j;
        if (found < 0) fail($sformatf("%s: model edge 0x%06x missing", where, expected_edges[k]));
        else actual_edges.delete(found);
      end
      foreach (actual_edges[j])
      fail($sformatf("%s: edge 0x%06x is not in the model's set", where, actual_edges[j]));
    end
    if (errors != errors_before) mismatches++;
  endtask

  task automatic sample_record();
    if (!rst_n) begin
      taken.delete();
      status_offer = -1;
      return;
    end
    if (m_axis_tvalid === 1'b1 && m_axis_tlast === 1'b1 && status_offer < 0) status_offer = cycle;
    if (m_axis_tvalid === 1'b1 && m_axis_tready) begin
      taken.push_back(m_axis_tdata);
      if (m_axis_tlast === 1'b1) begin
        compare_record();
        record_index++;
        taken.delete();
        status_offer = -1;
      end
    end
  endtask

  // Run
  // Inputs change 1 ns after the falling edge and outputs are sampled 1 ns
  // before the rising edge, so no check races the zero-delay netlist.
  integer event_index = 0;
  integer x_before_reset = 0;
  bit     ingress_taken;
  bit     apb_taken;

  initial begin
    if (!$value$plusargs("TRACE=%s", trace_path)) trace_path = "trace.txt";
    read_trace();
    if (errors == 0) begin
      // X start
      #1;
      for (integer k = 0; k < 6; k++)
      x_before_reset += controls[k] !== 1'b0 && controls[k] !== 1'b1;
      $display("control outputs unknown before reset: %0d of 6", x_before_reset);
      if (x_before_reset == 0) fail("reset: every control output is known before reset");

      for (cycle = 0; cycle <= end_cycle; cycle++) begin
        while (event_index < event_cycle.size() && event_cycle[event_index] <= cycle) begin
          if (event_is_reset[event_index]) rst_n = event_value[event_index];
          else m_axis_tready = event_value[event_index];
          event_index++;
        end
        if (rst_n) released = 1'b1;
        else begin
          released  = 1'b0;
          offering  = 1'b0;
          apb_state = 0;
        end
        drive_ingress();
        drive_apb();

        #3;
        check_controls();
        sample_ingress(ingress_taken);
        sample_apb(apb_taken);
        sample_record();

        #1 clk = 1'b1;
        #5 clk = 1'b0;
        if (ingress_taken) begin
          offering = 1'b0;
          beat_index++;
        end
        if (apb_taken) begin
          apb_state = 0;
          penable   = 1'b0;
          apb_index++;
        end
        #1;
      end
      cycle = end_cycle;

      if (beat_index != beat_offer.size())
        fail($sformatf(
             "%0d of %0d ingress beats taken, not beat %0d (taken at cycle %0d in the trace)",
             beat_index,
             beat_offer.size(),
             beat_index,
             beat_last[beat_index]
             ));
      if (apb_index != apb_setup.size())
        fail($sformatf("%0d of %0d APB accesses completed", apb_index, apb_setup.size()));
      if (record_index != record_count.size())
        fail($sformatf("%0d of %0d records received", record_index, record_count.size()));
      if (taken.size() != 0) fail($sformatf("a record of %0d beats is unfinished", taken.size()));
      $display("replay: %0d cycles, %0d beats, %0d APB accesses, %0d records compared",
               end_cycle + 1, beat_index, apb_index, record_index);
      $display(
          "reset check: %0d cycles in reset, %0d cycles after release, %0d with a control output unknown",
          reset_checks, known_checks, unknown_cycles);
      $display("mismatches: %0d, timing differences from the trace: %0d", mismatches, timing_diffs);
    end
    if (errors == 0) $display("GATE PASS");
    else $display("GATE FAIL %s (%0d errors)", first_error, errors);
    $finish;
  end

endmodule
