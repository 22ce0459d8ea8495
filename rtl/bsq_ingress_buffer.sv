// Ingress elastic buffer: stream beats plus one entry of packet values per packet
module bsq_ingress_buffer
  import bsq_pkg::*;
#(
    parameter type sess_t = bsq_pkg::sess_cfg_t,
    parameter int unsigned Depth = 32,
    parameter int unsigned PacketDepth = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               init_done_i,
    input  logic  [ TimeW-1:0] now_i,
    input  sess_t              reg_cfg_i,
    // Stream sink
    input  logic               s_tvalid_i,
    output logic               s_tready_o,
    input  logic  [      63:0] s_tdata_i,
    input  logic               s_tlast_i,
    input  logic  [TuserW-1:0] s_tuser_i,
    output logic               stall_o,
    // Two oldest beats
    output logic               head_one_o,
    output logic               head_two_o,
    output logic  [      63:0] head0_data_o,
    output logic               head0_last_o,
    output logic  [      63:0] head1_data_o,
    output logic               head1_last_o,
    input  logic  [       1:0] pop_i,
    // Oldest packet
    output logic  [TuserW-1:0] packet_user_o,
    output sess_t              packet_cfg_o,
    output logic  [ TimeW-1:0] packet_arrival_o,
    input  logic               packet_pop_i
);

  localparam int unsigned BankDepth = Depth / 2;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned BankAddrW = AddrW - 1;
  localparam int unsigned PacketAddrW = $clog2(PacketDepth);

  // Beats sit in an even and an odd bank, so the two oldest beats are read
  // through one 16-way multiplexer each.
  logic  [         63:0] bank_data      [          2] [BankDepth];
  logic                  bank_last      [          2] [BankDepth];
  logic  [      AddrW:0] write_ptr_q;
  logic  [      AddrW:0] read_ptr_q;
  logic  [      AddrW:0] beat_count;
  logic                  room_q;
  logic                  push;

  // Packet values
  logic  [   TuserW-1:0] packet_user    [PacketDepth];
  sess_t                 packet_cfg     [PacketDepth];
  logic  [    TimeW-1:0] packet_arrival [PacketDepth];
  logic  [PacketAddrW:0] packet_write_q;
  logic  [PacketAddrW:0] packet_read_q;
  logic  [PacketAddrW:0] packet_count;
  logic                  in_packet_q;

  assign push = s_tvalid_i && s_tready_o;
  assign s_tready_o = room_q && init_done_i;
  assign stall_o = s_tvalid_i && !room_q && init_done_i;
  assign beat_count = write_ptr_q - read_ptr_q;

  // The pop count arrives late from the decompressor, so both sums are ready
  logic [AddrW:0] read_plus_one;
  logic [AddrW:0] read_plus_two;

  assign read_plus_one = read_ptr_q + 1'b1;
  assign read_plus_two = read_ptr_q + (AddrW + 1)'(2);
  assign packet_count  = packet_write_q - packet_read_q;

  always_ff @(posedge clk_i) begin
    if (push) begin
      bank_data[write_ptr_q[0]][write_ptr_q[AddrW-1:1]] <= s_tdata_i;
      bank_last[write_ptr_q[0]][write_ptr_q[AddrW-1:1]] <= s_tlast_i;
    end
  end

  // A packet entry is taken by the first beat, which brings the kind bits and
  // latches the session values, and completed by the last beat, which stamps
  // the arrival time.
  always_ff @(posedge clk_i) begin
    if (push && !in_packet_q) begin
      packet_user[packet_write_q[PacketAddrW-1:0]] <= s_tuser_i;
      packet_cfg[packet_write_q[PacketAddrW-1:0]]  <= reg_cfg_i;
    end
    if (push && s_tlast_i) packet_arrival[packet_write_q[PacketAddrW-1:0]] <= now_i;
  end

  // Room is registered and ignores pops of the same cycle, so ready can drop
  // one cycle early when the buffer is nearly full.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      packet_write_q <= '0;
      packet_read_q <= '0;
      in_packet_q <= 1'b0;
      room_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        in_packet_q <= !s_tlast_i;
        if (s_tlast_i) packet_write_q <= packet_write_q + 1'b1;
      end
      read_ptr_q <= pop_i[1] ? read_plus_two : pop_i[0] ? read_plus_one : read_ptr_q;
      if (packet_pop_i) packet_read_q <= packet_read_q + 1'b1;
      room_q <= (32'(beat_count) + 32'(push) < Depth) &&
          ((push ? !s_tlast_i : in_packet_q) ||
           (32'(packet_count) + 32'(push && s_tlast_i) < PacketDepth));
    end
  end

  // Heads
  logic [BankAddrW-1:0] even_addr;
  logic [BankAddrW-1:0] odd_addr;
  logic                 odd_first;

  assign odd_first = read_ptr_q[0];
  assign odd_addr = read_ptr_q[AddrW-1:1];
  assign even_addr = read_ptr_q[AddrW-1:1] + BankAddrW'(odd_first);
  assign head_one_o = beat_count != '0;
  assign head_two_o = beat_count > 1;
  assign head0_data_o = odd_first ? bank_data[1][odd_addr] : bank_data[0][even_addr];
  assign head0_last_o = odd_first ? bank_last[1][odd_addr] : bank_last[0][even_addr];
  assign head1_data_o = odd_first ? bank_data[0][even_addr] : bank_data[1][odd_addr];
  assign head1_last_o = odd_first ? bank_last[0][even_addr] : bank_last[1][odd_addr];
  assign packet_user_o = packet_user[packet_read_q[PacketAddrW-1:0]];
  assign packet_cfg_o = packet_cfg[packet_read_q[PacketAddrW-1:0]];
  assign packet_arrival_o = packet_arrival[packet_read_q[PacketAddrW-1:0]];

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(beat_count) <= Depth);
  a_no_packet_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(packet_count) <= PacketDepth);
  a_pop_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pop_i) <= 32'(beat_count));
  a_packet_pop_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !packet_pop_i || packet_count != '0);
  a_no_ready_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_i || !s_tready_o);
`endif

endmodule
