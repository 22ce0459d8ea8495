// Frontier list of the growth engine: a circular list in the frontier RAM.
// The RAM takes whole words of four entries, so the word being filled is kept
// in a register and written through on every push. A pop reads the head word,
// or takes it from that register or from the write of the read cycle when
// head and tail share a word. A push may meet a pop in any cycle.
module bsq_growth_frontier
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned Depth = int'(Cfg.frontier_depth),
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned FrAddrW = IndexW - 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    // Push at the tail, dropped when the list is full
    input  logic               push_i,
    input  vtx_t               push_entry_i,
    output logic               full_o,
    // Pop at the head: request now, entry in the next cycle
    input  logic               pop_i,
    output logic               pop_valid_o,
    output vtx_t               pop_entry_o,
    output logic [   IndexW:0] count_o,
    // Frontier RAM
    output logic               fr_rd_en_o,
    output logic [FrAddrW-1:0] fr_rd_addr_o,
    input  logic [       63:0] fr_rd_data_i,
    output logic               fr_wr_en_o,
    output logic [FrAddrW-1:0] fr_wr_addr_o,
    output logic [       63:0] fr_wr_data_o
);

  localparam int unsigned EntryW = FrontierEntryW;

  logic [ IndexW-1:0] head_q;
  logic [ IndexW-1:0] tail_q;
  logic [   IndexW:0] count_q;
  logic [       63:0] tail_word_q;
  logic [       63:0] head_word_q;
  logic               pop_pending_q;
  logic               tail_stale_q;
  logic [       63:0] tail_base;
  logic [       63:0] tail_word_new;
  logic [       63:0] head_word;
  logic               push_ok;
  logic [ IndexW-1:0] tail_next;
  logic [ IndexW-1:0] head_next;
  logic               last_wr_q;
  logic [FrAddrW-1:0] last_addr_q;
  logic [       63:0] last_data_q;

  assign full_o  = count_q == (IndexW + 1)'(Depth);
  assign push_ok = push_i && !full_o;
  assign count_o = count_q;

  always_comb begin
    tail_base = tail_stale_q ? (pop_pending_q ? head_word : head_word_q) : tail_word_q;
    tail_word_new = tail_base;
    tail_word_new[tail_q[1:0]*EntryW+:EntryW] = EntryW'(push_entry_i);
    tail_next = tail_q + 1'b1;
    head_next = pop_pending_q ? head_q + 1'b1 : head_q;
  end

  // The word being filled holds every live entry of its own index
  always_comb begin
    if (head_q[IndexW-1:2] == tail_q[IndexW-1:2] && !tail_stale_q) begin
      head_word = tail_word_q;
    end else if (last_wr_q && last_addr_q == head_q[IndexW-1:2]) begin
      head_word = last_data_q;
    end else begin
      head_word = fr_rd_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_wr_q <= 1'b0;
    end else begin
      last_wr_q <= push_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    last_addr_q <= tail_q[IndexW-1:2];
    last_data_q <= tail_word_new;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      pop_pending_q <= 1'b0;
    end else if (clear_i) begin
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      pop_pending_q <= 1'b0;
    end else begin
      pop_pending_q <= pop_i;
      head_q <= head_next;
      if (push_ok) tail_q <= tail_next;
      count_q <= count_q + (IndexW + 1)'(push_ok) - (IndexW + 1)'(pop_pending_q);
    end
  end

  // A new tail word holds live entries only when the list has wrapped onto
  // the head word. Its first push then starts from the word the head read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_word_q  <= '0;
      head_word_q  <= '0;
      tail_stale_q <= 1'b0;
    end else if (clear_i) begin
      tail_word_q  <= '0;
      head_word_q  <= '0;
      tail_stale_q <= 1'b0;
    end else begin
      if (pop_pending_q) head_word_q <= head_word;
      if (push_ok) begin
        tail_word_q  <= tail_next[1:0] != 2'd0 ? tail_word_new : '0;
        tail_stale_q <= tail_next[1:0] == 2'd0 && tail_next[IndexW-1:2] == head_next[IndexW-1:2];
      end
    end
  end

  assign fr_rd_en_o   = pop_i;
  assign fr_rd_addr_o = head_next[IndexW-1:2];
  assign fr_wr_en_o   = push_ok;
  assign fr_wr_addr_o = tail_q[IndexW-1:2];
  assign fr_wr_data_o = tail_word_new;
  assign pop_valid_o  = pop_pending_q;
  assign pop_entry_o  = vtx_t'(head_word[head_q[1:0]*EntryW+:EntryW]);

  // Assertions
`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_i |-> count_q != (IndexW + 1)'(pop_pending_q));
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= (IndexW + 1)'(Depth));
  a_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      IndexW'(tail_q - head_q) == IndexW'(count_q));
`endif

endmodule
