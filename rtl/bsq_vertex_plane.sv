// Vertex plane of the decode engine, with the frontier and BFS list RAMs.
// Six register-file banks by (layer mod 3, row-pair parity) hold one row pair
// of one layer a word, and every write sets only its fields and lanes through
// the bit mask. The neighborhood port reads the four words around a center in
// the cycle after the request and answers two cycles later with fields,
// corrected for the writes presented meanwhile. A second write channel sets
// the defect and erased fields of a center for the load, without correction,
// and lands beside the first when the two fall in different banks. The spare
// words of the odd banks hold the label table and the pair list. A sweep
// clears the vertex words after reset and after each window, and the next
// window may start behind it, one layer quotient at a time.
module bsq_vertex_plane
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type geom_t = vp_geom_t,
    parameter type nbr_req_t = vp_nbr_req_t,
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    parameter type wr_t = vp_wr_t,
    parameter type aux_req_t = vp_aux_req_t,
    localparam int unsigned ListDepth = list_bank_depth(Cfg),
    localparam int unsigned ListAddrW = $clog2(ListDepth)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Window geometry
    input  logic                                    geom_valid_i,
    input  geom_t                                   geom_i,
    input  logic                                    reshape_i,
    // Neighborhood port
    input  logic                                    nbr_valid_i,
    input  nbr_req_t                                nbr_req_i,
    output logic                                    nbr_valid_o,
    output nbr_rsp_t                                nbr_rsp_o,
    // Field writes
    input  logic                                    wr_valid_i,
    input  wr_t                                     wr_i,
    input  logic                                    load_wr_valid_i,
    input  wr_t                                     load_wr_i,
    // Label table and pair list
    input  logic                                    aux_valid_i,
    output logic                                    aux_ready_o,
    input  aux_req_t                                aux_req_i,
    output logic                                    aux_rsp_valid_o,
    output logic     [ AuxDataW-1:0]                aux_rsp_o,
    // Frontier and BFS list banks
    input  logic     [ListBanks-1:0]                list_rd_en_i,
    input  logic     [ListBanks-1:0][ListAddrW-1:0] list_rd_addr_i,
    output logic     [ListBanks-1:0][ListWordW-1:0] list_rd_data_o,
    input  logic     [ListBanks-1:0]                list_wr_en_i,
    input  logic     [ListBanks-1:0][ListAddrW-1:0] list_wr_addr_i,
    input  logic     [ListBanks-1:0][ListWordW-1:0] list_wr_data_i,
    input  logic     [ListBanks-1:0][ListWordW-1:0] list_wr_mask_i,
    // Clear sweep
    input  logic                                    sweep_start_i,
    output logic                                    sweep_busy_o,
    output logic     [     LayerW:0]                clear_layers_o,
    output logic                                    init_done_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned VertW = vertex_bits(Cfg);
  localparam int unsigned WordW = PairVerts * VertW;
  localparam int unsigned MaxLayers = 36;
  localparam logic [VpAddrW-1:0] SpareAddr = VpAddrW'(4 * ((MaxLayers + 2) / 3));

  typedef logic [VertW-1:0] vert_t;
  typedef logic [WordW-1:0] word_t;

  // Untouched label, g 0, no defect, not erased
  localparam vert_t ClearVert = {{LabelW{1'b1}}, 4'b0000};

  // Sweep. Each bank has its own sweep address and skips a cycle whenever a
  // window write takes its write port, so window writes never wait. The odd
  // banks' spare words are passed over, as every label table and pair list
  // entry is written before it is read. Layers 3q to 3q + 2 are clear once
  // every bank has passed word 5q + 4, which the low-water mark of the six
  // banks gives a cycle late. A start while the sweep runs begins it again,
  // as a short window may end before the sweep of the window before.
  typedef logic [VpAddrW:0] sweep_count_t;
  typedef logic [LayerW:0] layers_t;
  typedef layers_t [VpDepth:0] clear_table_t;

  function automatic clear_table_t clear_table();
    clear_table_t table_out;
    for (int words = 0; words <= int'(VpDepth); words++) begin
      table_out[words] = layers_t'(3 * (words / 5));
    end
    return table_out;
  endfunction

  localparam clear_table_t ClearBelow = clear_table();

  sweep_count_t [VpBanks-1:0] swept_q;
  logic         [VpBanks-1:0] sweep_owed;
  logic         [VpBanks-1:0] sweep_wr;
  logic         [VpBanks-1:0] sweep_step;
  logic         [VpBanks-1:0] window_wr;
  sweep_count_t               low_q;
  logic         [VpBanks-1:0] past_low;
  layers_t                    clear_layers_q;
  logic                       init_done_q;

  always_comb begin
    for (int bank = 0; bank < VpBanks; bank++) begin
      sweep_owed[bank] = !swept_q[bank][VpAddrW] &&
          (bank % 2 == 0 || swept_q[bank][VpAddrW-1:0] < SpareAddr);
      sweep_wr[bank] = sweep_owed[bank] && !window_wr[bank];
      sweep_step[bank] = !swept_q[bank][VpAddrW] && !(sweep_owed[bank] && window_wr[bank]);
      past_low[bank] = swept_q[bank] != low_q || sweep_step[bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q        <= '0;
      low_q          <= '0;
      clear_layers_q <= '0;
      init_done_q    <= 1'b0;
    end else if (sweep_start_i) begin
      swept_q        <= '0;
      low_q          <= '0;
      clear_layers_q <= '0;
    end else begin
      for (int bank = 0; bank < VpBanks; bank++) begin
        if (sweep_step[bank]) swept_q[bank] <= swept_q[bank] + 1'b1;
      end
      if (&past_low && !low_q[VpAddrW]) begin
        low_q <= low_q + 1'b1;
        if (low_q[VpAddrW-1:0] == '1) init_done_q <= 1'b1;
      end
      clear_layers_q <= ClearBelow[low_q];
    end
  end

  assign sweep_busy_o   = !low_q[VpAddrW];
  assign clear_layers_o = clear_layers_q;
  assign init_done_o    = init_done_q;

  // Window geometry
  logic              basis_q;
  logic [ DistW-1:0] distance_q;
  logic [    XW-1:0] last_col_q;
  logic [LayerW-1:0] last_layer_q;
  logic              open_bottom_q;
  logic              open_top_q;

  always_ff @(posedge clk_i) begin
    if (geom_valid_i) begin
      basis_q       <= geom_i.basis;
      distance_q    <= geom_i.distance;
      last_col_q    <= XW'((geom_i.distance >> 1) - 1'b1);
      last_layer_q  <= LayerW'(geom_i.num_layers - 1'b1);
      open_bottom_q <= geom_i.open_bottom;
      open_top_q    <= geom_i.open_top;
    end else if (reshape_i) begin
      // An early window became a final. The geometry follows the descriptor
      // in every cycle, so it shows the final's layers.
      last_layer_q <= LayerW'(geom_i.num_layers - 1'b1);
    end
  end

  logic unused_geom;
  assign unused_geom = ^{geom_i.weight_space, geom_i.weight_time};

  // Neighborhood read. The request is registered first and reads the banks
  // the cycle after it is presented, so the read misses only the writes of
  // the last three cycles. A geometry presented in that next cycle is
  // stored only at its end, so the request is still placed with the old one.
  logic     req_valid_q;
  nbr_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) req_valid_q <= 1'b0;
    else req_valid_q <= nbr_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (nbr_valid_i) req_q <= nbr_req_i;
  end

  slot_kind_e [   5:0]              rd_kind;
  logic                             rd_half;
  logic       [XW-1:0]              rd_left_x;
  logic       [XW-1:0]              rd_right_x;
  logic       [   3:0]              rd_word_en;
  logic       [   3:0][        2:0] rd_word_bank;
  logic       [   3:0][VpAddrW-1:0] rd_word_addr;

  bsq_vertex_plane_locate u_read_locate (
      .vtx_i        (req_q.vtx),
      .basis_i      (basis_q),
      .distance_i   (distance_q),
      .last_col_i   (last_col_q),
      .last_layer_i (last_layer_q),
      .open_bottom_i(open_bottom_q),
      .open_top_i   (open_top_q),
      .kind_o       (rd_kind),
      .half_o       (rd_half),
      .left_x_o     (rd_left_x),
      .right_x_o    (rd_right_x),
      .word_en_o    (rd_word_en),
      .word_bank_o  (rd_word_bank),
      .word_addr_o  (rd_word_addr)
  );

  logic [VpBanks-1:0]              nbr_rd_en;
  logic [VpBanks-1:0][VpAddrW-1:0] nbr_rd_addr;

  always_comb begin
    nbr_rd_en   = '0;
    nbr_rd_addr = '0;
    for (int word = 0; word < 4; word++) begin
      for (int bank = 0; bank < VpBanks; bank++) begin
        if (req_valid_q && rd_word_en[word] && rd_word_bank[word] == 3'(bank)) begin
          nbr_rd_en[bank]   = 1'b1;
          nbr_rd_addr[bank] = nbr_rd_addr[bank] | rd_word_addr[word];
        end
      end
    end
  end

  // Recent writes. A write is registered first and reaches its banks the
  // cycle after it is presented, because its value fans out to every lane of
  // six banks. The read correction takes the two registered writes of the
  // first channel.
  //
  // The second channel sets the defect and erased fields of its center only,
  // and its writes are not corrected. A read presented in cycle c sees them
  // when they were presented up to cycle c - 1. The load's only reader is the
  // predecoder, which reads a layer once the load has written two more, so
  // it never needs a fresher one, and leaving them out of the correction
  // saves three of its six writes.
  logic [1:0] recent_valid_q;
  wr_t  [1:0] recent_q;
  logic       wr_valid;
  wr_t        wr;
  logic       load_valid_q;
  wr_t        load_wr_q;
  logic       load_valid;
  wr_t        load_wr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      load_valid_q   <= 1'b0;
    end else begin
      recent_valid_q <= {recent_valid_q[0], wr_valid_i};
      load_valid_q   <= load_wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    recent_q  <= {recent_q[0], wr_i};
    load_wr_q <= load_wr_i;
  end

  assign wr_valid   = recent_valid_q[0];
  assign wr         = recent_q[0];
  assign load_valid = load_valid_q;
  assign load_wr    = load_wr_q;

  // Field write. The data are the value in every lane, and the mask picks
  // the lanes and fields.
  slot_kind_e [   5:0]              wr_kind;
  logic                             wr_half;
  logic       [XW-1:0]              wr_left_x;
  logic       [XW-1:0]              wr_right_x;
  logic       [   3:0]              wr_word_en;
  logic       [   3:0][        2:0] wr_word_bank;
  logic       [   3:0][VpAddrW-1:0] wr_word_addr;

  bsq_vertex_plane_locate u_write_locate (
      .vtx_i        (wr.vtx),
      .basis_i      (basis_q),
      .distance_i   (distance_q),
      .last_col_i   (last_col_q),
      .last_layer_i (last_layer_q),
      .open_bottom_i(open_bottom_q),
      .open_top_i   (open_top_q),
      .kind_o       (wr_kind),
      .half_o       (wr_half),
      .left_x_o     (wr_left_x),
      .right_x_o    (wr_right_x),
      .word_en_o    (wr_word_en),
      .word_bank_o  (wr_word_bank),
      .word_addr_o  (wr_word_addr)
  );

  logic  [          5:0]                slot_en;
  logic  [PairVerts-1:0]                center_lane;
  logic  [PairVerts-1:0]                far_left_lane;
  logic  [PairVerts-1:0]                far_right_lane;
  logic  [          3:0][PairVerts-1:0] word_label_lanes;
  logic  [          3:0]                word_used;
  logic  [  VpBanks-1:0]                plane_wr_en;
  logic  [  VpBanks-1:0][  VpAddrW-1:0] plane_wr_addr;
  logic  [  VpBanks-1:0][PairVerts-1:0] bank_label_lanes;
  logic  [  VpBanks-1:0][PairVerts-1:0] bank_other_lanes;
  vert_t                                wr_vert;

  always_comb begin
    for (int slot = 0; slot < 6; slot++) begin
      slot_en[slot] = wr.slot_label_en[slot] && wr_kind[slot] == SlotVertex;
    end
    center_lane = PairVerts'(1) << {wr_half, wr.vtx.x};
    far_left_lane = PairVerts'(1) << {!wr_half, wr_left_x};
    far_right_lane = PairVerts'(1) << {!wr_half, wr_right_x};

    // Center word: the center and its near-row neighbors, far word: the
    // neighbors in the other row pair
    word_label_lanes[0] = (wr.center_en.label ? center_lane : '0) |
        ((wr_half ? slot_en[0] : slot_en[2]) ? far_left_lane : '0) |
        ((wr_half ? slot_en[1] : slot_en[3]) ? far_right_lane : '0);
    word_label_lanes[1] = ((wr_half ? slot_en[2] : slot_en[0]) ? far_left_lane : '0) |
        ((wr_half ? slot_en[3] : slot_en[1]) ? far_right_lane : '0);
    word_label_lanes[2] = slot_en[4] ? center_lane : '0;
    word_label_lanes[3] = slot_en[5] ? center_lane : '0;
    for (int word = 0; word < 4; word++) word_used[word] = |word_label_lanes[word];
    word_used[0] = word_used[0] || wr.center_en.grow || wr.center_en.defect || wr.center_en.erased;

    plane_wr_en = '0;
    plane_wr_addr = '0;
    bank_label_lanes = '0;
    bank_other_lanes = '0;
    for (int word = 0; word < 4; word++) begin
      for (int bank = 0; bank < VpBanks; bank++) begin
        if (wr_valid && wr_word_en[word] && word_used[word] && wr_word_bank[word] == 3'(bank)) begin
          plane_wr_en[bank]      = 1'b1;
          plane_wr_addr[bank]    = plane_wr_addr[bank] | wr_word_addr[word];
          bank_label_lanes[bank] = bank_label_lanes[bank] | word_label_lanes[word];
          if (word == 0) bank_other_lanes[bank] = center_lane;
        end
      end
    end
  end

  assign wr_vert = {wr.value.label[LabelW-1:0], wr.value.grow, wr.value.defect, wr.value.erased};

  // Second channel: the center's word only
  slot_kind_e [   5:0]              load_kind;
  logic                             load_half;
  logic       [XW-1:0]              load_left_x;
  logic       [XW-1:0]              load_right_x;
  logic       [   3:0]              load_word_en;
  logic       [   3:0][        2:0] load_word_bank;
  logic       [   3:0][VpAddrW-1:0] load_word_addr;

  bsq_vertex_plane_locate u_load_locate (
      .vtx_i        (load_wr.vtx),
      .basis_i      (basis_q),
      .distance_i   (distance_q),
      .last_col_i   (last_col_q),
      .last_layer_i (last_layer_q),
      .open_bottom_i(open_bottom_q),
      .open_top_i   (open_top_q),
      .kind_o       (load_kind),
      .half_o       (load_half),
      .left_x_o     (load_left_x),
      .right_x_o    (load_right_x),
      .word_en_o    (load_word_en),
      .word_bank_o  (load_word_bank),
      .word_addr_o  (load_word_addr)
  );

  logic  [  VpBanks-1:0] load_bank_en;
  logic  [PairVerts-1:0] load_lane;
  vert_t                 load_vert;

  always_comb begin
    for (int bank = 0; bank < VpBanks; bank++) begin
      load_bank_en[bank] = load_valid && load_word_bank[0] == 3'(bank);
    end
  end

  assign load_lane = PairVerts'(1) << {load_half, load_wr.vtx.x};
  assign load_vert = {{(LabelW + GrowW) {1'b0}}, load_wr.value.defect, load_wr.value.erased};

  logic unused_load_place;
  assign unused_load_place = ^{load_kind, load_left_x, load_right_x, load_word_en,
                               load_word_bank[3:1], load_word_addr[3:1], load_wr.slot_label_en,
                               load_wr.center_en.label, load_wr.center_en.grow, load_wr.value.label,
                               load_wr.value.grow};

  // Label table and pair list. An entry number picks an odd bank, a spare
  // word and a slot of that word. A label slot holds the low byte of an
  // entry in the label field of lane x and the high byte in lane x + 8, and
  // a nibble slot holds it in the other fields of four lanes, so both
  // writes go through the same lane and field masks as the plane's. Label
  // slots take entries 0 to 383 and nibble slots of two banks the rest, so
  // no divide by three is needed.
  typedef struct packed {
    logic [1:0]         residue;
    logic [VpAddrW-1:0] addr;
    logic               nibble;
    logic [2:0]         slot;
  } aux_place_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic aux_place_t aux_place(aux_req_t req);
    aux_place_t place;
    logic [AuxIndexW-1:0] entry;
    entry = req.pair_list ? {1'b1, req.index[AuxIndexW-2:0]} : req.index;
    if (entry[8:7] != 2'b11) begin
      place.residue = entry[8:7];
      place.addr    = {2'b11, entry[6:3]};
      place.nibble  = 1'b0;
      place.slot    = entry[2:0];
    end else begin
      place.residue = {1'b0, entry[6]};
      place.addr    = {2'b11, entry[5:2]};
      place.nibble  = 1'b1;
      place.slot    = {1'b0, entry[1:0]};
    end
    return place;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [2:0] odd_bank(logic [1:0] residue);
    return {residue, 1'b1};
  endfunction

  aux_place_t                aux_in_place;
  logic                      aux_held_q;
  aux_place_t                aux_held_place_q;
  logic       [AuxDataW-1:0] aux_held_data_q;
  logic                      aux_wr_fire;
  logic                      aux_rd_fire;
  logic                      aux_wr_go;
  aux_place_t                aux_wr_place;
  logic       [AuxDataW-1:0] aux_wr_data;
  logic                      aux_in_free;

  // An aux read takes the bank read port, which a neighborhood request of
  // the cycle before holds
  assign aux_in_place = aux_place(aux_req_i);
  assign aux_ready_o = !aux_held_q && (aux_req_i.write || !req_valid_q);
  assign aux_wr_fire = aux_valid_i && aux_ready_o && aux_req_i.write;
  assign aux_rd_fire = aux_valid_i && aux_ready_o && !aux_req_i.write;

  // A write waits while the plane writes its bank
  assign aux_wr_place = aux_held_q ? aux_held_place_q : aux_in_place;
  assign aux_wr_data = aux_held_q ? aux_held_data_q : aux_req_i.data;
  assign aux_in_free = !plane_wr_en[odd_bank(
      aux_wr_place.residue
  )] && !load_bank_en[odd_bank(
      aux_wr_place.residue
  )];
  assign aux_wr_go = (aux_held_q || aux_wr_fire) && aux_in_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aux_held_q <= 1'b0;
    else if (aux_held_q) aux_held_q <= !aux_wr_go;
    else aux_held_q <= aux_wr_fire && !aux_wr_go;
  end

  always_ff @(posedge clk_i) begin
    if (aux_wr_fire) begin
      aux_held_place_q <= aux_in_place;
      aux_held_data_q  <= aux_req_i.data;
    end
  end

  // Lanes and fields of an aux slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PairVerts-1:0] aux_label_lanes(aux_place_t place);
    return place.nibble ? '0 : (PairVerts'(1) << place.slot) | (PairVerts'(1) << (place.slot + 4'd8));
  endfunction

  function automatic logic [PairVerts-1:0] aux_other_lanes(aux_place_t place);
    return place.nibble ? PairVerts'(4'hf) << {place.slot[1:0], 2'b00} : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank write: lanes and fields by mask, data as one vertex value a lane
  logic [VpBanks-1:0][PairVerts-1:0] bank_wr_label;
  logic [VpBanks-1:0][PairVerts-1:0] bank_wr_other;
  logic [VpBanks-1:0][   LabelW-1:0] bank_wr_label_bits;
  logic [VpBanks-1:0][          2:0] bank_wr_other_en;
  logic [VpBanks-1:0]                bank_wr_en;
  logic [VpBanks-1:0][  VpAddrW-1:0] bank_wr_addr;
  logic [VpBanks-1:0]                bank_aux_wr;
  logic [VpBanks-1:0]                bank_load_wr;

  always_comb begin
    for (int bank = 0; bank < VpBanks; bank++) begin
      bank_aux_wr[bank]  = bank % 2 == 1 && aux_wr_go && aux_wr_place.residue == 2'(bank / 2);
      bank_load_wr[bank] = load_bank_en[bank] && !plane_wr_en[bank];
      window_wr[bank]    = plane_wr_en[bank] || load_bank_en[bank] || bank_aux_wr[bank];
      if (sweep_wr[bank]) begin
        bank_wr_en[bank]         = 1'b1;
        bank_wr_addr[bank]       = swept_q[bank][VpAddrW-1:0];
        bank_wr_label[bank]      = '1;
        bank_wr_other[bank]      = '1;
        bank_wr_label_bits[bank] = '1;
        bank_wr_other_en[bank]   = '1;
      end else if (bank_aux_wr[bank]) begin
        bank_wr_en[bank]         = 1'b1;
        bank_wr_addr[bank]       = aux_wr_place.addr;
        bank_wr_label[bank]      = aux_label_lanes(aux_wr_place);
        bank_wr_other[bank]      = aux_other_lanes(aux_wr_place);
        bank_wr_label_bits[bank] = LabelW'(8'hff);
        bank_wr_other_en[bank]   = '1;
      end else if (bank_load_wr[bank]) begin
        bank_wr_en[bank]         = 1'b1;
        bank_wr_addr[bank]       = load_word_addr[0];
        bank_wr_label[bank]      = '0;
        bank_wr_other[bank]      = load_lane;
        bank_wr_label_bits[bank] = '1;
        bank_wr_other_en[bank]   = {1'b0, load_wr.center_en.defect, load_wr.center_en.erased};
      end else begin
        bank_wr_en[bank] = plane_wr_en[bank];
        bank_wr_addr[bank] = plane_wr_addr[bank];
        bank_wr_label[bank] = bank_label_lanes[bank];
        bank_wr_other[bank] = bank_other_lanes[bank];
        bank_wr_label_bits[bank] = '1;
        bank_wr_other_en[bank] = {wr.center_en.grow, wr.center_en.defect, wr.center_en.erased};
      end
    end
  end

  // Aux read: the slot is picked the cycle after the bank read
  logic                 aux_rd_q;
  logic [          2:0] aux_rd_bank_q;
  logic                 aux_rd_nibble_q;
  logic [RowStride-1:0] aux_rd_lane_q;
  logic                 aux_rsp_valid_q;
  logic [ AuxDataW-1:0] aux_rsp_q;
  logic [ AuxDataW-1:0] aux_rd_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_rd_q        <= 1'b0;
      aux_rsp_valid_q <= 1'b0;
    end else begin
      aux_rd_q        <= aux_rd_fire;
      aux_rsp_valid_q <= aux_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aux_rd_fire) begin
      aux_rd_bank_q <= 3'b001 << aux_in_place.residue;
      aux_rd_nibble_q <= aux_in_place.nibble;
      aux_rd_lane_q   <= aux_in_place.nibble ? RowStride'(1) << aux_in_place.slot[1:0] :
          RowStride'(1) << aux_in_place.slot;
    end
  end

  // Banks
  logic [VpBanks-1:0][   WordW-1:0] bank_rd_data;
  logic [        2:0][AuxDataW-1:0] aux_bank_entry;

  for (genvar bank = 0; bank < VpBanks; bank++) begin : g_bank
    logic                rd_en;
    logic  [VpAddrW-1:0] rd_addr;
    word_t               wr_data;
    word_t               wr_mask;
    logic                aux_rd_here;

    if (bank % 2 == 1) begin : g_aux
      assign aux_rd_here = aux_rd_fire && aux_in_place.residue == 2'(bank / 2);
    end else begin : g_no_aux
      assign aux_rd_here = 1'b0;
    end

    for (genvar lane = 0; lane < PairVerts; lane++) begin : g_lane
      logic [LabelW-1:0] aux_label;
      logic [       3:0] aux_other;

      assign aux_label = LabelW'(lane < RowStride ? aux_wr_data[7:0] : aux_wr_data[15:8]);
      assign aux_other = aux_wr_data[(lane%4)*4+:4];
      assign wr_data[lane*VertW+:VertW] = bank_aux_wr[bank] ? {aux_label, aux_other} :
          bank_load_wr[bank] ? load_vert : plane_wr_en[bank] ? wr_vert : ClearVert;
      assign wr_mask[lane*VertW+:VertW] = {
        bank_wr_label_bits[bank] & {LabelW{bank_wr_label[bank][lane]}},
        {GrowW{bank_wr_other[bank][lane] && bank_wr_other_en[bank][2]}},
        bank_wr_other[bank][lane] && bank_wr_other_en[bank][1],
        bank_wr_other[bank][lane] && bank_wr_other_en[bank][0]
      };
    end

    assign rd_en   = nbr_rd_en[bank] || aux_rd_here;
    assign rd_addr = aux_rd_here ? aux_in_place.addr : nbr_rd_addr[bank];

    bsq_ram_1r1w #(
        .Depth(VpDepth),
        .Width(WordW),
        .Macro(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(bank_rd_data[bank]),
        .wr_en_i  (bank_wr_en[bank]),
        .wr_addr_i(bank_wr_addr[bank]),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask)
    );

    // Aux slot of an odd bank
    if (bank % 2 == 1) begin : g_aux_pick
      always_comb begin
        aux_bank_entry[bank/2] = '0;
        for (int slot = 0; slot < RowStride; slot++) begin
          if (aux_rd_lane_q[slot] && !aux_rd_nibble_q) begin
            aux_bank_entry[bank/2] |= {
              bank_rd_data[bank][(slot+RowStride)*VertW+4+:8], bank_rd_data[bank][slot*VertW+4+:8]
            };
          end
        end
        for (int slot = 0; slot < 4; slot++) begin
          if (aux_rd_lane_q[slot] && aux_rd_nibble_q) begin
            for (int part = 0; part < 4; part++) begin
              aux_bank_entry[bank/2][part*4+:4] |= bank_rd_data[bank][(slot*4+part)*VertW+:4];
            end
          end
        end
      end
    end
  end

  // Aux answer
  always_comb begin
    aux_rd_entry = '0;
    for (int residue = 0; residue < 3; residue++) begin
      if (aux_rd_bank_q[residue]) aux_rd_entry |= aux_bank_entry[residue];
    end
  end

  always_ff @(posedge clk_i) begin
    if (aux_rd_q) aux_rsp_q <= aux_rd_entry;
  end

  assign aux_rsp_valid_o = aux_rsp_valid_q;
  assign aux_rsp_o       = aux_rsp_q;

  // Neighborhood pipeline
  bsq_vertex_plane_read #(
      .Cfg      (Cfg),
      .nbr_req_t(nbr_req_t),
      .nbr_rsp_t(nbr_rsp_t),
      .wr_t     (wr_t)
  ) u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .basis_i(basis_q),
      .req_valid_i(req_valid_q),
      .req_i(req_q),
      .req_kind_i(rd_kind),
      .req_half_i(rd_half),
      .req_left_x_i(rd_left_x),
      .req_right_x_i(rd_right_x),
      .req_bank_i(rd_word_bank[0]),
      .bank_data_i(bank_rd_data),
      .wr_valid_i({recent_valid_q, wr_valid_i}),
      .wr_i({recent_q, wr_i}),
      .rsp_valid_o(nbr_valid_o),
      .rsp_o(nbr_rsp_o)
  );

  // List banks
  for (genvar bank = 0; bank < ListBanks; bank++) begin : g_list
    bsq_ram_1r1w #(
        .Depth(ListDepth),
        .Width(ListWordW),
        .Macro(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (list_rd_en_i[bank]),
        .rd_addr_i(list_rd_addr_i[bank]),
        .rd_data_o(list_rd_data_o[bank]),
        .wr_en_i  (list_wr_en_i[bank]),
        .wr_addr_i(list_wr_addr_i[bank]),
        .wr_data_i(list_wr_data_i[bank]),
        .wr_mask_i(list_wr_mask_i[bank])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  // A window reads and writes only words the sweep has passed in their
  // bank, so the sweep never clears what it wrote
  for (genvar word = 0; word < 4; word++) begin : g_swept_read
    a_read_swept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_q && rd_word_en[word] |->
        sweep_count_t'(rd_word_addr[word]) < swept_q[rd_word_bank[word]]);
  end
  for (genvar bank = 0; bank < VpBanks; bank++) begin : g_swept_write
    a_write_swept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        plane_wr_en[bank] |-> sweep_count_t'(plane_wr_addr[bank]) < swept_q[bank]);
    a_load_swept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_load_wr[bank] |-> sweep_count_t'(load_word_addr[0]) < swept_q[bank]);
    a_no_write_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni) window_wr[bank] |-> !sweep_wr[bank]);
    a_sweep_no_spare :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sweep_wr[bank] && bank % 2 == 1 |-> swept_q[bank][VpAddrW-1:0] < SpareAddr);
  end
  a_no_window_in_reset_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_o |-> !nbr_valid_i && !wr_valid_i && !load_wr_valid_i && !aux_valid_i);
  a_low_water :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swept_q[0] >= low_q && swept_q[1] >= low_q && swept_q[2] >= low_q && swept_q[3] >= low_q &&
      swept_q[4] >= low_q && swept_q[5] >= low_q);
  a_load_center_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_wr_valid_i |-> load_wr_i.slot_label_en == '0 && !load_wr_i.center_en.label &&
      !load_wr_i.center_en.grow);
  a_load_own_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (load_bank_en & plane_wr_en) == '0);
  a_load_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_wr_valid_i |-> load_wr_i.vtx.t <= last_layer_q && load_wr_i.vtx.y <= YW'(distance_q) &&
      load_wr_i.vtx.x <= last_col_q);
  a_init_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q);
  a_read_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      nbr_valid_i |-> nbr_req_i.vtx.t <= last_layer_q && nbr_req_i.vtx.y <= YW'(distance_q) &&
      nbr_req_i.vtx.x <= last_col_q);
  a_write_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i |-> wr_i.vtx.t <= last_layer_q && wr_i.vtx.y <= YW'(distance_q) &&
      wr_i.vtx.x <= last_col_q);
  a_layers_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      geom_valid_i |-> geom_i.num_layers != '0 && 32'(geom_i.num_layers) <= MaxLayers);
  if (!Cfg.predecode) begin : g_no_pairs
    a_aux_no_pair_list :
    assert property (@(posedge clk_i) disable iff (!rst_ni) aux_valid_i |-> !aux_req_i.pair_list);
  end
  a_aux_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aux_valid_i && !aux_ready_o |=> aux_valid_i && $stable(
      aux_req_i
  ));
  a_aux_no_geom_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      geom_valid_i |-> !nbr_valid_i && !wr_valid_i && !load_wr_valid_i);
`endif

endmodule
