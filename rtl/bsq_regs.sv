// APB4 register block: session registers, sticky faults, latency registers
// and counters. Accesses are decoded combinationally in the access phase, so
// every access completes in its first access cycle once the synchronized reset
// is released, and PREADY is low before that. A write that fails its checks
// gets PSLVERR and changes nothing.
module bsq_regs #(
    parameter bsq_pkg::cfg_t Cfg = bsq_pkg::CfgDefault,
    parameter type sess_t = bsq_pkg::sess_cfg_t,
    parameter type event_t = bsq_pkg::event_t,
    parameter type retire_t = bsq_pkg::retire_t
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           psel_i,
    input  logic           penable_i,
    input  logic           pwrite_i,
    input  logic    [11:0] paddr_i,
    input  logic    [31:0] pwdata_i,
    input  logic    [ 3:0] pstrb_i,
    input  logic    [ 2:0] pprot_i,
    output logic    [31:0] prdata_o,
    output logic           pready_o,
    output logic           pslverr_o,
    output sess_t          reg_cfg_o,
    output logic    [15:0] latency_bound_o,
    input  event_t         event_i,
    input  logic           retire_valid_i,
    input  retire_t        retire_i,
    input  logic           session_open_i,
    input  logic           engine_busy_i,
    output logic           irq_o
);

  localparam logic [31:0] IdValue = 32'h4253_5101;
  localparam int unsigned FaultW = 7;

  // Byte addresses
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrDistance = 12'h008;
  localparam logic [11:0] AddrBasis = 12'h00C;
  localparam logic [11:0] AddrCommit = 12'h010;
  localparam logic [11:0] AddrBuffer = 12'h014;
  localparam logic [11:0] AddrWeight = 12'h018;
  localparam logic [11:0] AddrLatBound = 12'h01C;
  localparam logic [11:0] AddrFault = 12'h020;
  localparam logic [11:0] AddrIrqEn = 12'h024;
  localparam logic [11:0] AddrStatus = 12'h028;
  localparam logic [11:0] AddrLatMax = 12'h02C;
  localparam logic [11:0] AddrLatLast = 12'h030;
  localparam logic [11:0] AddrLateCount = 12'h034;
  localparam logic [11:0] AddrStatsBase = 12'h040;
  localparam logic [11:0] AddrStatsLast = 12'h05C;

  // Saturating counters, LATE_COUNT first, then the statistics in address order
  typedef enum int unsigned {
    CntLate = 0,
    CntWindows = 1,
    CntLost = 2,
    CntDefects = 3,
    CntPairs = 4,
    CntGrowthSteps = 5,
    CntBusy = 6,
    CntStalls = 7,
    CntCycles = 8
  } counter_e;
  localparam int unsigned NumCounters = 9;

  // Counters whose event reaches the block a cycle after it happens: the
  // retire state of the record source follows the accepted status beat, and
  // the growth engine and the ingress send their events from flops
  localparam logic [NumCounters-1:0] EventLate = NumCounters'(
      (1 << CntLate) | (1 << CntWindows) | (1 << CntLost) | (1 << CntGrowthSteps) |
      (1 << CntStalls));

  // Reset values
  localparam logic [bsq_pkg::DistW-1:0] DistanceReset = bsq_pkg::DistW'(bsq_pkg::DistMax);
  localparam logic [bsq_pkg::WinLenW-1:0] CommitReset = bsq_pkg::WinLenW'(17);
  localparam logic [bsq_pkg::WinLenW-1:0] BufferReset = bsq_pkg::WinLenW'(17);
  localparam logic WeightLowReset = 1'b0;
  localparam logic [15:0] LatBoundReset = 16'(bsq_pkg::LatencyBoundReset);

  // Legal ranges
  localparam logic [bsq_pkg::DistW-1:0] DistanceMin = bsq_pkg::DistW'(3);
  localparam logic [bsq_pkg::DistW-1:0] DistanceMax = bsq_pkg::DistW'(bsq_pkg::DistMax);
  localparam logic [bsq_pkg::WinLenW-1:0] CommitMax = bsq_pkg::WinLenW'(bsq_pkg::CommitMax);
  localparam logic [bsq_pkg::WinLenW-1:0] BufferMax = bsq_pkg::WinLenW'(bsq_pkg::BufferMax);

  // Register state
  logic                              edge_list_q;
  logic [  bsq_pkg::DistW-1:0]       distance_q;
  logic                              basis_q;
  logic [bsq_pkg::WinLenW-1:0]       commit_q;
  logic [bsq_pkg::WinLenW-1:0]       buffer_q;
  // A weight is 2 or 3, so only its low bit is kept
  logic                              weight_space_q;
  logic                              weight_time_q;
  logic [                15:0]       lat_bound_q;
  logic [          FaultW-1:0]       fault_q;
  logic [          FaultW-1:0]       fault_d;
  logic [          FaultW-1:0]       irq_en_q;
  logic [          FaultW-1:0]       irq_en_d;
  logic                              irq_q;
  logic [                15:0]       lat_max_q;
  logic [                15:0]       lat_last_q;
  logic [     NumCounters-1:0]       count_event;
  logic [     NumCounters-1:0]       count_step;
  logic [     NumCounters-1:0][31:0] count_raw;
  logic [     NumCounters-1:0]       count_full;
  logic [     NumCounters-1:0]       count_select;
  logic [                31:0]       count_read;

  // Access decode
  logic                              apb_access;
  logic [                11:0]       word_addr;
  logic                              stats_addr;
  logic                              addr_hit;
  logic                              addr_writable;
  logic                              value_legal;
  logic                              write_ok;
  logic                              access_error;
  logic [                31:0]       read_data;
  logic                              clear;
  logic                              clear_q;

  assign apb_access = psel_i && penable_i;
  assign word_addr  = {paddr_i[11:2], 2'b00};
  assign stats_addr = Cfg.stats && word_addr >= AddrStatsBase && word_addr <= AddrStatsLast;

  always_comb begin
    addr_hit      = 1'b1;
    addr_writable = 1'b0;
    value_legal   = 1'b1;
    read_data     = '0;
    unique case (word_addr)
      AddrId: read_data = IdValue;
      AddrCtrl: begin
        addr_writable = 1'b1;
        read_data[0]  = edge_list_q;
      end
      AddrDistance: begin
        addr_writable = 1'b1;
        value_legal = pwdata_i[0] && pwdata_i[4:0] >= DistanceMin && pwdata_i[4:0] <= DistanceMax;
        read_data[bsq_pkg::DistW-1:0] = distance_q;
      end
      AddrBasis: begin
        addr_writable = 1'b1;
        read_data[0]  = basis_q;
      end
      AddrCommit: begin
        addr_writable = 1'b1;
        value_legal = pwdata_i[5:0] != '0 && pwdata_i[5:0] <= CommitMax;
        read_data[bsq_pkg::WinLenW-1:0] = commit_q;
      end
      AddrBuffer: begin
        addr_writable = 1'b1;
        value_legal = pwdata_i[5:0] != '0 && pwdata_i[5:0] <= BufferMax;
        read_data[bsq_pkg::WinLenW-1:0] = buffer_q;
      end
      AddrWeight: begin
        addr_writable = 1'b1;
        value_legal = pwdata_i[1] && pwdata_i[9];
        read_data[1:0] = {1'b1, weight_space_q};
        read_data[9:8] = {1'b1, weight_time_q};
      end
      AddrLatBound: begin
        addr_writable = 1'b1;
        value_legal = pwdata_i[15:0] != '0;
        read_data[15:0] = lat_bound_q;
      end
      AddrFault: begin
        addr_writable = 1'b1;
        read_data[FaultW-1:0] = fault_q;
      end
      AddrIrqEn: begin
        addr_writable = 1'b1;
        read_data[FaultW-1:0] = irq_en_q;
      end
      AddrStatus: read_data[1:0] = {engine_busy_i, session_open_i};
      AddrLatMax: read_data[15:0] = lat_max_q;
      AddrLatLast: read_data[15:0] = lat_last_q;
      AddrLateCount: read_data = count_read;
      default: begin
        if (stats_addr) read_data = count_read;
        else addr_hit = 1'b0;
      end
    endcase
  end

  assign write_ok = apb_access && pwrite_i && addr_writable && value_legal && pstrb_i == 4'hF;
  assign access_error = !addr_hit || (pwrite_i && !(addr_writable && value_legal &&
      pstrb_i == 4'hF));
  assign clear = write_ok && word_addr == AddrCtrl && pwdata_i[1];

  // APB response
  assign pready_o = rst_ni;
  assign pslverr_o = rst_ni && apb_access && access_error;
  assign prdata_o = (rst_ni && apb_access && !pwrite_i && addr_hit) ? read_data : '0;

  // Session and control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_list_q    <= 1'b1;
      distance_q     <= DistanceReset;
      basis_q        <= 1'b0;
      commit_q       <= CommitReset;
      buffer_q       <= BufferReset;
      weight_space_q <= WeightLowReset;
      weight_time_q  <= WeightLowReset;
      lat_bound_q    <= LatBoundReset;
    end else if (write_ok) begin
      unique case (word_addr)
        AddrCtrl: edge_list_q <= pwdata_i[0];
        AddrDistance: distance_q <= pwdata_i[bsq_pkg::DistW-1:0];
        AddrBasis: basis_q <= pwdata_i[0];
        AddrCommit: commit_q <= pwdata_i[bsq_pkg::WinLenW-1:0];
        AddrBuffer: buffer_q <= pwdata_i[bsq_pkg::WinLenW-1:0];
        AddrWeight: begin
          weight_space_q <= pwdata_i[0];
          weight_time_q  <= pwdata_i[8];
        end
        AddrLatBound: lat_bound_q <= pwdata_i[15:0];
        default: ;
      endcase
    end
  end

  assign reg_cfg_o = '{
          distance: distance_q,
          basis: basis_q,
          commit_len: commit_q,
          buffer_len: buffer_q,
          weight_space: {1'b1, weight_space_q},
          weight_time: {1'b1, weight_time_q},
          edge_list_en: edge_list_q
      };
  assign latency_bound_o = lat_bound_q;

  // Faults and interrupt
  // A fault event in the same cycle as a W1C write of its bit wins, so the
  // clear mask is applied before the events are ORed in.
  logic [FaultW-1:0] fault_events;
  logic [FaultW-1:0] fault_clear;

  assign fault_events = {
    event_i.fault_late,
    event_i.fault_ring_guard,
    event_i.fault_erasure,
    event_i.fault_frontier,
    event_i.fault_clusters,
    event_i.fault_refused,
    event_i.fault_malformed
  };
  assign fault_clear = (write_ok && word_addr == AddrFault) ? pwdata_i[FaultW-1:0] : '0;
  assign fault_d = (fault_q & ~fault_clear) | fault_events;
  assign irq_en_d = (write_ok && word_addr == AddrIrqEn) ? pwdata_i[FaultW-1:0] : irq_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q  <= '0;
      irq_en_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      fault_q  <= fault_d;
      irq_en_q <= irq_en_d;
      irq_q    <= |(fault_d & irq_en_d);
    end
  end

  // Reset gates the interrupt directly, as for the stream ports
  assign irq_o = irq_q && rst_ni;

  // A CLEAR also drops the late events that arrive in the next cycle, because
  // they happened in the cycle of the write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clear_q <= 1'b0;
    else clear_q <= clear;
  end

  // Latency registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_max_q  <= '0;
      lat_last_q <= '0;
    end else if (clear) begin
      lat_max_q  <= '0;
      lat_last_q <= '0;
    end else if (retire_valid_i && !clear_q) begin
      lat_last_q <= retire_i.latency;
      if (retire_i.latency > lat_max_q) lat_max_q <= retire_i.latency;
    end
  end

  // Counters
  assign count_event[CntLate] = retire_valid_i && retire_i.late;
  assign count_event[CntWindows] = event_i.window_done;
  assign count_event[CntLost] = event_i.window_lost;
  assign count_event[CntDefects] = event_i.defect;
  assign count_event[CntPairs] = event_i.pair;
  assign count_event[CntGrowthSteps] = event_i.growth_step;
  assign count_event[CntBusy] = event_i.engine_busy;
  assign count_event[CntStalls] = event_i.ingress_stall;
  assign count_event[CntCycles] = 1'b1;
  assign count_step = count_event & ~(EventLate &{NumCounters{clear_q}});

  // Each counter steps through a ripple chain of toggle enables and wraps.
  // The carry out of its top bit sets a sticky full flag, which reads as all
  // ones, so the counter still saturates without a 32-bit all-ones test.
  for (genvar k = 0; k < NumCounters; k++) begin : g_counter
    if (k == CntLate || Cfg.stats) begin : g_on
      logic [31:0] value_q;
      logic [31:0] toggle;
      logic        wrap;
      logic        full_q;

      always_comb begin
        logic carry;
        carry = count_step[k];
        for (int i = 0; i < 32; i++) begin
          toggle[i] = carry;
          carry = carry && value_q[i];
        end
        wrap = carry;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          value_q <= '0;
          full_q  <= 1'b0;
        end else if (clear) begin
          value_q <= '0;
          full_q  <= 1'b0;
        end else begin
          value_q <= value_q ^ toggle;
          full_q  <= full_q || wrap;
        end
      end

      assign count_raw[k]  = value_q;
      assign count_full[k] = full_q;
    end else begin : g_off
      logic unused_event;
      assign unused_event  = count_step[k];
      assign count_raw[k]  = '0;
      assign count_full[k] = 1'b0;
    end
  end

  // Counter read. The full flag of the selected counter is ORed in once,
  // after the select, rather than into every counter.
  always_comb begin
    count_select = '0;
    count_select[CntLate] = word_addr == AddrLateCount;
    for (int k = CntWindows; k < NumCounters; k++) begin
      count_select[k] = stats_addr && word_addr[4:2] == 3'(k - CntWindows);
    end
    count_read = '0;
    for (int k = 0; k < NumCounters; k++) count_read |= {32{count_select[k]}} & count_raw[k];
    count_read |= {32{|(count_select & count_full)}};
  end

  // Ignored inputs
  logic unused;
  assign unused = ^{pprot_i, paddr_i[1:0], pwdata_i[31:16], retire_i.basis, retire_i.index, retire_i.engine,
      retire_i.lost};

  // Assertions
`ifndef SYNTHESIS
  logic write_error;
  logic [FaultW-1:0] fault_kept;
  logic [FaultW-1:0] fault_dropped;

  assign write_error = pslverr_o && pwrite_i;
  assign fault_kept = fault_q & ~fault_clear | fault_events;
  assign fault_dropped = fault_clear & ~fault_events;

  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  property p_setup_then_access;
    psel_i && !penable_i |=> psel_i && penable_i && $stable(paddr_i) && $stable(pwrite_i) &&
                             (!pwrite_i || $stable(pwdata_i) && $stable(pstrb_i));
  endproperty

  property p_access_ends;
    psel_i && penable_i |=> !penable_i;
  endproperty

  property p_write_error_keeps;
    write_error |=> $stable(reg_cfg_o) && $stable(lat_bound_q) && $stable(irq_en_q) &&
                    fault_q == $past(fault_q | fault_events);
  endproperty

  property p_fault_update;
    1'b1 |=> ($past(fault_kept) & ~fault_q) == '0 && ($past(fault_dropped) & fault_q) == '0;
  endproperty

  a_penable_with_psel: assert property (penable_i |-> psel_i);
  a_setup_then_access: assert property (p_setup_then_access);
  a_access_ends:       assert property (p_access_ends);
  a_error_with_ready:  assert property (disable iff (1'b0) pslverr_o |-> psel_i && penable_i && pready_o);
  a_read_error_data:   assert property (disable iff (1'b0) pslverr_o && !pwrite_i |-> prdata_o == '0);
  a_write_error_keeps: assert property (p_write_error_keeps);
  a_fault_update:      assert property (p_fault_update);
  a_ready_after_reset: assert property (pready_o);
  a_idle_in_reset:     assert property (disable iff (1'b0) !rst_ni |-> !pready_o && !pslverr_o);
  a_irq_low_in_reset:  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |-> !irq_o);
  a_irq_level:         assert property (irq_o == |(fault_q & irq_en_q));
  a_distance_legal:    assert property (distance_q[0] && distance_q >= DistanceMin);
  a_distance_max:      assert property (distance_q <= DistanceMax);
  a_commit_legal:      assert property (commit_q != '0 && commit_q <= CommitMax);
  a_buffer_legal:      assert property (buffer_q != '0 && buffer_q <= BufferMax);
  a_weight_refused:    assert property (apb_access && pwrite_i && word_addr == AddrWeight &&
                                        !(pwdata_i[1] && pwdata_i[9]) |-> pslverr_o);
  a_bound_legal:       assert property (lat_bound_q != '0);

  // Counters against a plain saturating adder, with the late events of the
  // cycle after a CLEAR dropped
  for (genvar k = 0; k < NumCounters; k++) begin : g_count_check
    if (k == CntLate || Cfg.stats) begin : g_on
      a_count_step :
      assert property (disable iff (!rst_ni) !clear |=> (count_raw[k] | {32{count_full[k]}}) ==
          ($past(count_raw[k] | {32{count_full[k]}}) == '1 ? '1 :
          $past(count_raw[k] | {32{count_full[k]}}) +
          32'($past(count_event[k]) && !(EventLate[k] && $past(clear, 2)))));
      if (EventLate[k]) begin : g_late
        a_count_late_drop :
        assert property (disable iff (!rst_ni)
            clear ##1 !clear |=> count_raw[k] == '0 && !count_full[k]);
      end
      a_count_clear :
      assert property (disable iff (!rst_ni) clear |=> count_raw[k] == '0 && !count_full[k]);
    end
  end
  // verilog_format: on
`endif

endmodule
