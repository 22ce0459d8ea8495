// Packed list of the growth engine on one or two 64-bit 1R1W banks, several
// entries a word written by lane mask. A push group goes out in one cycle as
// the tail word and the word after it, and what does not fit waits in a short
// buffer. The reader streams one entry a cycle up to a limit (the tail in
// live mode) and can be rewound to the oldest entry not yet evaluated.
module bsq_growth_list #(
    parameter int unsigned EntryW = 21,
    parameter int unsigned Banks = 2,
    parameter int unsigned BankDepth = 64,
    parameter int unsigned MaxPush = 7,
    parameter int unsigned BufCap = 2,
    parameter int unsigned CountW = 11,
    // The client gives each push input its place in the group and the count
    parameter bit PosGiven = 1'b0,
    // The pushes of one group share the top TagW bits of their entries
    parameter bit SharedTag = 1'b0,
    parameter int unsigned TagW = 8,
    localparam int unsigned PerWord = 64 / EntryW,
    localparam int unsigned Words = Banks * BankDepth,
    localparam int unsigned WordW = $clog2(Words),
    localparam int unsigned AddrW = $clog2(BankDepth),
    localparam int unsigned LaneW = $clog2(PerWord)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    // Push group
    input  logic [MaxPush-1:0]             push_valid_i,
    input  logic [MaxPush-1:0][EntryW-1:0] push_entry_i,
    input  logic [MaxPush-1:0][       2:0] push_pos_i,
    input  logic [        3:0]             push_count_i,
    input  logic [   TagW-1:0]             push_tag_i,
    output logic                           push_idle_o,
    output logic                           push_room_o,
    // Reader
    input  logic                           run_i,
    input  logic                           live_i,
    input  logic                           start_i,
    input  logic                           eval_i,
    input  logic                           rewind_i,
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output logic [ EntryW-1:0]             out_entry_o,
    output logic                           drained_o,
    output logic [ CountW-1:0]             step_count_o,
    // RAM banks
    output logic [  Banks-1:0]             ram_rd_en_o,
    output logic [  Banks-1:0][ AddrW-1:0] ram_rd_addr_o,
    input  logic [  Banks-1:0][      63:0] ram_rd_data_i,
    output logic [  Banks-1:0]             ram_wr_en_o,
    output logic [  Banks-1:0][ AddrW-1:0] ram_wr_addr_o,
    output logic [  Banks-1:0][      63:0] ram_wr_data_o,
    output logic [  Banks-1:0][      63:0] ram_wr_mask_o
);

  localparam int unsigned Slots = Banks * PerWord;
  localparam int unsigned SeqLen = BufCap + MaxPush;
  localparam int unsigned SeqW = $clog2(SeqLen + 1);

  // Word numbers carry a lap bit. Without it a full list looks empty, and a
  // tail that has come round to the oldest entry's word gives a negative count.
  localparam int unsigned NumW = WordW + 1;

  typedef struct packed {
    logic [NumW-1:0]  word;
    logic [LaneW-1:0] lane;
  } pos_t;

  typedef logic [EntryW-1:0] entry_t;

  // The bank picker reads only the low bit of a word number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrW-1:0] addr_of(logic [NumW-1:0] word);
    return AddrW'(word >> $clog2(Banks));
  endfunction

  function automatic int unsigned bank_of(logic [NumW-1:0] word);
    return (Banks == 1) ? 0 : int'(word[0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic pos_t step_up(pos_t p);
    pos_t n;
    n = p;
    if (int'(p.lane) == PerWord - 1) begin
      n.lane = '0;
      n.word = p.word + NumW'(1);
    end else n.lane = p.lane + LaneW'(1);
    return n;
  endfunction

  // Tail and push buffer
  pos_t                                tail_q;
  entry_t      [ BufCap-1:0]           buf_q;
  logic        [   SeqW-1:0]           buf_n_q;

  logic        [MaxPush-1:0][SeqW-1:0] earlier;
  entry_t      [MaxPush-1:0]           packed_in;
  logic        [   SeqW-1:0]           push_n;
  entry_t      [ SeqLen-1:0]           seq;
  logic        [   SeqW-1:0]           seq_n;
  logic        [  Banks-1:0]           word_used;
  int unsigned                         room;

  // Compaction of the valid push inputs
  always_comb begin
    push_n = '0;
    for (int i = 0; i < MaxPush; i++) begin
      earlier[i] = push_n;
      push_n = push_n + SeqW'(push_valid_i[i]);
    end
    if (PosGiven) begin
      for (int i = 0; i < MaxPush; i++) earlier[i] = SeqW'(push_pos_i[i]);
      push_n = SeqW'(push_count_i);
    end
    packed_in = '0;
    for (int k = 0; k < MaxPush; k++) begin
      for (int i = k; i < MaxPush; i++) begin
        if (push_valid_i[i] && int'(earlier[i]) == k) packed_in[k] = push_entry_i[i];
      end
      if (SharedTag) packed_in[k][EntryW-1-:TagW] = push_tag_i;
    end
  end

  // Buffer first, then this cycle's pushes. The buffer is only ever
  // non-empty with the tail at lane 0.
  always_comb begin
    seq = '0;
    for (int i = 0; i < SeqLen; i++) begin
      if (i < int'(buf_n_q)) seq[i] = buf_q[i];
      else if (i - int'(buf_n_q) < MaxPush) seq[i] = packed_in[i-int'(buf_n_q)];
    end
    seq_n = buf_n_q + push_n;
    room  = Slots - int'(tail_q.lane);
  end

  // Word writes
  logic [Banks-1:0][63:0] wr_data;
  logic [Banks-1:0][63:0] wr_mask;
  logic [Banks-1:0][AddrW-1:0] wr_addr;

  always_comb begin
    wr_data   = '0;
    wr_mask   = '0;
    wr_addr   = '0;
    word_used = '0;
    for (int j = 0; j < Banks; j++) begin
      automatic logic [NumW-1:0] word = tail_q.word + NumW'(j);
      automatic int unsigned bank = bank_of(word);
      wr_addr[bank] = addr_of(word);
      for (int lane = 0; lane < PerWord; lane++) begin
        automatic int src = j * PerWord + lane - int'(tail_q.lane);
        if (src >= 0 && src < int'(seq_n)) begin
          wr_data[bank][lane*EntryW+:EntryW] = seq[src];
          wr_mask[bank][lane*EntryW+:EntryW] = '1;
          word_used[bank] = 1'b1;
        end
      end
    end
  end

  // Tail advance
  pos_t tail_next;
  logic [SeqW-1:0] left_n;
  entry_t [BufCap-1:0] left;

  always_comb begin
    automatic int unsigned lane_sum = int'(tail_q.lane) + int'(seq_n);
    tail_next = tail_q;
    left_n = '0;
    left = buf_q;
    if (int'(seq_n) <= room) begin
      tail_next.lane = LaneW'(lane_sum);
      for (int j = Banks; j >= 1; j--) begin
        if (lane_sum >= j * PerWord) begin
          tail_next.word = tail_q.word + NumW'(j);
          tail_next.lane = LaneW'(lane_sum - j * PerWord);
          break;
        end
      end
    end else begin
      tail_next.word = tail_q.word + NumW'(Banks);
      tail_next.lane = '0;
      left_n = seq_n - SeqW'(room);
      for (int k = 0; k < BufCap; k++) begin
        if (k + room < SeqLen) left[k] = seq[k+room];
      end
    end
  end

  // With three entries a word a group of six always fits. With two, the
  // buffer can take two more groups while it holds two or fewer.
  localparam int unsigned RoomLimit = (PerWord >= 3) ? BufCap : 2;

  assign push_idle_o = buf_n_q == '0;
  assign push_room_o = int'(buf_n_q) <= RoomLimit;

  always_comb begin
    ram_wr_en_o   = word_used;
    ram_wr_addr_o = wr_addr;
    ram_wr_data_o = wr_data;
    ram_wr_mask_o = wr_mask;
  end

  // Reader
  pos_t head_q;
  pos_t limit_q;
  pos_t eval_q;
  pos_t limit;
  logic [Banks-1:0] held_valid_q;
  logic [Banks-1:0][AddrW-1:0] held_addr_q;
  logic out_valid_q;
  entry_t out_entry_q;
  logic [CountW-1:0] step_count_q;

  int unsigned head_bank;
  logic [AddrW-1:0] head_addr;
  logic have;
  logic want;
  logic deliver;
  logic [NumW-1:0] next_word;
  int unsigned next_bank;
  logic [Banks-1:0] rd_en;
  logic [Banks-1:0][AddrW-1:0] rd_addr;
  entry_t lane_entry;

  always_comb begin
    limit     = live_i ? tail_q : limit_q;
    head_bank = bank_of(head_q.word);
    head_addr = addr_of(head_q.word);
    have      = held_valid_q[head_bank] && held_addr_q[head_bank] == head_addr;
    want      = run_i && !rewind_i && head_q != limit && (!out_valid_q || out_ready_i);
    deliver   = want && have;
    next_word = head_q.word + NumW'(1);
    next_bank = bank_of(next_word);
    rd_en     = '0;
    rd_addr   = '0;
    if (run_i && head_q != limit && !have) begin
      rd_en[head_bank]   = 1'b1;
      rd_addr[head_bank] = head_addr;
    end else if (deliver && int'(head_q.lane) == PerWord - 1) begin
      rd_en[next_bank]   = 1'b1;
      rd_addr[next_bank] = addr_of(next_word);
    end

    // A read of the word being written returns garbage, so it waits
    for (int b = 0; b < Banks; b++) begin
      if (ram_wr_en_o[b] && ram_wr_addr_o[b] == rd_addr[b]) rd_en[b] = 1'b0;
    end
    lane_entry = ram_rd_data_i[head_bank][int'(head_q.lane)*EntryW+:EntryW];
  end

  assign ram_rd_en_o   = rd_en;
  assign ram_rd_addr_o = rd_addr;
  assign out_valid_o   = out_valid_q;
  assign out_entry_o   = out_entry_q;
  assign drained_o     = head_q == limit && !out_valid_q;
  // Entries from the oldest one not yet taken to the tail
  always_comb begin
    step_count_q = CountW'(NumW'(tail_q.word - eval_q.word)) * CountW'(PerWord) +
        CountW'(tail_q.lane) - CountW'(eval_q.lane);
  end
  assign step_count_o = step_count_q;

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      buf_n_q      <= '0;
      head_q       <= '0;
      limit_q      <= '0;
      eval_q       <= '0;
      held_valid_q <= '0;
      out_valid_q  <= 1'b0;
    end else if (clear_i) begin
      tail_q       <= '0;
      buf_n_q      <= '0;
      head_q       <= '0;
      limit_q      <= '0;
      eval_q       <= '0;
      held_valid_q <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      tail_q  <= tail_next;
      buf_n_q <= left_n;

      for (int b = 0; b < Banks; b++) begin
        if (ram_wr_en_o[b] && ram_wr_addr_o[b] == held_addr_q[b]) held_valid_q[b] <= 1'b0;
        if (rd_en[b]) held_valid_q[b] <= 1'b1;
      end

      if (start_i) limit_q <= tail_q;
      if (eval_i) eval_q <= step_up(eval_q);

      if (rewind_i) begin
        head_q      <= eval_i ? step_up(eval_q) : eval_q;
        out_valid_q <= 1'b0;
      end else begin
        if (deliver) head_q <= step_up(head_q);
        if (deliver) out_valid_q <= 1'b1;
        else if (out_ready_i) out_valid_q <= 1'b0;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    buf_q <= left;
    for (int b = 0; b < Banks; b++) if (rd_en[b]) held_addr_q[b] <= rd_addr[b];
    if (deliver) out_entry_q <= lane_entry;
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (PerWord >= 1 && (Words & (Words - 1)) == 0)
    else $fatal(1, "bsq_growth_list: list words must be a power of two");
  end
  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(left_n) <= BufCap);
  a_buffer_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_n_q != '0 |-> tail_q.lane == '0);
  a_lane_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(tail_q.lane) < PerWord);
`endif

endmodule
