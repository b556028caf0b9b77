// Assertions for the network interface receiver, bound into every uk_ni_rx.
module uk_ni_rx_chk
  import uk_pkg::*;
#(
    parameter int unsigned AckQueueDepth = 4,
    parameter logic [1:0] StateDeliver = 2'd1,
    localparam int unsigned DataCountWidth = $clog2(DataFifoDepth + 1),
    localparam int unsigned AckCountWidth = $clog2(AckFifoDepth + 1),
    localparam int unsigned QueueCountWidth = $clog2(AckQueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input uk_flit_t     fabric_rx_flit_i,
    input uk_link_rsp_t rx_fabric_rsp_o,

    input logic                 rx_tile_tvalid_o,
    input logic                 tile_rx_tready_i,
    input logic [DataWidth-1:0] rx_tile_tdata_o,
    input logic                 rx_tile_tlast_o,
    input logic [AddrWidth-1:0] rx_tile_tid_o,
    input logic [          1:0] rx_tile_tuser_o,

    input logic        rx_tx_ack_rcv_valid_o,
    input logic        rx_tx_ack_req_valid_o,
    input uk_ack_req_t rx_tx_ack_req_o,
    input logic        tx_rx_ack_req_ready_i,

    input logic                          rx_part_idle_o,
    input logic                          rx_part_mcast_present_o,
    input logic           [GenWidth-1:0] fault_rx_gen_i,
    input uk_link_event_t                rx_fault_event_o,
    input logic                          rx_fault_stale_o,

    // INTERNAL
    input logic [                1:0] state_q,
    input logic                       hold_valid_q,
    input logic [ DataCountWidth-1:0] data_count,
    input logic [  AckCountWidth-1:0] ack_count,
    input logic [QueueCountWidth-1:0] ack_queue_count,
    input logic                       ack_queue_overflow,
    input logic                       ack_queue_full,
    input logic                       head_fire,
    input logic                       close_fire,
    input logic                       data_pop,
    input logic                       ack_head_valid,
    input logic                       egress_valid,
    input logic                       egress_fire,
    input logic [      DataWidth-1:0] hold_data_q,
    input logic [      AddrWidth-1:0] packet_source_q,
    input logic                       out_mcast_space_q
);

  // Start-up values before the first reset are no state of the design, so the checks
  // start at the first clock edge seen in reset. The checker's own start-up value is the
  // point of this flag, so it is initialized.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  localparam int unsigned TotalWidth = 32;
  localparam int unsigned PacketBeatWidth = 8;

  default clocking @(posedge clk_i);
  endclocking

  // A local copy keeps the asynchronous reset out of the synchronous disable in lint.
  logic checker_reset;
  assign checker_reset = !rst_ni || !reset_seen;

  default disable iff (checker_reset);

  // EGRESS HANDSHAKE
  a_egress_valid_held :
  assert property (rx_tile_tvalid_o && !tile_rx_tready_i |=> rx_tile_tvalid_o);

  a_egress_payload_stable :
  assert property (rx_tile_tvalid_o && !tile_rx_tready_i |=> $stable(
      rx_tile_tdata_o
  ) && $stable(
      rx_tile_tlast_o
  ) && $stable(
      rx_tile_tid_o
  ) && $stable(
      rx_tile_tuser_o
  ));

  a_egress_known :
  assert property (!$isunknown(
      rx_tile_tvalid_o
  ) && !(rx_tile_tvalid_o && $isunknown(
      {rx_tile_tlast_o, rx_tile_tid_o, rx_tile_tuser_o}
  )));

  // EGRESS FRAMING
  logic                       packet_open_q;
  logic [      AddrWidth-1:0] packet_tid_q;
  logic                       packet_mcast_q;
  logic [PacketBeatWidth-1:0] packet_beats_q;
  logic                       tile_fire;

  assign tile_fire = rx_tile_tvalid_o && tile_rx_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_open_q  <= 1'b0;
      packet_tid_q   <= '0;
      packet_mcast_q <= 1'b0;
      packet_beats_q <= '0;
    end else if (tile_fire) begin
      packet_open_q  <= !rx_tile_tlast_o;
      packet_tid_q   <= rx_tile_tid_o;
      packet_mcast_q <= rx_tile_tuser_o[1];
      packet_beats_q <= rx_tile_tlast_o ? '0 : packet_beats_q + 1'b1;
    end
  end

  a_error_on_last_only :
  assert property (rx_tile_tvalid_o && rx_tile_tuser_o[0] |-> rx_tile_tlast_o);

  a_packet_contiguous :
  assert property (packet_open_q && rx_tile_tvalid_o |->
      rx_tile_tid_o == packet_tid_q && rx_tile_tuser_o[1] == packet_mcast_q);

  // A packet that has started at the tile is either waiting in the egress register or
  // has its next word in the hold register.
  a_open_packet_delivering :
  assert property (packet_open_q |-> rx_tile_tvalid_o || (state_q == StateDeliver && hold_valid_q));

  a_beat_only_when_delivering :
  assert property (egress_valid |-> state_q == StateDeliver && hold_valid_q);

  // EGRESS REGISTER
  // The beat taken from the hold register is presented whole in the next cycle, so tdata
  // and tid stay aligned with tvalid, tlast and tuser.
  a_egress_from_register :
  assert property (egress_fire |=> rx_tile_tvalid_o && rx_tile_tdata_o == $past(
      hold_data_q
  ) && rx_tile_tid_o == $past(
      packet_source_q
  ));

  a_egress_register_holds :
  assert property (rx_tile_tvalid_o && !tile_rx_tready_i |-> !egress_fire);

  a_egress_refills :
  assert property (!egress_fire && (tile_fire || !rx_tile_tvalid_o) |=> !rx_tile_tvalid_o);

  // A packet longer than the specification's limit must end with the error flag.
  a_overlength_flagged :
  assert property (rx_tile_tvalid_o && rx_tile_tlast_o &&
      packet_beats_q >= PacketBeatWidth'(MaxPayloadBeats) |-> rx_tile_tuser_o[0]);

  // FIFO AND QUEUE BOUNDS
  a_data_fifo_bound :
  assert property (data_count <= DataCountWidth'(DataFifoDepth));
  a_ack_fifo_bound :
  assert property (ack_count <= AckCountWidth'(AckFifoDepth));
  a_ack_queue_bound :
  assert property (ack_queue_count <= QueueCountWidth'(AckQueueDepth));
  a_ack_queue_no_overflow :
  assert property (!ack_queue_overflow);

  // A header decision or a packet close can queue an answer, so neither happens while full.
  a_no_answer_when_full :
  assert property (ack_queue_full |-> !head_fire && !close_fire);

  a_ack_req_held :
  assert property (rx_tx_ack_req_valid_o && !tx_rx_ack_req_ready_i |=>
      rx_tx_ack_req_valid_o && $stable(
      rx_tx_ack_req_o
  ));

  // CREDITS
  // Flits accepted minus credits returned must equal the FIFO occupancy on both VCs.
  logic                  link_frame_ok;
  logic [TotalWidth-1:0] data_accepted_q;
  logic [TotalWidth-1:0] data_credits_q;
  logic [TotalWidth-1:0] ack_accepted_q;
  logic [TotalWidth-1:0] ack_credits_q;
  logic                  data_accept;
  logic                  ack_accept;

  assign link_frame_ok = (frame_parity(
      fabric_rx_flit_i.vc, fabric_rx_flit_i.head, fabric_rx_flit_i.tail, fabric_rx_flit_i.poison
  ) == fabric_rx_flit_i.frame_parity);
  assign data_accept = fabric_rx_flit_i.valid && link_frame_ok &&
      fabric_rx_flit_i.vc == 1'(VcData) && data_count < DataCountWidth'(DataFifoDepth);
  assign ack_accept = fabric_rx_flit_i.valid && link_frame_ok &&
      fabric_rx_flit_i.vc == 1'(VcAck) && ack_count < AckCountWidth'(AckFifoDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_accepted_q <= '0;
      data_credits_q  <= '0;
      ack_accepted_q  <= '0;
      ack_credits_q   <= '0;
    end else begin
      data_accepted_q <= data_accepted_q + TotalWidth'(data_accept);
      data_credits_q  <= data_credits_q + TotalWidth'(rx_fabric_rsp_o.credit[VcData]);
      ack_accepted_q  <= ack_accepted_q + TotalWidth'(ack_accept);
      ack_credits_q   <= ack_credits_q + TotalWidth'(rx_fabric_rsp_o.credit[VcAck]);
    end
  end

  a_data_credit_conservation :
  assert property (data_accepted_q - data_credits_q -
      TotalWidth'(rx_fabric_rsp_o.credit[VcData]) == TotalWidth'(data_count));

  a_ack_credit_conservation :
  assert property (ack_accepted_q - ack_credits_q -
      TotalWidth'(rx_fabric_rsp_o.credit[VcAck]) == TotalWidth'(ack_count));

  a_empty_matches :
  assert property (rx_fabric_rsp_o.empty[VcData] == (data_count == '0) &&
      rx_fabric_rsp_o.empty[VcAck] == (ack_count == '0));

  a_ack_vc_never_blocked :
  assert property (!rx_fabric_rsp_o.blocked[VcAck]);

  a_ack_rcv_from_fifo :
  assert property (rx_tx_ack_rcv_valid_o |-> ack_count != '0);

  // STATUS AND EVENTS
  logic link_data_ok;
  logic unused_misroute;

  assign link_data_ok = (odd_parity32(fabric_rx_flit_i.data) == fabric_rx_flit_i.data_parity);
  assign unused_misroute = rx_fault_event_o.misroute;

  a_parity_event :
  assert property (rx_fault_event_o.parity == $past(
      fabric_rx_flit_i.valid && !(link_frame_ok && link_data_ok)
  ));

  a_no_watchdog_event :
  assert property (!rx_fault_event_o.watchdog);

  // One overflow pulse for every flit that found its FIFO full.
  a_overflow_event :
  assert property (rx_fault_event_o.overflow == $past(
      fabric_rx_flit_i.valid && link_frame_ok &&
      ((fabric_rx_flit_i.vc == 1'(VcData)) ? (data_count == DataCountWidth'(DataFifoDepth)) :
                                             (ack_count == AckCountWidth'(AckFifoDepth)))
  ));

  // PREVIOUS-GENERATION HEADS
  // Shadow copies of both FIFOs keep the head bit and generation field of every entry.
  localparam int unsigned DataPtrWidth = $clog2(DataFifoDepth);
  localparam int unsigned AckPtrWidth = $clog2(AckFifoDepth);

  logic [DataFifoDepth-1:0]               shadow_data_head_q;
  logic [DataFifoDepth-1:0][GenWidth-1:0] shadow_data_gen_q;
  logic [ DataPtrWidth-1:0]               shadow_data_read_q;
  logic [ DataPtrWidth-1:0]               shadow_data_write_q;
  logic [ AckFifoDepth-1:0]               shadow_ack_head_q;
  logic [ AckFifoDepth-1:0][GenWidth-1:0] shadow_ack_gen_q;
  logic [  AckPtrWidth-1:0]               shadow_ack_read_q;
  logic [  AckPtrWidth-1:0]               shadow_ack_write_q;
  logic                                   shadow_stale;
  logic [     GenWidth-1:0]               previous_gen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_data_head_q  <= '0;
      shadow_data_gen_q   <= '0;
      shadow_data_read_q  <= '0;
      shadow_data_write_q <= '0;
      shadow_ack_head_q   <= '0;
      shadow_ack_gen_q    <= '0;
      shadow_ack_read_q   <= '0;
      shadow_ack_write_q  <= '0;
    end else begin
      if (data_pop && data_count != '0) begin
        shadow_data_head_q[shadow_data_read_q] <= 1'b0;
        shadow_data_read_q <= shadow_data_read_q + 1'b1;
      end
      if (data_accept) begin
        shadow_data_head_q[shadow_data_write_q] <= fabric_rx_flit_i.head;
        shadow_data_gen_q[shadow_data_write_q] <= fabric_rx_flit_i.data[GenWidth-1:0];
        shadow_data_write_q <= shadow_data_write_q + 1'b1;
      end
      if (ack_head_valid) begin
        shadow_ack_head_q[shadow_ack_read_q] <= 1'b0;
        shadow_ack_read_q <= shadow_ack_read_q + 1'b1;
      end
      if (ack_accept) begin
        shadow_ack_head_q[shadow_ack_write_q] <= fabric_rx_flit_i.head;
        shadow_ack_gen_q[shadow_ack_write_q] <= fabric_rx_flit_i.data[GenWidth-1:0];
        shadow_ack_write_q <= shadow_ack_write_q + 1'b1;
      end
    end
  end

  assign previous_gen = fault_rx_gen_i - 1'b1;

  always_comb begin
    shadow_stale = 1'b0;
    for (int entry = 0; entry < int'(DataFifoDepth); entry++) begin
      shadow_stale |= shadow_data_head_q[entry] && (shadow_data_gen_q[entry] == previous_gen);
    end
    for (int entry = 0; entry < int'(AckFifoDepth); entry++) begin
      shadow_stale |= shadow_ack_head_q[entry] && (shadow_ack_gen_q[entry] == previous_gen);
    end
  end

  a_stale_matches :
  assert property (rx_fault_stale_o == shadow_stale);

  c_stale :
  cover property (rx_fault_stale_o);
  c_overflow :
  cover property (rx_fault_event_o.overflow);

  a_idle_means_quiet :
  assert property (rx_part_idle_o |-> !rx_tile_tvalid_o && !rx_tx_ack_req_valid_o);

  // A multicast copy sent in the unicast space needs no token, so it is not counted as present
  a_mcast_beat_present :
  assert property (rx_tile_tvalid_o && out_mcast_space_q |-> rx_part_mcast_present_o);

  a_mcast_space_flagged :
  assert property (rx_tile_tvalid_o && out_mcast_space_q |-> rx_tile_tuser_o[1]);

  // COVERAGE
  c_error_beat :
  cover property (egress_fire && rx_tile_tlast_o && rx_tile_tuser_o[0]);
  c_good_mcast_beat :
  cover property (egress_fire && rx_tile_tlast_o && rx_tile_tuser_o[1]);
  c_queue_full_stall :
  cover property (ack_queue_full && state_q != StateDeliver);
  c_egress_stall :
  cover property (rx_tile_tvalid_o && !tile_rx_tready_i);

endmodule

// A hierarchical simulation build compiles this unit as a block of its own. The parent's
// pass sees only the block's ports, so the bind is left to the block's pass.
`ifndef UK_HIER_PARENT
// The state is an enum inside the receiver, so it is connected by name with a cast.
bind uk_ni_rx uk_ni_rx_chk #(
    .AckQueueDepth(AckQueueDepth),
    .StateDeliver (RxDeliver)
) u_ni_rx_chk (
    .state_q(2'(state_q)),
    .*
);
`endif
