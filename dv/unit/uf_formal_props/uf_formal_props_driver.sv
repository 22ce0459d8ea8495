// Random requests to the cluster table, within the rules the formal harness assumes
module uf_formal_props_driver
  import bsq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        run_i,
    input  logic          [LabelWMax:0] label_count_i,
    input  logic                        quiet_i,
    output logic                        clear_o,
    output logic                        alloc_valid_o,
    output uf_alloc_req_t               alloc_o,
    output logic          [        1:0] find_valid_o,
    output uf_find_req_t  [        1:0] find_o,
    output logic                        merge_valid_o,
    output uf_merge_req_t               merge_o,
    output logic                        update_valid_o,
    output uf_update_t                  update_o,
    output logic                        peel_find_valid_o,
    output uf_find_req_t                peel_find_o,
    output int unsigned                 clears_o
);

  int unsigned busy_pct;
  int unsigned since_clear;

  function automatic label_t pick(int unsigned count);
    return label_t'($urandom % count);
  endfunction

  function automatic uf_find_req_t pick_find(int unsigned count);
    return '{label: pick(count), tag: 4'($urandom)};
  endfunction

  function automatic uf_attr_t random_attr();
    uf_attr_t attr;
    attr.size     = ClusterSizeW'(1 + ($urandom % 2));
    attr.parity   = 1'($urandom);
    attr.boundary = ($urandom % 6) == 0;
    attr.commit   = 1'($urandom);
    return attr;
  endfunction

  // Requests change on the falling edge, so the table samples them stable
  always @(negedge clk_i or negedge rst_ni) begin
    automatic int unsigned count = int'(label_count_i);
    clear_o           <= 1'b0;
    alloc_valid_o     <= 1'b0;
    find_valid_o      <= '0;
    merge_valid_o     <= 1'b0;
    update_valid_o    <= 1'b0;
    peel_find_valid_o <= 1'b0;
    if (!rst_ni) begin
      clears_o    <= 0;
      busy_pct    <= 70;
      since_clear <= 0;
    end else if (run_i) begin
      since_clear <= since_clear + 1;
      // A long window stops and drains, so that sizes stay within the
      // harness's limit
      if (quiet_i && count > 0 && (($urandom % 40) == 0 || since_clear > 300)) begin
        clear_o     <= 1'b1;
        clears_o    <= clears_o + 1;
        busy_pct    <= 30 + $urandom % 71;
        since_clear <= 0;
      end else if (since_clear > 300 && since_clear % 16 == 0 && count > 0) begin
        // A find fences a trailing update, as the growth engine does
        find_valid_o <= 2'b01;
        find_o[0]    <= pick_find(count);
      end else if (since_clear <= 300 && ($urandom % 100) < busy_pct) begin
        // One kind of request a cycle, or an update beside a lane-0 find
        automatic int unsigned roll = $urandom % 100;
        alloc_o <= '{attr: random_attr()};
        merge_o <= '{label_a: pick(count), label_b: pick(count)};
        update_o <= '{
            label: pick(count),
            add_size: 1'($urandom),
            flip_parity: 1'($urandom),
            set_boundary: ($urandom % 8) == 0,
            set_commit: ($urandom % 4) == 0
        };
        find_o[0] <= pick_find(count);
        find_o[1] <= pick_find(count);
        peel_find_o <= pick_find(count);
        if (count == 0 || ($urandom % (2 + 3 * count)) == 0) begin
          alloc_valid_o <= 1'b1;
        end else if (roll < 30) begin
          merge_valid_o <= 1'b1;
        end else if (roll < 45) begin
          update_valid_o <= 1'b1;
        end else if (roll < 60) begin
          find_valid_o   <= 2'b01;
          update_valid_o <= 1'b1;
        end else if (roll < 85) begin
          find_valid_o <= roll < 70 ? 2'b11 : (roll < 78 ? 2'b01 : 2'b10);
        end else begin
          peel_find_valid_o <= 1'b1;
        end
      end
    end
  end

endmodule
