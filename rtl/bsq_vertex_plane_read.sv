// Neighborhood read pipeline of the vertex plane.
// In the cycle the bank data arrive, every bank picks the center-row lane and
// the far-row lanes the request needs, the seven fields are routed from the
// banks that hold them, and every write that had not reached the banks at the
// read (the two registered ones and the current one) is applied before the
// response flops. Writes are matched by the offset between the write's vertex
// and the request's, so the response is as if they had landed before the read.
module bsq_vertex_plane_read
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type nbr_req_t = vp_nbr_req_t,
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    parameter type wr_t = vp_wr_t,
    parameter int unsigned Ages = 3,
    localparam int unsigned VertW = vertex_bits(Cfg),
    localparam int unsigned WordW = PairVerts * VertW
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                basis_i,
    // Request and where it sits
    input  logic                                req_valid_i,
    input  nbr_req_t                            req_i,
    input  slot_kind_e [        5:0]            req_kind_i,
    input  logic                                req_half_i,
    input  logic       [     XW-1:0]            req_left_x_i,
    input  logic       [     XW-1:0]            req_right_x_i,
    input  logic       [        2:0]            req_bank_i,
    // Bank read data, one cycle after the request
    input  logic       [VpBanks-1:0][WordW-1:0] bank_data_i,
    // Writes of the last two cycles and of this one
    input  logic       [   Ages-1:0]            wr_valid_i,
    input  wr_t        [   Ages-1:0]            wr_i,
    output logic                                rsp_valid_o,
    output nbr_rsp_t                            rsp_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned Center = 6;
  localparam int unsigned Fields = 7;

  typedef logic [VertW-1:0] vert_t;

  // Offsets of the center and the six slots in (t, y, corner column)
  localparam int OffsetT[Fields] = '{0, 0, 0, 0, -1, 1, 0};
  localparam int OffsetY[Fields] = '{-1, -1, 1, 1, 0, 0, 0};
  localparam int OffsetJ[Fields] = '{-1, 1, -1, 1, 0, 0, 0};

  typedef struct packed {
    logic [Fields-1:0] label;
    logic [Fields-1:0] grow;
    logic [Fields-1:0] defect;
    logic [Fields-1:0] erased;
  } hits_t;

  // Fields of the request hit by one write. A write target and a read field
  // are the same vertex when their offsets differ by exactly the distance
  // between the two centers, because both lie inside the window. The
  // distance is taken one-hot in each coordinate, -2 to 2.
  typedef logic [4:0] near_t;

  function automatic near_t near_hot(logic signed [7:0] delta);
    near_t hot;
    for (int step = 0; step < 5; step++) hot[step] = delta == 8'(step - 2);
    return hot;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hits_t write_hits(vtx_t center, wr_t write, logic basis);
    hits_t              hits;
    near_t              hot_t;
    near_t              hot_y;
    near_t              hot_j;
    logic  [Fields-1:0] target_label;

    hot_t = near_hot(8'({1'b0, write.vtx.t}) - 8'({1'b0, center.t}));
    hot_y = near_hot(8'({1'b0, write.vtx.y}) - 8'({1'b0, center.y}));
    hot_j = near_hot(8'({write.vtx.x, 1'b0}) - 8'({center.x, 1'b0}) +
                     8'(center.y[0] ^ basis) - 8'(write.vtx.y[0] ^ basis));
    target_label = {write.center_en.label, write.slot_label_en};
    hits = '0;
    for (int field = 0; field < Fields; field++) begin
      for (int target = 0; target < Fields; target++) begin
        if (hot_t[OffsetT[field]-OffsetT[target]+2] && hot_y[OffsetY[field]-OffsetY[target]+2] &&
            hot_j[OffsetJ[field]-OffsetJ[target]+2]) begin
          if (target_label[target]) hits.label[field] = 1'b1;
          if (target == Center) begin
            hits.grow[field]   = write.center_en.grow;
            hits.defect[field] = write.center_en.defect;
            hits.erased[field] = write.center_en.erased;
          end
        end
      end
    end
    return hits;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic vp_field_t to_field(vert_t vert);
    vp_field_t field;
    field.label  = label_t'(vert[VertW-1:4]);
    field.grow   = vert[3:2];
    field.defect = vert[1];
    field.erased = vert[0];
    return field;
  endfunction

  // Request stage. Lane and bank choices are kept one-hot, so the picks
  // below are AND-OR trees right after the bank read.
  typedef logic [PairVerts-1:0] lanes_t;
  typedef logic [2*PairVerts-1:0] pair_lanes_t;
  typedef logic [2:0] residues_t;

  typedef logic [RowStride-1:0] row_t;
  typedef logic [2*3-1:0] halves_t;

  function automatic residues_t residue_hot(logic [1:0] residue);
    return residues_t'(1) << residue;
  endfunction


  logic [1:0] req_residue;
  logic       req_parity;
  logic [1:0] req_residue_below;
  logic [1:0] req_residue_above;

  assign req_residue       = req_bank_i[2:1];
  assign req_parity        = req_bank_i[0];
  assign req_residue_below = (req_residue == 2'd0) ? 2'd2 : req_residue - 2'd1;
  assign req_residue_above = (req_residue == 2'd2) ? 2'd0 : req_residue + 2'd1;

  logic              s1_valid_q;
  nbr_req_t          s1_req_q;
  slot_kind_e  [5:0] s1_kind_q;
  pair_lanes_t       s1_near_q;
  row_t              s1_far_left_q;
  row_t              s1_far_right_q;
  residues_t         s1_center_q;
  halves_t           s1_far_half_q;
  logic              s1_up_odd_q;
  residues_t         s1_below_q;
  residues_t         s1_above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= req_valid_i;
  end

  // The far row lies in the center's word for the slots on the near side
  // of the row pair, and in the other parity's word otherwise
  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      s1_req_q       <= req_i;
      s1_kind_q      <= req_kind_i;
      s1_near_q      <= pair_lanes_t'(1) << {req_parity, req_half_i, req_i.vtx.x};
      s1_far_left_q  <= row_t'(1) << req_left_x_i;
      s1_far_right_q <= row_t'(1) << req_right_x_i;
      s1_center_q    <= residue_hot(req_residue);
      s1_far_half_q  <= halves_t'(1) << {req_residue, !req_half_i};
      s1_up_odd_q    <= req_parity ^ !req_half_i;
      s1_below_q     <= residue_hot(req_residue_below);
      s1_above_q     <= residue_hot(req_residue_above);
    end
  end

  // Lane picks. The center row is picked in the center's parity of every
  // residue, by one select over the 32 lanes of the residue's two banks.
  // The far row is needed from the two banks of the center's residue only,
  // so for each parity its half row is picked first from the six half rows
  // of that parity and then its two lanes.
  localparam int unsigned HalfW = RowStride * VertW;

  typedef logic [HalfW-1:0] half_row_t;

  function automatic vert_t pick_lane(logic [1:0][WordW-1:0] words, pair_lanes_t lanes);
    vert_t vert;
    vert = '0;
    for (int lane = 0; lane < int'(2 * PairVerts); lane++) begin
      vert |= words[lane/PairVerts][(lane%PairVerts)*VertW+:VertW] & {VertW{lanes[lane]}};
    end
    return vert;
  endfunction

  function automatic vert_t pick_row_lane(half_row_t row, row_t lanes);
    vert_t vert;
    vert = '0;
    for (int lane = 0; lane < int'(RowStride); lane++) begin
      vert |= row[lane*VertW+:VertW] & {VertW{lanes[lane]}};
    end
    return vert;
  endfunction

  function automatic half_row_t pick_half(logic [VpBanks-1:0][WordW-1:0] words, logic parity,
                                          halves_t halves);
    half_row_t row;
    row = '0;
    for (int residue = 0; residue < 3; residue++) begin
      for (int half = 0; half < 2; half++) begin
        row |= words[2*residue+int'(parity)][half*HalfW+:HalfW] & {HalfW{halves[2*residue+half]}};
      end
    end
    return row;
  endfunction

  function automatic vert_t pick_residue(vert_t [2:0] verts, residues_t residues);
    vert_t vert;
    vert = '0;
    for (int residue = 0; residue < 3; residue++)
    vert |= verts[residue] & {VertW{residues[residue]}};
    return vert;
  endfunction

  vert_t     [       2:0] near_lane;
  half_row_t [       1:0] far_row;
  vert_t     [       1:0] far_left;
  vert_t     [       1:0] far_right;
  vert_t     [Fields-1:0] picked;

  for (genvar residue = 0; residue < 3; residue++) begin : g_pick
    assign near_lane[residue] = pick_lane(bank_data_i[2*residue+:2], s1_near_q);
  end

  for (genvar parity = 0; parity < 2; parity++) begin : g_far
    assign far_row[parity]   = pick_half(bank_data_i, parity[0], s1_far_half_q);
    assign far_left[parity]  = pick_row_lane(far_row[parity], s1_far_left_q);
    assign far_right[parity] = pick_row_lane(far_row[parity], s1_far_right_q);
  end

  assign picked[Center] = pick_residue(near_lane, s1_center_q);
  assign picked[0]      = far_left[s1_up_odd_q];
  assign picked[1]      = far_right[s1_up_odd_q];
  assign picked[2]      = far_left[!s1_up_odd_q];
  assign picked[3]      = far_right[!s1_up_odd_q];
  assign picked[4]      = pick_residue(near_lane, s1_below_q);
  assign picked[5]      = pick_residue(near_lane, s1_above_q);

  // Correction. For every field group the newest write that hits it wins,
  // and one and-or picks its value.
  hits_t [  Ages-1:0] hits;
  vert_t [Fields-1:0] corrected;

  always_comb begin
    for (int age = 0; age < Ages; age++) begin
      hits[age] = wr_valid_i[age] ? write_hits(s1_req_q.vtx, wr_i[age], basis_i) : '0;
    end
    for (int field = 0; field < Fields; field++) begin
      logic  [Ages-1:0] newer_label;
      logic  [Ages-1:0] newer_grow;
      logic  [Ages-1:0] newer_defect;
      logic  [Ages-1:0] newer_erased;
      vert_t            value;
      vert_t            keep;

      // An age wins a group when it hits and no newer write does
      newer_label  = '0;
      newer_grow   = '0;
      newer_defect = '0;
      newer_erased = '0;
      value        = '0;
      keep         = '1;
      for (int age = 0; age < Ages; age++) begin
        logic win_label;
        logic win_grow;
        logic win_defect;
        logic win_erased;
        win_label = hits[age].label[field] && newer_label == '0;
        win_grow = hits[age].grow[field] && newer_grow == '0;
        win_defect = hits[age].defect[field] && newer_defect == '0;
        win_erased = hits[age].erased[field] && newer_erased == '0;
        newer_label[age] = hits[age].label[field];
        newer_grow[age] = hits[age].grow[field];
        newer_defect[age] = hits[age].defect[field];
        newer_erased[age] = hits[age].erased[field];
        value |= {
          wr_i[age].value.label[LabelW-1:0] & {LabelW{win_label}},
          wr_i[age].value.grow & {GrowW{win_grow}},
          wr_i[age].value.defect && win_defect,
          wr_i[age].value.erased && win_erased
        };
      end
      keep = {
        {LabelW{newer_label == '0}},
        {GrowW{newer_grow == '0}},
        newer_defect == '0,
        newer_erased == '0
      };
      corrected[field] = (picked[field] & keep) | value;
    end
  end

  // Response stage
  logic     s2_valid_q;
  nbr_rsp_t s2_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s2_valid_q <= 1'b0;
    else s2_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_rsp_q.vtx    <= s1_req_q.vtx;
      s2_rsp_q.tag    <= s1_req_q.tag;
      s2_rsp_q.center <= to_field(corrected[Center]);
      for (int slot = 0; slot < 6; slot++) begin
        s2_rsp_q.slot[slot].kind  <= s1_kind_q[slot];
        s2_rsp_q.slot[slot].left  <= s1_kind_q[slot] == SlotBoundary && (slot == 0 || slot == 2);
        s2_rsp_q.slot[slot].field <= to_field(corrected[slot]);
      end
    end
  end

  assign rsp_valid_o = s2_valid_q;
  assign rsp_o       = s2_rsp_q;

endmodule
