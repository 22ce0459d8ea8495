// Record scoreboard of the decoder top, driven by the reference model
module bsq_scoreboard
  import bsq_pkg::*;
  import bsq_model_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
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
    input logic        irq,

    input int unsigned lat_bound,
    input logic        allow_erasure_loss
);

  // Results read by the tests
  int errors = 0;
  int records_checked = 0;
  int lost_count[16];
  int timing_lost = 0;
  int worst_latency = 0;
  int late_count = 0;
  int late_bit_count = 0;
  int truncated = 0;
  int late_open = 0;
  int sessions = 0;
  int edges_checked = 0;
  int frames_checked = 0;
  work_t worst_work;
  work_t work_log[$];

  bsq_model model;
  bsq_unpacker unpacker;

  longint cycle;
  bit reset_seen;
  int seq_expected;

  // Register mirror
  sess_cfg_t regs;
  int unsigned lat_bound_reg;

  // Stream state
  bit in_packet;
  logic [3:0] packet_kind;
  sess_cfg_t packet_regs;
  logic [63:0] record_beats[$];
  longint status_valid_cycle;
  int unsigned status_bound;

  bit debug;

  // Expected records for the netlist trace, in output order, kept only when
  // the testbench asks
  bit keep_expected = 1'b0;
  logic [63:0] expected_beats[$];
  int expected_count[$];
  int expected_frame_beats[$];
  bit expected_predicted[$];
  longint expected_ready[$];
  int unsigned expected_bound[$];

  initial begin
    debug = $test$plusargs("sb_debug");
    model = new();
    model.debug = debug;
    model.predecode = Cfg.predecode;
    model.erasure = Cfg.erasure;
    model.cluster_cap = int'(Cfg.cluster_cap);
    model.frontier_cap = int'(Cfg.frontier_depth);
    model.fusion_depth = int'(Cfg.fusion_depth);
    model.bfs_depth = int'(Cfg.bfs_depth);
    model.pair_cap = int'(Cfg.pair_cap);
    unpacker = new();
    foreach (lost_count[i]) lost_count[i] = 0;
    cycle = 0;
    reset_seen = 1'b1;
    seq_expected = 0;
    in_packet = 1'b0;
    status_valid_cycle = -1;
    worst_work = '{default: 0};
    regs = reset_regs();
    lat_bound_reg = LatencyBoundReset;
  end

  function automatic void error(string msg);
    $display("SB ERROR @%0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic int pending();
    return model.pending();
  endfunction

  // Everything in flight is dropped, the sink rule handles a cut record
  function automatic void flush();
    if (record_beats.size() != 0) begin
      truncated++;
      $display("SB note @%0d: record of %0d beat(s) cut short by reset", cycle,
               record_beats.size());
    end
    record_beats.delete();
    status_valid_cycle = -1;
    in_packet = 1'b0;
    model.reset();
    regs = reset_regs();
    lat_bound_reg = LatencyBoundReset;
    seq_expected = 0;
  endfunction

  // APB write: expected PSLVERR and the register update
  function automatic void apb_write();
    logic [11:0] addr = {paddr[11:2], 2'b00};
    bit bad = (pstrb != 4'hf);
    sess_cfg_t next = regs;
    int unsigned bound = lat_bound_reg;
    case (addr)
      12'h004: next.edge_list_en = pwdata[0];
      12'h008: begin
        next.distance = pwdata[4:0];
        if (!pwdata[0] || pwdata[4:0] < 5'd3 || pwdata[4:0] > 5'd17) bad = 1'b1;
      end
      12'h00C: next.basis = pwdata[0];
      12'h010: begin
        next.commit_len = pwdata[5:0];
        if (pwdata[5:0] < 6'd1 || pwdata[5:0] > 6'd32) bad = 1'b1;
      end
      12'h014: begin
        next.buffer_len = pwdata[5:0];
        if (pwdata[5:0] < 6'd1 || pwdata[5:0] > 6'd32) bad = 1'b1;
      end
      12'h018: begin
        next.weight_space = pwdata[1:0];
        next.weight_time  = pwdata[9:8];
        if (pwdata[1:0] < 2'd2 || pwdata[9:8] < 2'd2) bad = 1'b1;
      end
      12'h01C: begin
        bound = int'(pwdata[15:0]);
        if (pwdata[15:0] == 16'd0) bad = 1'b1;
      end
      12'h020, 12'h024: ;
      default: bad = 1'b1;
    endcase
    if (pslverr != bad)
      error($sformatf(
            "APB write %h <= %h strobe %h: pslverr %0d, expected %0d",
            addr,
            pwdata,
            pstrb,
            pslverr,
            bad
            ));
    if (!bad) begin
      regs = next;
      lat_bound_reg = bound;
    end
  endfunction

  // Ingress beat: decode the nibble stream and hand whole packets to the model
  function automatic void ingress_beat();
    if (!in_packet) begin
      packet_kind = s_axis_tuser;
      packet_regs = regs;
      unpacker.start(model.packet_words(packet_kind, packet_regs));
      in_packet = 1'b1;
    end
    if (unpacker.beat(s_axis_tdata, s_axis_tlast)) begin
      if (debug)
        $display(
            "SB packet @%0d kind %b words %0d/%0d short %0d long %0d",
            cycle,
            packet_kind,
            unpacker.words.size(),
            unpacker.expected,
            unpacker.too_short,
            unpacker.too_long
        );
      model.packet(packet_kind, unpacker.words, unpacker.too_short || unpacker.too_long,
                   packet_regs, cycle);
      in_packet = 1'b0;
      sessions  = model.sessions_opened;
    end
  endfunction

  // Whole record: sink rule, latency, late bit and the model comparison
  function automatic void record_done();
    check_t ck;
    int length = int'(record_beats[$][63:48]);
    bit basis;
    longint ready = -1;
    int latency = -1;
    bit late_expected = 1'b0;
    bit late_known = 1'b0;
    string where;

    if (length >= 2 && record_beats.size() > length) begin
      error($sformatf(
            "record of %0d beats with length %0d and no reset between", record_beats.size(), length
            ));
      while (record_beats.size() > length) void'(record_beats.pop_front());
    end
    basis = record_beats[0][61];

    // Latency against the head window of the basis. The late bit tells
    // whether the bound had passed when the status beat was first offered.
    if (model.queue[basis].size() != 0) begin
      longint offered = (status_valid_cycle < 0) ? cycle : status_valid_cycle;
      ready = model.queue[basis][0].ready_cycle;
      latency = int'(cycle - ready);
      late_known = 1'b1;
      late_expected = int'(offered - ready) > int'(status_bound);
      if (late_expected != (latency > int'(status_bound))) late_open++;
    end

    ck = model.check_record(record_beats, seq_expected, late_expected, late_known);
    where = $sformatf("record seq %0d basis %0d index %0d", seq_expected & 32'hffff, ck.basis,
                      ck.index);
    foreach (ck.errors[i]) error({where, ": ", ck.errors[i]});
    if (keep_expected) begin
      foreach (ck.expected[i]) expected_beats.push_back(ck.expected[i]);
      expected_count.push_back(ck.expected.size());
      expected_frame_beats.push_back(ck.frame_beats);
      expected_predicted.push_back(ck.known && ck.predicted);
      expected_ready.push_back(ck.ready_cycle);
      expected_bound.push_back(status_bound);
    end
    if (ck.errors.size() != 0 || debug) $display("SB window %s: %s", where, ck.window);
    seq_expected++;

    if (record_beats[$][0]) lost_count[record_beats[$][7:4]]++;
    if (record_beats[$][11]) late_bit_count++;
    if (ck.timing_lost) timing_lost++;
    if (!ck.known) return;
    records_checked++;
    if (!record_beats[$][0]) begin
      frames_checked++;
      edges_checked += ck.work.edges;
    end
    ck.work.latency = latency;
    if (latency > int'(lat_bound)) late_count++;
    if (latency > worst_latency) begin
      worst_latency = latency;
      worst_work = ck.work;
    end
    work_log.push_back(ck.work);
  endfunction

  always @(negedge rst_n) reset_seen = 1'b1;

  always @(posedge clk) begin
    cycle++;
    model.allow_erasure_loss = allow_erasure_loss;
    if (!rst_n || reset_seen) begin
      flush();
      reset_seen = !rst_n;
    end else begin
      // Ingress first: a session start latches the registers of the previous cycle
      if (s_axis_tvalid && s_axis_tready) ingress_beat();
      if (psel && penable && pready && pwrite) apb_write();

      if (m_axis_tvalid && m_axis_tlast && status_valid_cycle < 0) begin
        status_valid_cycle = cycle;
        status_bound = lat_bound_reg;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        record_beats.push_back(m_axis_tdata);
        if (m_axis_tlast) begin
          record_done();
          record_beats.delete();
          status_valid_cycle = -1;
        end
      end
    end
  end

  task automatic summary();
    $display("scoreboard: %0d records checked, %0d sessions, %0d windows pending", records_checked,
             sessions, pending());
    $display("scoreboard: %0d window records with %0d model edges compared", frames_checked,
             edges_checked);
    $display("scoreboard: lost by reason 1..6: %0d %0d %0d %0d %0d %0d, accepted as timing %0d",
             lost_count[1], lost_count[2], lost_count[3], lost_count[4], lost_count[5],
             lost_count[6], timing_lost);
    $display("scoreboard: worst latency %0d cycles, %0d over the bound of %0d, %0d late bits",
             worst_latency, late_count, lat_bound, late_bit_count);
    $display("scoreboard: %0d records cut by reset, %0d malformed packets seen", truncated,
             model.malformed_packets);
    $display("scoreboard: %0d records held by the sink across the bound with the late bit clear",
             late_open);
    $display("SB errors=%0d", errors);
  endtask

  // The stream ports are watched for protocol elsewhere, prdata and irq are
  // not compared here
  logic unused_ok;
  assign unused_ok = ^{prdata, irq};

endmodule
