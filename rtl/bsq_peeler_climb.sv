// Path walk of a cluster searched in the plane. From the parent of a
// pending vertex we climb the tree one vertex at a time, reading the parent
// code each vertex got at its expansion, and flip the vertex's defect bit,
// which holds the edge to its parent, until the start vertex is reached.
// One walk runs at a time and one read is in flight.
module bsq_peeler_climb
  import bsq_pkg::*;
#(
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    parameter type wr_req_t = vp_wr_t,
    parameter logic [VpTagW-1:0] Tag = 4'h4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  stop_i,
    input  logic                  basis_i,
    // Walk start: the parent of a pending vertex
    input  logic                  start_i,
    input  vtx_t                  start_vtx_i,
    // Plane
    input  logic                  port_free_i,
    output logic                  nbr_valid_o,
    output vtx_t                  nbr_vtx_o,
    output logic     [VpTagW-1:0] nbr_tag_o,
    input  logic                  nbr_valid_i,
    // Only the center of an answer is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  nbr_rsp_t              nbr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  wr_valid_o,
    output wr_req_t               wr_o,
    output logic                  busy_o,
    output logic                  quiet_o
);

  localparam logic [2:0] CodeStart = 3'd7;

  // Vertex through slot s
  logic busy_q;
  logic want_q;
  logic wait_q;
  vtx_t vtx_q;
  logic answer;
  logic [2:0] code;
  logic at_start;

  assign answer = nbr_valid_i && wait_q && nbr_rsp_i.tag == Tag;
  assign code = {nbr_rsp_i.center.erased, nbr_rsp_i.center.grow};
  assign at_start = code == CodeStart;

  assign nbr_valid_o = want_q && port_free_i && !stop_i;
  assign nbr_vtx_o = vtx_q;
  assign nbr_tag_o = Tag;

  // Flip the edge bit of every vertex below the start
  assign wr_valid_o = answer && !at_start && !stop_i;
  always_comb begin
    wr_o = '0;
    wr_o.vtx = nbr_rsp_i.vtx;
    wr_o.center_en.defect = 1'b1;
    wr_o.value.defect = !nbr_rsp_i.center.defect;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      want_q <= 1'b0;
      wait_q <= 1'b0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      want_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        want_q <= 1'b1;
      end
      if (nbr_valid_o) begin
        want_q <= 1'b0;
        wait_q <= 1'b1;
      end
      if (answer) begin
        wait_q <= 1'b0;
        if (at_start || stop_i) busy_q <= 1'b0;
        else want_q <= 1'b1;
      end
      if (stop_i && !wait_q && !answer) begin
        busy_q <= 1'b0;
        want_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) vtx_q <= start_vtx_i;
    else if (answer) vtx_q <= slot_vtx(nbr_rsp_i.vtx, code - 3'd1, basis_i);
  end

  assign busy_o  = busy_q;
  assign quiet_o = !wait_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
  // Every vertex on the path was expanded and holds a parent code
  a_tree_vertex :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer && !stop_i |-> code != 3'd0);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nbr_valid_o |-> !wait_q);
`endif

endmodule
