// Behavioural vertex plane for the peeler testbench: neighbourhood port,
// field writes with checks, label table and pair list
module tb_peel_plane
  import bsq_pkg::*;
  import bsq_model_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic                       clk_i,
    input  logic                       nbr_valid_i,
    input  vp_nbr_req_t                nbr_req_i,
    output logic                       nbr_valid_o,
    output vp_nbr_rsp_t                nbr_rsp_o,
    input  logic                       wr_valid_i,
    input  vp_wr_t                     wr_i,
    input  logic                       aux_valid_i,
    output logic                       aux_ready_o,
    input  vp_aux_req_t                aux_req_i,
    output logic                       aux_rsp_valid_o,
    output logic        [AuxDataW-1:0] aux_rsp_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);

  // Window geometry and contents, set by the testbench between windows
  int d = 3;
  bit basis = 1'b0;
  int num_layers = 1;
  bit open_bottom = 1'b0;
  bit open_top = 1'b0;
  vp_field_t field[];
  logic [AuxDataW-1:0] label_table[$];
  logic [AuxDataW-1:0] pair_table[$];
  int aux_ready_pct = 70;
  longint unsigned seed = 64'h1234_5678;

  // Checks
  int errors = 0;
  string first_error = "";
  int writes = 0;
  int marks = 0;
  int tree_writes = 0;
  int reads = 0;

  function automatic int unsigned rnd();
    seed = seed * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(seed[62:32]);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (first_error == "") first_error = message;
  endfunction

  function automatic int cols();
    return (d - 1) / 2;
  endfunction

  function automatic bit inside_window(vtx_t v);
    return int'(v.t) < num_layers && int'(v.y) <= d && int'(v.x) < cols();
  endfunction

  function automatic int vnum(int t, int y, int x);
    return (t * (d + 1) + y) * cols() + x;
  endfunction

  function automatic bit live(label_t label);
    return int'(label[LabelW-1:0]) < (1 << LabelW) - 8;
  endfunction

  function automatic vp_nbr_rsp_t answer(vp_nbr_req_t req);
    vp_nbr_rsp_t rsp;
    rsp = '0;
    rsp.vtx = req.vtx;
    rsp.tag = req.tag;
    if (!inside_window(req.vtx)) begin
      fail($sformatf("read of (t%0d,y%0d,x%0d) outside the window", req.vtx.t, req.vtx.y, req.vtx.x
           ));
      return rsp;
    end
    rsp.center = field[vnum(int'(req.vtx.t), int'(req.vtx.y), int'(req.vtx.x))];
    for (int s = 0; s < 6; s++) begin
      slot_end_t e;
      e = slot_end(
          d,
          basis,
          num_layers,
          open_bottom,
          open_top,
          int'(req.vtx.t),
          int'(req.vtx.y),
          int'(req.vtx.x),
          s
      );
      unique case (e.kind)
        EndNone: rsp.slot[s].kind = SlotAbsent;
        EndVertex: begin
          rsp.slot[s].kind  = SlotVertex;
          rsp.slot[s].field = field[vnum(e.t, e.y, e.x)];
        end
        default: begin
          rsp.slot[s].kind = SlotBoundary;
          rsp.slot[s].left = e.kind == EndLeft;
        end
      endcase
    end
    return rsp;
  endfunction

  // A peel write sets visit marks or tree marks on live labels, and only a
  // vertex with the tree mark gets its other fields written
  function automatic void apply(vp_wr_t wr);
    int v;
    bit labels;
    writes++;
    if (!inside_window(wr.vtx)) begin
      fail("write outside the window");
      return;
    end
    labels = wr.center_en.label || wr.slot_label_en != '0;
    if (labels && wr.value.label != label_mark(
            Cfg, MarkVisited
        ) && wr.value.label != label_mark(
            Cfg, MarkUntouched
        ))
      fail("write of a label other than the visit mark or the tree mark");
    v = vnum(int'(wr.vtx.t), int'(wr.vtx.y), int'(wr.vtx.x));
    if (wr.center_en.label) begin
      if (!live(field[v].label)) fail("visit mark on a vertex without a live label");
      field[v].label = wr.value.label;
      marks++;
    end
    if (wr.center_en.grow || wr.center_en.defect || wr.center_en.erased) begin
      if (field[v].label != label_mark(Cfg, MarkUntouched))
        fail("write of a field other than the label on a vertex without the tree mark");
      if (wr.center_en.grow) field[v].grow = wr.value.grow;
      if (wr.center_en.erased) field[v].erased = wr.value.erased;
      if (wr.center_en.defect) field[v].defect = wr.value.defect;
      tree_writes++;
    end
    for (int s = 0; s < 6; s++) begin
      slot_end_t e;
      if (!wr.slot_label_en[s]) continue;
      e = slot_end(
          d,
          basis,
          num_layers,
          open_bottom,
          open_top,
          int'(wr.vtx.t),
          int'(wr.vtx.y),
          int'(wr.vtx.x),
          s
      );
      if (e.kind != EndVertex) begin
        fail("visit mark through a slot without a vertex");
        continue;
      end
      if (!live(field[vnum(e.t, e.y, e.x)].label))
        fail($sformatf("visit mark on (t%0d,y%0d,x%0d) without a live label", e.t, e.y, e.x));
      field[vnum(e.t, e.y, e.x)].label = wr.value.label;
      marks++;
    end
  endfunction

  // Neighbourhood: a request of cycle c is answered in cycle c+3 with every
  // write presented up to cycle c+2
  logic nbr_valid_1 = 1'b0;
  logic nbr_valid_2 = 1'b0;
  vp_nbr_req_t nbr_req_1;
  vp_nbr_req_t nbr_req_2;

  initial begin
    nbr_valid_o = 1'b0;
    nbr_rsp_o = '0;
    aux_ready_o = 1'b0;
    aux_rsp_valid_o = 1'b0;
    aux_rsp_o = '0;
  end

  always @(posedge clk_i) begin
    if (wr_valid_i) apply(wr_i);
    nbr_valid_o <= nbr_valid_2;
    if (nbr_valid_2) begin
      nbr_rsp_o <= answer(nbr_req_2);
      reads++;
    end
    nbr_valid_2 <= nbr_valid_1;
    nbr_req_2   <= nbr_req_1;
    nbr_valid_1 <= nbr_valid_i;
    nbr_req_1   <= nbr_req_i;
  end

  // Label table and pair list: answered two cycles after acceptance
  logic aux_valid_1 = 1'b0;
  logic [AuxDataW-1:0] aux_data_1;

  always @(posedge clk_i) begin
    logic [AuxDataW-1:0] data;
    data = '0;
    if (aux_valid_i && aux_ready_o) begin
      if (aux_req_i.write) fail("the peeler wrote the label table or pair list");
      if (aux_req_i.pair_list) begin
        if (int'(aux_req_i.index) >= pair_table.size()) fail("pair list read past its end");
        else data = pair_table[aux_req_i.index];
      end else begin
        if (int'(aux_req_i.index) >= label_table.size()) fail("label table read past its end");
        else data = label_table[aux_req_i.index];
      end
    end
    aux_valid_1 <= aux_valid_i && aux_ready_o;
    aux_data_1 <= data;
    aux_rsp_valid_o <= aux_valid_1;
    aux_rsp_o <= aux_data_1;
    // An aux read waits while the port holds a neighbourhood request, as in
    // the plane
    aux_ready_o <= (rnd() % 100) < aux_ready_pct && !nbr_valid_i;
  end

endmodule
