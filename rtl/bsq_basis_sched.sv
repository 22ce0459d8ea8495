// Engine grant between the X and Z window queues, earliest ready time first
module bsq_basis_sched
  import bsq_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [1:0]            cand_valid_i,
    input  logic [1:0][TimeW-1:0] cand_time_i,
    input  logic                  engine_idle_i,
    output logic                  grant_valid_o,
    output logic                  grant_basis_o
);

  logic [TimeW-1:0] time_diff;
  logic             z_earlier;
  logic             pick_z;
  logic             grant_q;
  logic             basis_q;

  // Ready times are taken from a free-running counter, so they are ordered by
  // the sign of their difference to stay right across the wrap.
  assign time_diff = cand_time_i[1] - cand_time_i[0];
  assign z_earlier = time_diff[TimeW-1];

  always_comb begin
    unique case (cand_valid_i)
      2'b10:   pick_z = 1'b1;
      2'b11:   pick_z = z_earlier;
      default: pick_z = 1'b0;
    endcase
  end

  // Grant register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      basis_q <= 1'b0;
    end else begin
      grant_q <= engine_idle_i && |cand_valid_i && !grant_q;
      basis_q <= pick_z;
    end
  end

  assign grant_valid_o = grant_q;
  assign grant_basis_o = basis_q;

`ifndef SYNTHESIS
  // Decision history for the starvation check
  logic             decide;
  logic             last_seen;
  logic             last_pick;
  logic             last_other_valid;
  logic [TimeW-1:0] last_other_time;
  logic [TimeW-1:0] wait_diff;
  logic             same_waiter;
  logic [      1:0] cand_valid_prev;

  assign decide = engine_idle_i && |cand_valid_i && !grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cand_valid_prev <= '0;
    else cand_valid_prev <= cand_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen        <= 1'b0;
      last_pick        <= 1'b0;
      last_other_valid <= 1'b0;
      last_other_time  <= '0;
    end else if (decide) begin
      last_seen        <= 1'b1;
      last_pick        <= pick_z;
      last_other_valid <= cand_valid_i[!pick_z];
      last_other_time  <= cand_time_i[!pick_z];
    end
  end

  // A window that waited through one grant of the other basis may only be
  // passed again by a window that was ready before it.
  assign same_waiter = last_seen && last_other_valid && pick_z == last_pick &&
      cand_valid_i[!pick_z] && cand_time_i[!pick_z] == last_other_time;
  assign wait_diff = cand_time_i[pick_z] - last_other_time;

  a_grant_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_q |=> !grant_q);
  a_grant_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_q |-> $past(
      engine_idle_i
  ) && $past(
      |cand_valid_i
  ));
  a_grant_basis_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_q |-> cand_valid_prev[basis_q]);
  a_no_starvation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide && same_waiter |-> wait_diff[TimeW-1] || wait_diff == '0 && !pick_z);
`endif

endmodule
