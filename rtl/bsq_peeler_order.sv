// Visit-order list of the peeler in the frontier RAM. Appends fill a tail
// word in flops that goes to the RAM when full. The search head and the
// reverse pass each read entries from the tail word, the last written word or
// a word they fetched themselves, two cycles after asking for it.
module bsq_peeler_order
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned ListW = $clog2(int'(Cfg.frontier_depth)) + 1,
    localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4,
    localparam int unsigned FrAddrW = $clog2(FrDepth)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic [        2:0] append_count_i,
    input  logic               append_commit_i,
    input  vtx_t [        3:0] append_vtx_i,
    output logic [  ListW-1:0] tail_o,
    input  logic               head_want_i,
    input  logic [  ListW-1:0] head_index_i,
    output logic               head_hit_o,
    output vtx_t               head_vtx_o,
    input  logic               reverse_want_i,
    input  logic [  ListW-1:0] reverse_index_i,
    output logic               reverse_hit_o,
    output vtx_t               reverse_vtx_o,
    output logic               fr_rd_en_o,
    output logic [FrAddrW-1:0] fr_rd_addr_o,
    input  logic [       63:0] fr_rd_data_i,
    output logic               fr_wr_en_o,
    output logic [FrAddrW-1:0] fr_wr_addr_o,
    output logic [       63:0] fr_wr_data_o
);

  localparam int unsigned TagW = ListW - 2;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [3:0][FrontierEntryW-1:0] word_t;

  typedef struct packed {
    tag_t  tag;
    word_t data;
  } held_word_t;

  // Tail word and the word written last
  logic [ListW-1:0] tail_q;
  word_t tail_word_q;
  held_word_t last_q;
  logic last_valid_q;
  word_t [1:0] merged;
  logic flush;

  // Words fetched for the head and the reverse pass
  held_word_t head_q;
  held_word_t reverse_q;
  logic head_valid_q;
  logic reverse_valid_q;
  logic fetch_head;
  logic fetch_reverse;
  logic fetched_head_q;
  logic fetched_reverse_q;
  tag_t fetch_tag_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tag_t tag_of(logic [ListW-1:0] index);
    return index[ListW-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic vtx_t entry_of(word_t word, logic [1:0] lane);
    return vtx_t'(word[lane][$bits(vtx_t)-1:0]);
  endfunction

  // Append
  always_comb begin
    merged = '0;
    merged[0] = tail_word_q;
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < append_count_i) begin
        merged[(32'(tail_q[1:0])+k)/4][(32'(tail_q[1:0])+k)%4] = FrontierEntryW'(append_vtx_i[k]);
      end
    end
  end

  // The entries go into the tail word whether or not the step commits, since
  // they land beyond the tail. Only the tail and the flush wait for the commit.
  assign flush = append_commit_i && 32'(tail_q[1:0]) + 32'(append_count_i) >= 4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      last_valid_q <= 1'b0;
    end else if (clear_i) begin
      tail_q <= '0;
      last_valid_q <= 1'b0;
    end else begin
      if (append_commit_i) tail_q <= tail_q + ListW'(append_count_i);
      if (flush) last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_count_i != '0) tail_word_q <= flush ? merged[1] : merged[0];
    if (flush) begin
      last_q.tag  <= tag_of(tail_q);
      last_q.data <= merged[0];
    end
  end

  // The RAM write goes out of flops a cycle after the flush. Until it lands
  // the word is still the last written one, so every lookup of it hits last_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_wr_en_o <= 1'b0;
    end else begin
      fr_wr_en_o <= flush && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush) begin
      fr_wr_addr_o <= FrAddrW'(tail_q[ListW-2:2]);
      fr_wr_data_o <= merged[0];
    end
  end

  assign tail_o = tail_q;

  // Lookups
  always_comb begin
    tag_t tag;
    tag = tag_of(head_index_i);
    head_hit_o = 1'b1;
    head_vtx_o = entry_of(tail_word_q, head_index_i[1:0]);
    if (tag == tag_of(tail_q)) begin
      head_vtx_o = entry_of(tail_word_q, head_index_i[1:0]);
    end else if (last_valid_q && tag == last_q.tag) begin
      head_vtx_o = entry_of(last_q.data, head_index_i[1:0]);
    end else if (head_valid_q && tag == head_q.tag) begin
      head_vtx_o = entry_of(head_q.data, head_index_i[1:0]);
    end else begin
      head_hit_o = 1'b0;
    end

    tag = tag_of(reverse_index_i);
    reverse_hit_o = 1'b1;
    reverse_vtx_o = entry_of(tail_word_q, reverse_index_i[1:0]);
    if (tag == tag_of(tail_q)) begin
      reverse_vtx_o = entry_of(tail_word_q, reverse_index_i[1:0]);
    end else if (last_valid_q && tag == last_q.tag) begin
      reverse_vtx_o = entry_of(last_q.data, reverse_index_i[1:0]);
    end else if (reverse_valid_q && tag == reverse_q.tag) begin
      reverse_vtx_o = entry_of(reverse_q.data, reverse_index_i[1:0]);
    end else begin
      reverse_hit_o = 1'b0;
    end
  end

  // Fetch, the head first. A fetch in flight blocks the next one, so a word
  // is never asked for twice.
  assign fetch_head = head_want_i && !head_hit_o && !fetched_head_q && !fetched_reverse_q;
  assign fetch_reverse = reverse_want_i && !reverse_hit_o && !fetch_head && !fetched_head_q &&
      !fetched_reverse_q;

  assign fr_rd_en_o = fetch_head || fetch_reverse;
  assign fr_rd_addr_o = FrAddrW'(fetch_head ? head_index_i[ListW-2:2] : reverse_index_i[ListW-2:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_head_q <= 1'b0;
      fetched_reverse_q <= 1'b0;
      head_valid_q <= 1'b0;
      reverse_valid_q <= 1'b0;
    end else if (clear_i) begin
      fetched_head_q <= 1'b0;
      fetched_reverse_q <= 1'b0;
      head_valid_q <= 1'b0;
      reverse_valid_q <= 1'b0;
    end else begin
      fetched_head_q <= fetch_head;
      fetched_reverse_q <= fetch_reverse;
      if (fetched_head_q) head_valid_q <= 1'b1;
      else if (flush && head_q.tag == tag_of(tail_q)) head_valid_q <= 1'b0;
      if (fetched_reverse_q) reverse_valid_q <= 1'b1;
      else if (flush && reverse_q.tag == tag_of(tail_q)) reverse_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_tag_q <= fetch_head ? tag_of(head_index_i) : tag_of(reverse_index_i);
    if (fetched_head_q) begin
      head_q.tag  <= fetch_tag_q;
      head_q.data <= fr_rd_data_i;
    end
    if (fetched_reverse_q) begin
      reverse_q.tag  <= fetch_tag_q;
      reverse_q.data <= fr_rd_data_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_read_of_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fr_rd_en_o && fr_wr_en_o |-> fr_rd_addr_o != fr_wr_addr_o);
  a_append_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_count_i <= 3'd4);
`endif

endmodule
