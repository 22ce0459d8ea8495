// Plane port and the glue between the engine units.
// The predecoder, the growth engine and the peeler share the vertex plane's
// neighborhood, write and aux ports one client at a time, so their requests
// are merged by valid, and a three-cycle record of who asked steers each
// neighborhood answer back. The list banks and the erasure queries follow
// the peeler while it runs. The module also holds the gates between the
// other units (load item hold, sweep start, round begin, engine idle and the
// event OR), so the top is wiring only.
module bsq_plane_port
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned ListAddrW = $clog2(list_bank_depth(Cfg))
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Neighborhood reads
    input  logic                                       predecoder_nbr_valid_i,
    input  vp_nbr_req_t                                predecoder_nbr_req_i,
    input  logic                                       growth_nbr_valid_i,
    input  vp_nbr_req_t                                growth_nbr_req_i,
    input  logic                                       peeler_nbr_valid_i,
    input  vp_nbr_req_t                                peeler_nbr_req_i,
    output logic                                       plane_nbr_valid_o,
    output vp_nbr_req_t                                plane_nbr_req_o,
    input  logic                                       plane_rsp_valid_i,
    output logic                                       predecoder_rsp_valid_o,
    output logic                                       growth_rsp_valid_o,
    output logic                                       peeler_rsp_valid_o,
    // Field writes and aux requests
    input  logic                                       growth_wr_valid_i,
    input  vp_wr_t                                     growth_wr_i,
    input  logic                                       peeler_wr_valid_i,
    input  vp_wr_t                                     peeler_wr_i,
    output logic                                       plane_wr_valid_o,
    output vp_wr_t                                     plane_wr_o,
    input  logic                                       growth_aux_valid_i,
    input  vp_aux_req_t                                growth_aux_req_i,
    input  logic                                       peeler_aux_valid_i,
    input  vp_aux_req_t                                peeler_aux_req_i,
    output logic                                       plane_aux_valid_o,
    output vp_aux_req_t                                plane_aux_req_o,
    // List banks
    input  logic                                       peel_active_i,
    input  logic        [ListBanks-1:0]                growth_list_rd_en_i,
    input  logic        [ListBanks-1:0][ListAddrW-1:0] growth_list_rd_addr_i,
    input  logic        [ListBanks-1:0]                growth_list_wr_en_i,
    input  logic        [ListBanks-1:0][ListAddrW-1:0] growth_list_wr_addr_i,
    input  logic        [ListBanks-1:0][ListWordW-1:0] growth_list_wr_data_i,
    input  logic        [ListBanks-1:0][ListWordW-1:0] growth_list_wr_mask_i,
    input  logic        [ListBanks-1:0]                peeler_list_rd_en_i,
    input  logic        [ListBanks-1:0][ListAddrW-1:0] peeler_list_rd_addr_i,
    input  logic        [ListBanks-1:0]                peeler_list_wr_en_i,
    input  logic        [ListBanks-1:0][ListAddrW-1:0] peeler_list_wr_addr_i,
    input  logic        [ListBanks-1:0][ListWordW-1:0] peeler_list_wr_data_i,
    input  logic        [ListBanks-1:0][ListWordW-1:0] peeler_list_wr_mask_i,
    output logic        [ListBanks-1:0]                plane_list_rd_en_o,
    output logic        [ListBanks-1:0][ListAddrW-1:0] plane_list_rd_addr_o,
    output logic        [ListBanks-1:0]                plane_list_wr_en_o,
    output logic        [ListBanks-1:0][ListAddrW-1:0] plane_list_wr_addr_o,
    output logic        [ListBanks-1:0][ListWordW-1:0] plane_list_wr_data_o,
    output logic        [ListBanks-1:0][ListWordW-1:0] plane_list_wr_mask_o,
    // Erasure queries
    input  logic                                       growth_ers_q_valid_i,
    input  ers_query_t                                 growth_ers_q_i,
    input  logic                                       peeler_ers_q_valid_i,
    input  ers_query_t                                 peeler_ers_q_i,
    output logic                                       store_ers_q_valid_o,
    output ers_query_t                                 store_ers_q_o,
    // Clear sweep and load items
    input  logic                                       peeler_done_i,
    input  logic                                       growth_sweep_i,
    output logic                                       plane_sweep_start_o,
    input  logic        [     LayerW:0]                clear_layers_i,
    input  logic                                       item_valid_i,
    output logic                                       item_ready_o,
    input  logic        [   LayerW-1:0]                item_layer_i,
    output logic                                       growth_item_valid_o,
    input  logic                                       growth_item_ready_i,
    // Round begin from the ingress
    input  logic                                       begin_valid_i,
    input  logic                                       begin_ready_i,
    output logic                                       store_begin_valid_o,
    // Engine idle
    input  logic                                       init_done_i,
    input  logic                                       store_idle_i,
    input  logic                                       predecoder_idle_i,
    input  logic                                       extractor_idle_i,
    input  logic                                       growth_idle_i,
    input  logic                                       peeler_idle_i,
    input  logic                                       frame_idle_i,
    output logic                                       engine_idle_o,
    // Events to the registers
    input  event_t                                     ingress_event_i,
    input  event_t                                     controller_event_i,
    input  event_t                                     extractor_event_i,
    input  event_t                                     growth_event_i,
    input  event_t                                     frame_event_i,
    output event_t                                     register_event_o
);

  logic [VpNbrLatency-1:0][2:0] nbr_owner_q;
  logic                         item_clear;

  // The predecoder takes any answer whose epoch bit matches its own, so an
  // answer must reach only the client that asked VpNbrLatency cycles earlier.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) nbr_owner_q <= '0;
    else
      nbr_owner_q <= {
        nbr_owner_q[VpNbrLatency-2:0],
        {peeler_nbr_valid_i, growth_nbr_valid_i, predecoder_nbr_valid_i}
      };
  end

  assign predecoder_rsp_valid_o = plane_rsp_valid_i && nbr_owner_q[VpNbrLatency-1][0];
  assign growth_rsp_valid_o = plane_rsp_valid_i && nbr_owner_q[VpNbrLatency-1][1];
  assign peeler_rsp_valid_o = plane_rsp_valid_i && nbr_owner_q[VpNbrLatency-1][2];

  // Requests merged by valid
  assign plane_nbr_valid_o = predecoder_nbr_valid_i || growth_nbr_valid_i || peeler_nbr_valid_i;
  assign plane_nbr_req_o = (predecoder_nbr_valid_i ? predecoder_nbr_req_i : '0) |
      (growth_nbr_valid_i ? growth_nbr_req_i : '0) | (peeler_nbr_valid_i ? peeler_nbr_req_i : '0);
  assign plane_wr_valid_o = growth_wr_valid_i || peeler_wr_valid_i;
  assign plane_wr_o = (growth_wr_valid_i ? growth_wr_i : '0) |
      (peeler_wr_valid_i ? peeler_wr_i : '0);
  assign plane_aux_valid_o = growth_aux_valid_i || peeler_aux_valid_i;
  assign plane_aux_req_o = (growth_aux_valid_i ? growth_aux_req_i : '0) |
      (peeler_aux_valid_i ? peeler_aux_req_i : '0);

  // List banks and erasure queries follow the peeler while it runs
  always_comb begin
    for (int bank = 0; bank < ListBanks; bank++) begin
      plane_list_rd_en_o[bank] = peel_active_i ? peeler_list_rd_en_i[bank] :
          growth_list_rd_en_i[bank];
      plane_list_rd_addr_o[bank] = peel_active_i ? peeler_list_rd_addr_i[bank] :
          growth_list_rd_addr_i[bank];
      plane_list_wr_en_o[bank] = peel_active_i ? peeler_list_wr_en_i[bank] :
          growth_list_wr_en_i[bank];
      plane_list_wr_addr_o[bank] = peel_active_i ? peeler_list_wr_addr_i[bank] :
          growth_list_wr_addr_i[bank];
      plane_list_wr_data_o[bank] = peel_active_i ? peeler_list_wr_data_i[bank] :
          growth_list_wr_data_i[bank];
      plane_list_wr_mask_o[bank] = peel_active_i ? peeler_list_wr_mask_i[bank] :
          growth_list_wr_mask_i[bank];
    end
  end

  assign store_ers_q_valid_o = peel_active_i ? peeler_ers_q_valid_i : growth_ers_q_valid_i;
  assign store_ers_q_o = peel_active_i ? peeler_ers_q_i : growth_ers_q_i;

  // The next window starts while the sweep runs, and a load item waits until
  // the sweep has cleared its layer. The predecoder, the labels and the
  // growth only touch layers the load has passed.
  assign plane_sweep_start_o = peeler_done_i || growth_sweep_i;
  assign item_clear = {1'b0, item_layer_i} < clear_layers_i;
  assign growth_item_valid_o = item_valid_i && item_clear;
  assign item_ready_o = growth_item_ready_i && item_clear;

  // Unit handshakes, idle and events
  assign store_begin_valid_o = begin_valid_i && begin_ready_i;
  assign engine_idle_o = init_done_i && store_idle_i && predecoder_idle_i && extractor_idle_i &&
      growth_idle_i && peeler_idle_i && frame_idle_i;

  // The window controller alone raises the busy event
  assign register_event_o = ingress_event_i | controller_event_i | extractor_event_i |
      growth_event_i | frame_event_i;

  // Assertions
`ifndef SYNTHESIS
  a_one_port_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {predecoder_nbr_valid_i, growth_nbr_valid_i, peeler_nbr_valid_i}
  ));
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {growth_wr_valid_i, peeler_wr_valid_i}
  ));
  a_one_aux_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {growth_aux_valid_i, peeler_aux_valid_i}
  ));
  a_peel_while_growing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) peel_active_i |-> growth_idle_i);
`endif

endmodule
