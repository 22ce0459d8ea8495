// Plane words of the peeler's walker from read to write. The capture stage
// takes the read words, with the copy of the write stage wherever that step
// may write the same word, and picks the lanes the evaluate stage needs. The
// words then ride along to the write stage, where the step's marks and pending
// flip are merged in and the words go back to the plane.
module bsq_peeler_hold
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned VpCols = vp_cols(Cfg)
) (
    input  logic                                         clk_i,
    // Capture stage: the lanes to pick
    input  logic       [VpBanks-1:0][  VpAddrW-1:0]      c_addr_i,
    input  logic       [        2:0]                     c_bank_i,
    input  logic       [        3:0]                     c_lane_i,
    // Banks of the words above, below, of the layer below and of the layer above
    input  logic       [        3:0][          2:0]      c_nb_bank_i,
    input  logic       [        5:0][          3:0]      c_slot_lane_i,
    input  logic       [VpBanks-1:0][  VpWordW-1:0]      rd_data_i,
    output vp_vertex_t                                   e_own_o,
    output vp_vertex_t [        5:0]                     e_nb_o,
    // Evaluate stage
    input  logic       [VpBanks-1:0][  VpAddrW-1:0]      e_addr_i,
    // Write stage
    input  logic                                         w_valid_i,
    input  logic       [VpBanks-1:0]                     w_may_write_i,
    input  logic       [VpBanks-1:0][  VpAddrW-1:0]      w_addr_i,
    input  logic       [VpBanks-1:0][PairVerts-1:0]      w_mark_i,
    input  logic       [VpBanks-1:0][PairVerts-1:0][2:0] w_code_i,
    input  logic       [VpBanks-1:0][PairVerts-1:0]      w_flip_i,
    output logic       [VpBanks-1:0]                     wr_en_o,
    output logic       [VpBanks-1:0][   VpCols-1:0]      wr_col_o,
    output logic       [VpBanks-1:0][  VpWordW-1:0]      wr_data_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam logic [LabelW-1:0] MarkBase = LabelW'((1 << LabelW) - 8);
  localparam int unsigned StateAt = vp_label_cols(Cfg) * VpColW;
  localparam int unsigned PendingAt = StateAt + GrowW;

  function automatic logic [PairVerts-1:0][VpCols-1:0] label_col_table();
    logic [PairVerts-1:0][VpCols-1:0] table_cols;
    for (int l = 0; l < PairVerts; l++) table_cols[l] = VpCols'(vp_label_col_en(Cfg, 4'(l)));
    return table_cols;
  endfunction

  localparam logic [PairVerts-1:0][VpCols-1:0] LabelColEn = label_col_table();
  localparam logic [VpCols-1:0] StateColEn = VpCols'(vp_state_col_en(Cfg));

  // Lanes are sliced out by wiring and picked with a balanced mux
  function automatic vp_lanes_t lanes_of(logic [VpWordW-1:0] word);
    vp_lanes_t lanes;
    lanes = '0;
    for (int l = 0; l < PairVerts; l++) begin
      lanes[l].label = label_t'(word[l*LabelW+:LabelW]);
      {lanes[l].erased, lanes[l].pending, lanes[l].grow} = word[StateAt+l*VpStateW+:VpStateW];
    end
    return lanes;
  endfunction

  logic [VpBanks-1:0][VpWordW-1:0] captured;
  logic [VpBanks-1:0][VpWordW-1:0] e_word_q;
  logic [VpBanks-1:0][VpWordW-1:0] w_word_q;
  logic [VpBanks-1:0][VpWordW-1:0] merged;
  logic [VpBanks-1:0] fwd_capture;
  vp_vertex_t e_own_d;
  vp_vertex_t [5:0] e_nb_d;
  logic [VpBanks-1:0] fwd_write;

  // Write stage merge, the one place where changes enter a word
  always_comb begin
    for (int b = 0; b < VpBanks; b++) begin
      merged[b]   = w_word_q[b];
      wr_col_o[b] = '0;
      for (int l = 0; l < PairVerts; l++) begin
        if (w_mark_i[b][l]) begin
          merged[b][l*LabelW+:LabelW] = MarkBase + LabelW'(w_code_i[b][l]);
          wr_col_o[b] |= LabelColEn[l];
        end
        if (w_flip_i[b][l]) begin
          merged[b][PendingAt+l*VpStateW] = !w_word_q[b][PendingAt+l*VpStateW];
          wr_col_o[b] |= StateColEn;
        end
      end
      wr_en_o[b] = w_valid_i && (w_mark_i[b] != '0 || w_flip_i[b] != '0);
    end
  end

  assign wr_data_o = merged;

  // A step at capture read its words before the write stage wrote them, and
  // a step at evaluate holds them too. Both take the merged copy of every
  // word the write stage may write, changed or not, with selects from flops.
  for (genvar b = 0; b < VpBanks; b++) begin : g_forward
    assign fwd_capture[b] = w_valid_i && w_may_write_i[b] && w_addr_i[b] == c_addr_i[b];
    assign fwd_write[b] = w_valid_i && w_may_write_i[b] && w_addr_i[b] == e_addr_i[b];
    assign captured[b] = fwd_capture[b] ? merged[b] : rd_data_i[b];
  end

  // Lane picks. The time neighbors sit in the own lane of their banks, and
  // the two space neighbors above (or below) share one word.
  always_comb begin
    vp_vertex_t [VpBanks-1:0] own_lane;
    vp_lanes_t up_lanes;
    vp_lanes_t down_lanes;
    vp_lanes_t lanes;
    for (int b = 0; b < VpBanks; b++) begin
      lanes = lanes_of(captured[b]);
      own_lane[b] = lanes[c_lane_i];
    end
    up_lanes = lanes_of(captured[c_nb_bank_i[0]]);
    down_lanes = lanes_of(captured[c_nb_bank_i[1]]);
    e_own_d = own_lane[c_bank_i];
    e_nb_d[4] = own_lane[c_nb_bank_i[2]];
    e_nb_d[5] = own_lane[c_nb_bank_i[3]];
    for (int s = 0; s < 2; s++) begin
      e_nb_d[s]   = up_lanes[c_slot_lane_i[s]];
      e_nb_d[s+2] = down_lanes[c_slot_lane_i[s+2]];
    end
  end

  // The registers load in every cycle, without an enable, because a stage
  // that holds no step ignores them. That saves a multiplexer per bit.
  always_ff @(posedge clk_i) begin
    e_word_q <= captured;
    e_own_o  <= e_own_d;
    e_nb_o   <= e_nb_d;
    for (int b = 0; b < VpBanks; b++) w_word_q[b] <= fwd_write[b] ? merged[b] : e_word_q[b];
  end

endmodule
