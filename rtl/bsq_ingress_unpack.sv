// Nibble-count decompressor of the ingress.
// The two oldest beats of the elastic buffer are the window. Each cycle the
// code at the nibble pointer is decoded into one 64-bit word and the pointer
// moves past it, popping the beats it has left behind. The word count comes
// with the start command. The end of a packet is reported once its TLAST beat
// has been consumed, on the last word when the lengths agree and as a separate
// item without a word when the packet is short or long.
module bsq_ingress_unpack
  import bsq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // Buffer heads
    input  logic        head_one_i,
    input  logic        head_two_i,
    input  logic [63:0] head0_data_i,
    input  logic        head0_last_i,
    input  logic [63:0] head1_data_i,
    input  logic        head1_last_i,
    output logic [ 1:0] pop_o,
    // Packet start
    output logic        first_valid_o,
    input  logic        cmd_valid_i,
    input  logic        cmd_skip_i,
    input  logic [ 3:0] cmd_words_i,
    // Words and packet end
    output logic        item_valid_o,
    input  logic        item_ready_i,
    output logic        item_has_word_o,
    output logic [63:0] item_word_o,
    output logic        item_end_o
);

  typedef enum logic [1:0] {
    DecIdle,
    DecParse,
    DecSkip
  } dec_state_e;

  dec_state_e        state_q;
  logic       [ 1:0] win_count;
  logic       [63:0] win_data  [2];
  logic              win_last  [2];
  logic       [ 3:0] ptr_q;
  logic       [ 3:0] left_q;

  assign win_count   = head_two_i ? 2'd2 : {1'b0, head_one_i};
  assign win_data[0] = head0_data_i;
  assign win_data[1] = head1_data_i;
  assign win_last[0] = head0_last_i;
  assign win_last[1] = head1_last_i;

  // Code at the pointer
  logic [  3:0] count_nibble;
  logic [  3:0] next_ptr;
  logic [127:0] window;
  logic [  4:0] word_shift;
  logic [ 63:0] word_field;
  logic [ 63:0] word_keep;
  logic         is_last;
  logic         need_second;
  logic         reach_end;
  logic         fill_second;
  logic         code_ready;
  logic         short_packet;
  logic         long_packet;

  // The code at nibble i ends after nibble i + 16 - c. Whether it runs into
  // the second beat (c <= i) or reaches the end of the first (c <= i + 1) is
  // worked out for every i from the window alone, so the pointer only selects.
  logic [ 15:0] spans;
  logic [ 15:0] reaches;

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      spans[i]   = win_data[0][63-4*i-:4] <= 4'(i);
      reaches[i] = 5'(win_data[0][63-4*i-:4]) <= 5'(i + 1);
    end
  end

  assign window = {win_data[0], win_data[1]};
  assign count_nibble = 4'(win_data[0] >> {~ptr_q, 2'b00});
  assign next_ptr = ptr_q + 4'd1 - count_nibble;

  // The word is the 16 - c nibbles after the count. One shift by 15 - i + c
  // nibbles brings them to the bottom, and the c nibbles above them, which
  // belong to the count and the code before it, are cleared. The shift takes
  // its largest step first, so each stage keeps only the nibbles that the
  // smaller steps after it can still reach (the shift is at most 30).
  logic [123:0] shift_16;
  logic [ 91:0] shift_8;
  logic [ 75:0] shift_4;
  logic [ 67:0] shift_2;

  assign word_shift = {1'b0, ~ptr_q} + {1'b0, count_nibble};
  assign shift_16 = word_shift[4] ? 124'(window[127:64]) : window[123:0];
  assign shift_8 = word_shift[3] ? shift_16[123:32] : shift_16[91:0];
  assign shift_4 = word_shift[2] ? shift_8[91:16] : shift_8[75:0];
  assign shift_2 = word_shift[1] ? shift_4[75:8] : shift_4[67:0];
  assign word_field = word_shift[0] ? shift_2[67:4] : shift_2[63:0];
  assign word_keep = {64{1'b1}} >> {count_nibble, 2'b00};
  assign is_last = left_q == 4'd1;
  assign need_second = spans[ptr_q];
  assign reach_end = reaches[ptr_q];
  assign fill_second = ptr_q == 4'd15 && count_nibble == 4'd0;

  // A code that runs past a TLAST beat is decided without waiting for the
  // beat after it, which belongs to the next packet.
  assign code_ready = win_count != '0 && (!need_second || win_count == 2'd2 || win_last[0]);
  assign short_packet = is_last ? (win_last[0] && need_second) :
      (win_last[0] && reach_end) || (fill_second && win_last[1]);
  assign long_packet = need_second ? !win_last[1] : !win_last[0];

  // Item and beats consumed
  logic       [1:0] consume;
  logic             fire;
  dec_state_e       state_d;
  logic       [3:0] ptr_d;
  logic       [3:0] left_d;

  always_comb begin
    item_valid_o = 1'b0;
    item_has_word_o = 1'b0;
    item_word_o = word_field & word_keep;
    item_end_o = 1'b0;
    first_valid_o = 1'b0;
    consume = 2'd0;
    state_d = state_q;
    ptr_d = ptr_q;
    left_d = left_q;
    fire = 1'b0;

    unique case (state_q)
      DecIdle: begin
        first_valid_o = win_count != '0;
        if (cmd_valid_i) begin
          state_d = cmd_skip_i ? DecSkip : DecParse;
          left_d  = cmd_words_i;
        end
      end

      DecParse: begin
        item_valid_o = code_ready;
        fire = code_ready && item_ready_i;
        if (short_packet) begin
          item_end_o = 1'b1;
          if (fire) begin
            consume = win_last[0] ? 2'd1 : 2'd2;
            ptr_d   = '0;
            state_d = DecIdle;
          end
        end else if (is_last) begin
          item_has_word_o = 1'b1;
          item_end_o = !long_packet;
          if (fire) begin
            consume = need_second ? 2'd2 : 2'd1;
            ptr_d   = '0;
            state_d = long_packet ? DecSkip : DecIdle;
          end
        end else begin
          item_has_word_o = 1'b1;
          if (fire) begin
            consume = fill_second ? 2'd2 : {1'b0, reach_end};
            ptr_d   = next_ptr;
            left_d  = left_q - 1'b1;
          end
        end
      end

      DecSkip: begin
        item_valid_o = win_count != '0 && win_last[0];
        item_end_o   = 1'b1;
        if (win_count != '0 && (!win_last[0] || item_ready_i)) consume = 2'd1;
        if (item_valid_o && item_ready_i) state_d = DecIdle;
      end

      default: state_d = DecIdle;
    endcase
  end

  assign pop_o = consume;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DecIdle;
      ptr_q   <= '0;
      left_q  <= '0;
    end else begin
      state_q <= state_d;
      ptr_q   <= ptr_d;
      left_q  <= left_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_shift <= 5'd30);
  a_consume_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume <= win_count);
  a_start_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != DecIdle || ptr_q == '0);
  a_cmd_in_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cmd_valid_i || first_valid_o);
  a_words_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != DecParse || left_q != '0);
  a_item_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_o && !item_ready_i |=> item_valid_o);
`endif

endmodule
