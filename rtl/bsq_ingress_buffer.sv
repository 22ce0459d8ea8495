// Ingress elastic buffer: ten stream beats plus the values of the packet in flight.
// The sequencer passes on one word a cycle and a word costs 8 to 68 bits, so
// a round at one beat a cycle runs furthest ahead of it when its short codes
// come first. Ten beats hold the worst such round with the room flag counting
// same-cycle pops. The two oldest beats are the decompressor's window.
module bsq_ingress_buffer
  import bsq_pkg::*;
#(
    parameter type sess_t = bsq_pkg::sess_cfg_t,
    parameter int unsigned Depth = 10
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
    input  logic               packet_start_i,
    output logic  [ TimeW-1:0] packet_arrival_o,
    input  logic               packet_pop_i
);

  localparam int unsigned BankDepth = Depth / 2;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned BeatW = 64;

  typedef logic [BeatW-1:0] beat_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;

  function automatic bank_addr_t bank_next(bank_addr_t addr);
    return (32'(addr) == BankDepth - 1) ? '0 : addr + 1'b1;
  endfunction

  // Beats sit in an even and an odd bank, so each head is one small
  // multiplexer. Pointers are a bank address and a bank bit, so a depth that
  // is not a power of two wraps without arithmetic on the whole pointer.
  beat_t                   bank           [2][BankDepth];
  bank_addr_t              write_addr_q;
  logic                    write_odd_q;
  bank_addr_t              read_addr_q;
  logic                    read_odd_q;
  bank_addr_t              even_addr_q;
  logic       [CountW-1:0] beat_count_q;
  logic                    room_q;
  logic                    push;

  // Packet values. The kind bits and session values are held from the first
  // beat until the sequencer starts the packet, and the arrival time from the
  // TLAST beat until the end of the packet is decoded. A beat that could
  // overwrite either waits, which only happens when rounds come faster than
  // one a period.
  logic       [TuserW-1:0] user_q;
  sess_t                   cfg_q;
  logic       [ TimeW-1:0] arrival_q;
  logic                    start_held_q;
  logic                    arrival_held_q;
  logic                    in_packet_q;
  bank_addr_t              last_addr_q;
  logic                    last_odd_q;

  assign push = s_tvalid_i && s_tready_o;
  // Reset gates the ready directly, so it is low as soon as reset is asserted
  // and does not wait for a clock edge to clear the room flag.
  assign s_tready_o = room_q && init_done_i && rst_ni;
  assign stall_o = s_tvalid_i && !room_q && init_done_i;

  always_ff @(posedge clk_i) begin
    if (push) bank[write_odd_q][write_addr_q] <= s_tdata_i;
  end

  // The first beat latches the kind bits and session values, and the TLAST
  // beat stamps the arrival time.
  always_ff @(posedge clk_i) begin
    if (push && !in_packet_q) begin
      user_q <= s_tuser_i;
      cfg_q  <= reg_cfg_i;
    end
    if (push && s_tlast_i) begin
      arrival_q   <= now_i;
      last_addr_q <= write_addr_q;
      last_odd_q  <= write_odd_q;
    end
  end

  // Room is registered, so TREADY comes straight from a flop. It counts the
  // pops of the same cycle, because a beat freed late is a beat of depth lost
  // in the worst round.
  logic       [CountW-1:0] beats_next;
  bank_addr_t              read_addr_next;
  logic                    read_odd_next;
  logic                    in_packet_next;
  logic                    start_held_next;
  logic                    arrival_held_next;

  assign beats_next = beat_count_q + CountW'(push);
  assign read_addr_next = (pop_i[1] || (pop_i[0] && read_odd_q)) ? bank_next(
      read_addr_q
  ) : read_addr_q;
  assign read_odd_next = read_odd_q ^ pop_i[0];
  assign in_packet_next = push ? !s_tlast_i : in_packet_q;
  assign start_held_next = (push && !in_packet_q) || (start_held_q && !packet_start_i);
  assign arrival_held_next = (push && s_tlast_i) || (arrival_held_q && !packet_pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      write_odd_q <= 1'b0;
      read_addr_q <= '0;
      read_odd_q <= 1'b0;
      even_addr_q <= '0;
      beat_count_q <= '0;
      start_held_q <= 1'b0;
      arrival_held_q <= 1'b0;
      in_packet_q <= 1'b0;
      room_q <= 1'b0;
    end else begin
      beat_count_q <= beats_next - CountW'(pop_i);
      if (push) begin
        write_odd_q <= !write_odd_q;
        if (write_odd_q) write_addr_q <= bank_next(write_addr_q);
      end
      in_packet_q <= in_packet_next;
      start_held_q <= start_held_next;
      arrival_held_q <= arrival_held_next;
      read_addr_q <= read_addr_next;
      read_odd_q <= read_odd_next;
      even_addr_q <= read_odd_next ? bank_next(read_addr_next) : read_addr_next;
      room_q <= beats_next - CountW'(pop_i) < CountW'(Depth) && !arrival_held_next &&
          (in_packet_next || !start_held_next);
    end
  end

  // Heads. The even bank's address is kept in its own register, so the
  // head multiplexers start from flops and not from the pointer increment.
  beat_t even_beat;
  beat_t odd_beat;

  assign even_beat = bank[0][even_addr_q];
  assign odd_beat = bank[1][read_addr_q];
  assign head_one_o = beat_count_q != '0;
  assign head_two_o = beat_count_q > CountW'(1);
  assign head0_data_o = read_odd_q ? odd_beat : even_beat;
  assign head1_data_o = read_odd_q ? even_beat : odd_beat;

  // TLAST beats. A packet's TLAST beat holds the arrival register until the
  // packet's end is decoded, and no beat is taken meanwhile, so the buffer
  // never holds two of them and one position replaces a TLAST bit a beat.
  assign head0_last_o = arrival_held_q && last_odd_q == read_odd_q && last_addr_q == read_addr_q;
  assign head1_last_o = arrival_held_q && last_odd_q != read_odd_q && last_addr_q == even_addr_q;
  assign packet_user_o = user_q;
  assign packet_cfg_o = cfg_q;
  assign packet_arrival_o = arrival_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 4 && Depth % 2 == 0);
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(beat_count_q) <= Depth);
  a_start_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push && !in_packet_q) || !start_held_q);
  a_arrival_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push && s_tlast_i) || !arrival_held_q);
  a_start_pop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !packet_start_i || start_held_q);
  a_pop_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i != 2'd3 &&
      32'(pop_i) <= 32'(beat_count_q));
  a_packet_pop_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !packet_pop_i || arrival_held_q);
  a_no_ready_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_i || !s_tready_o);
  a_even_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) even_addr_q == (read_odd_q ? bank_next(
      read_addr_q
  ) : read_addr_q));
  a_pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(write_addr_q) * 2 + 32'(write_odd_q) - 32'(read_addr_q) * 2 - 32'(read_odd_q) +
       Depth) % Depth == 32'(beat_count_q) % Depth);
`endif

endmodule
