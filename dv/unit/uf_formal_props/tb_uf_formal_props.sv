// Formal properties of the cluster table, run in simulation on random requests
module tb_uf_formal_props;
  import bsq_pkg::*;

  localparam int unsigned Labels = 10;
  localparam int unsigned Cycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;

  always #5 clk = !clk;

  logic                        clear;
  logic                        alloc_valid;
  uf_alloc_req_t               alloc_req;
  logic          [        1:0] find_valid;
  uf_find_req_t  [        1:0] find_req;
  logic                        merge_valid;
  uf_merge_req_t               merge_req;
  logic                        update_valid;
  uf_update_t                  update_req;
  logic                        peel_valid;
  uf_find_req_t                peel_req;
  logic          [LabelWMax:0] label_count;
  logic                        quiet;
  int unsigned                 clears;

  uf_formal_props_driver u_driver (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .run_i            (run),
      .label_count_i    (label_count),
      .quiet_i          (quiet),
      .clear_o          (clear),
      .alloc_valid_o    (alloc_valid),
      .alloc_o          (alloc_req),
      .find_valid_o     (find_valid),
      .find_o           (find_req),
      .merge_valid_o    (merge_valid),
      .merge_o          (merge_req),
      .update_valid_o   (update_valid),
      .update_o         (update_req),
      .peel_find_valid_o(peel_valid),
      .peel_find_o      (peel_req),
      .clears_o         (clears)
  );

  bsq_uf_table_props #(
      .Labels(Labels)
  ) u_props (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .alloc_valid_i    (alloc_valid),
      .alloc_i          (alloc_req),
      .find_valid_i     (find_valid),
      .find_i           (find_req),
      .merge_valid_i    (merge_valid),
      .merge_i          (merge_req),
      .update_valid_i   (update_valid),
      .update_i         (update_req),
      .peel_find_valid_i(peel_valid),
      .peel_find_i      (peel_req),
      .label_count_o    (label_count),
      .quiet_o          (quiet)
  );

  // Activity counts, so a run that never reaches the interesting cases fails
  int unsigned joins;
  int unsigned hop_finds;
  int unsigned peel_answers;
  int unsigned full_allocs;
  int unsigned quiet_checks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      joins        <= 0;
      hop_finds    <= 0;
      peel_answers <= 0;
      full_allocs  <= 0;
      quiet_checks <= 0;
    end else begin
      if (u_props.merge_rsp_valid && u_props.merge_rsp.joined) joins <= joins + 1;
      if (u_props.find_rsp_valid[0] && u_props.find_rsp[0].root != u_props.find_rsp[0].label)
        hop_finds <= hop_finds + 1;
      if (u_props.peel_rsp_valid) peel_answers <= peel_answers + 1;
      if (u_props.alloc_rsp_valid && u_props.alloc_rsp.full) full_allocs <= full_allocs + 1;
      if (quiet && label_count > 2) quiet_checks <= quiet_checks + 1;
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    run = 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("cycles %0d windows %0d joins %0d hop finds %0d peel answers %0d full allocs %0d",
             Cycles, clears, joins, hop_finds, peel_answers, full_allocs);
    if (clears < 100 || joins < 1000 || hop_finds < 1000 || peel_answers < 1000 ||
        full_allocs < 10 || quiet_checks < 1000) begin
      $fatal(1, "TEST FAILED: stimulus did not reach every case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
