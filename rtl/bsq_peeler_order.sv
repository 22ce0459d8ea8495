// Reverse pass of the peeler. We read the search list of one batch of
// clusters backwards, one entry a cycle, and never touch the plane. The
// children of a vertex sit together in the list, so one accumulator folds the
// parity of a run of siblings and writes it into their parent's entry once. A
// vertex of odd parity sends the edge to its parent.
module bsq_peeler_order
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned EdgeDepth = 4,
    localparam int unsigned IndexW = $clog2(int'(Cfg.bfs_depth)),
    localparam int unsigned CountW = IndexW + 1,
    localparam int unsigned ListAddrW = $clog2(list_bank_depth(Cfg)),
    localparam int unsigned RoomW = $clog2(EdgeDepth + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic                                stop_i,
    input  logic                                hold_i,
    // Batch handed over by the search
    input  logic                                start_i,
    input  logic [   CountW-1:0]                count_i,
    input  logic                                bank_i,
    // Search list
    output logic [ListBanks-1:0]                list_rd_en_o,
    output logic [ListAddrW-1:0]                list_rd_addr_o,
    input  logic [ListBanks-1:0][ListWordW-1:0] list_rd_data_i,
    output logic [ListBanks-1:0]                list_wr_en_o,
    output logic [ListAddrW-1:0]                list_wr_addr_o,
    output logic                                list_wr_parity_o,
    output logic [          1:0]                list_wr_half_o,
    output logic [ListBanks-1:0]                bank_held_o,
    // Edges to the parent
    input  logic [    RoomW-1:0]                used_i,
    output logic [          1:0]                reserve_o,
    output logic                                edge_valid_o,
    output vtx_t                                edge_vtx_o,
    output logic [          2:0]                edge_slot_o,
    output logic                                busy_o
);

  localparam int unsigned EntryW = ListWordW / 2;

  // The search's entry; the cluster field is not used here
  typedef struct packed {
    logic [EntryW-30:0] spare;
    logic               mark;
    logic               parity;
    logic               defect;
    logic [2:0]         dir;
    logic [8:0]         parent;
    vtx_t               vtx;
  } entry_t;

  // Cluster
  logic active_q;
  logic bank_q;
  logic spill_q;
  logic [CountW-1:0] left_q;
  logic [IndexW-1:0] next;

  // Read and fetch
  logic issue;
  logic read_bank;
  logic read_valid_q;
  logic read_bank_q;
  logic [IndexW-1:0] read_index_q;
  entry_t read_entry;

  // Process
  logic proc_valid_q;
  logic [IndexW-1:0] proc_index_q;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t proc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] parent;
  logic root;
  logic close;
  logic fold;
  logic [IndexW-1:0] distance;
  logic parity;
  logic spill_write;

  // Sibling run and parities forwarded to the next three entries
  logic run_valid_q;
  logic run_root_q;
  logic [IndexW-1:0] run_parent_q;
  logic run_parity_q;
  logic [2:0] forward_q;
  logic [2:0] forward_d;

  // Reads stay ahead only as far as the edge queue has room for every entry
  // in flight
  assign next = IndexW'(left_q - 1'b1);
  assign issue = active_q && !stop_i && !hold_i && left_q != '0 &&
      32'(used_i) + 32'(read_valid_q) + 32'(proc_valid_q) < EdgeDepth;
  assign read_bank = bank_q ^ next[IndexW-1];
  assign reserve_o = 2'(read_valid_q) + 2'(proc_valid_q) + 2'(issue);

  always_comb begin
    list_rd_en_o = '0;
    list_rd_en_o[read_bank] = issue;
  end
  assign list_rd_addr_o = ListAddrW'(next[IndexW-2:1]);

  assign read_entry = entry_t'(read_index_q[0] ? list_rd_data_i[read_bank_q][ListWordW-1:EntryW] :
                                                 list_rd_data_i[read_bank_q][EntryW-1:0]);

  // Parity of the processed entry: its defect, its children by the list or
  // by forwarding, and the boundary mark. The children of start vertices
  // form runs whose parity goes nowhere, because a start is not in the list.
  assign parent = proc_q.parent[IndexW-1:0];
  assign root = proc_q.parent == '1;
  assign close = run_valid_q && (run_root_q != root || (!root && run_parent_q != parent));
  assign fold = close && !run_root_q && run_parent_q == proc_index_q;
  assign distance = proc_index_q - run_parent_q;
  assign parity = proc_q.defect ^ proc_q.parity ^ proc_q.mark ^ forward_q[0] ^
      (fold && run_parity_q);

  // A closed run whose parent is read within the next three entries is
  // forwarded, because its read may already be out or would meet the write
  always_comb begin
    forward_d   = {1'b0, forward_q[2:1]};
    spill_write = 1'b0;
    if (close && !fold && !run_root_q) begin
      if (distance <= IndexW'(3)) forward_d[distance-1] = forward_d[distance-1] ^ run_parity_q;
      else spill_write = 1'b1;
    end
  end

  always_comb begin
    list_wr_en_o = '0;
    list_wr_en_o[bank_q^run_parent_q[IndexW-1]] = proc_valid_q && spill_write;
  end
  assign list_wr_addr_o = ListAddrW'(run_parent_q[IndexW-2:1]);
  assign list_wr_parity_o = run_parity_q;
  assign list_wr_half_o = {run_parent_q[0], !run_parent_q[0]};

  assign edge_valid_o = proc_valid_q && parity;
  assign edge_vtx_o = proc_q.vtx;
  assign edge_slot_o = proc_q.dir;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      read_valid_q <= 1'b0;
      proc_valid_q <= 1'b0;
      run_valid_q <= 1'b0;
      forward_q <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      read_valid_q <= 1'b0;
      proc_valid_q <= 1'b0;
      run_valid_q <= 1'b0;
      forward_q <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      run_valid_q <= 1'b0;
      forward_q <= '0;
    end else begin
      read_valid_q <= issue;
      proc_valid_q <= read_valid_q;
      if (proc_valid_q) begin
        forward_q   <= forward_d;
        run_valid_q <= 1'b1;
      end
      if (active_q && (left_q == '0 || stop_i) && !read_valid_q && !proc_valid_q) active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bank_q  <= bank_i;
      spill_q <= count_i > CountW'(int'(Cfg.bfs_depth) / 2);
      left_q  <= count_i;
    end else if (issue) begin
      left_q <= left_q - 1'b1;
    end
    if (proc_valid_q) begin
      if (!run_valid_q || close) begin
        run_root_q   <= root;
        run_parent_q <= parent;
        run_parity_q <= parity;
      end else begin
        run_parity_q <= run_parity_q ^ parity;
      end
    end
  end

  // The read and process stages load every cycle, and only their valid bits
  // say whether they hold an entry
  always_ff @(posedge clk_i) begin
    read_bank_q  <= read_bank;
    read_index_q <= next;
    proc_q       <= read_entry;
    proc_index_q <= read_index_q;
  end

  always_comb begin
    bank_held_o = '0;
    if (active_q) begin
      if (spill_q) bank_held_o = '1;
      else bank_held_o[bank_q] = 1'b1;
    end
  end

  assign busy_o = active_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
  a_start_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> count_i != '0);
  a_parent_before :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      proc_valid_q && !root |-> parent < proc_index_q);
  a_runs_descend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      proc_valid_q && run_valid_q && !root && !run_root_q |-> parent <= run_parent_q);
  a_edge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_valid_o |-> 32'(used_i) < EdgeDepth);
  a_no_write_read_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (list_wr_en_o & list_rd_en_o) != '0 |-> list_wr_addr_o != list_rd_addr_o);
`endif

endmodule
