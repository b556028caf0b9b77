// Network interface transmitter of one port.
module uk_ni_tx
  import uk_pkg::*;
  import uk_ni_tx_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AddrWidth-1:0] port_index_i,  // own port number, tied to a constant
    input logic accept_enable_i,

    input  logic                 tile_tx_tvalid_i,
    output logic                 tx_tile_tready_o,
    input  logic [DataWidth-1:0] tile_tx_tdata_i,
    input  logic                 tile_tx_tlast_i,
    input  logic [AddrWidth-1:0] tile_tx_tdest_i,
    input  logic [AddrWidth-1:0] tile_tx_tuser_i,

    output logic                       tx_tile_status_valid_o,
    output logic [StatusCodeWidth-1:0] tx_tile_status_code_o,
    output logic [      AddrWidth-1:0] tx_tile_status_dest_o,

    output uk_flit_t                  tx_fabric_flit_o,
    output logic                      tx_fabric_exchange_o,  // head bound for the exchange
    input  uk_link_rsp_t              fabric_tx_rsp_i,
    input  logic         [NumVcs-1:0] fabric_tx_hold_i,
    input  logic                      fabric_tx_resync_i,

    input  logic        rx_tx_ack_rcv_valid_i,
    input  uk_ack_rcv_t rx_tx_ack_rcv_i,
    input  logic        rx_tx_ack_req_valid_i,
    input  uk_ack_req_t rx_tx_ack_req_i,
    output logic        tx_rx_ack_req_ready_o,

    input  logic [AddrWidth-1:0] part_tx_free_mask_i,
    input  logic                 part_tx_hold_i,
    output logic                 tx_part_idle_o,
    output logic                 tx_part_token_request_o,
    output logic                 tx_part_token_release_o,
    input  logic                 part_tx_token_grant_i,

    input uk_label_t [NumLabels-1:0] fault_tx_labels_i,
    input logic [NumBoxes-1:0] fault_tx_stagem_enable_i,
    input logic [NumBoxes-1:0] fault_tx_stage0_bypass_i,
    input logic [LogPorts:0][NumPorts-1:0] fault_tx_purged_i,  // dead links without a label
    input logic [NumBoxes-1:0] fabric_tx_stagem_active_i,
    input logic [GenWidth-1:0] fault_tx_gen_i,
    output uk_link_event_t tx_fault_event_o,  // injection link watchdog
    output logic tx_fault_stale_o,  // acknowledgment of the previous generation queued
    /* verilator lint_off UNUSEDSIGNAL */
    // Fault threshold and leak period belong to the fault manager.
    input uk_cfg_t csr_tx_cfg_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // PURGED LINKS
  uk_tx_purged_t [NumPorts-1:0] purged_forward;
  uk_tx_purged_t [NumPorts-1:0] purged_reverse;

  uk_ni_tx_purge u_purge (
      .port_index_i(port_index_i),
      .purged_i    (fault_tx_purged_i),
      .forward_o   (purged_forward),
      .reverse_o   (purged_reverse)
  );

  // PATH SELECTION
  // A new packet's path is chosen from tile_tx_tdest_i as its first beat arrives. The next
  // resend or copy has its own pair, and acknowledgments theirs.
  logic                 ingress_path;
  logic                 ingress_forward_available;
  logic                 ingress_forward_wait;
  logic                 ingress_reverse_available;
  logic                 ingress_reverse_wait;
  logic                 ingress_reverse_path_unused;
  logic                 ingress_available;
  logic                 ingress_wait;
  logic [AddrWidth-1:0] prep_dest;
  logic                 prep_path;
  logic                 prep_forward_available;
  logic                 prep_forward_wait;
  logic                 prep_reverse_available;
  logic                 prep_reverse_wait;
  logic                 prep_reverse_path_unused;
  logic                 prep_available;
  logic                 prep_wait;
  logic [AddrWidth-1:0] ack_path_dest;
  logic                 ack_path;
  logic                 ack_path_available;
  logic                 ack_path_wait;
  logic                 own_box_active;

  uk_ni_tx_path u_ingress_path (
      .source_i       (port_index_i),
      .dest_i         (tile_tx_tdest_i),
      .labels_i       (fault_tx_labels_i),
      .stagem_enable_i(fault_tx_stagem_enable_i),
      .stagem_active_i(fabric_tx_stagem_active_i),
      .stage0_bypass_i(fault_tx_stage0_bypass_i),
      .purged_i       (purged_forward[tile_tx_tdest_i[LogPorts-1:0]]),
      .path_o         (ingress_path),
      .available_o    (ingress_forward_available),
      .wait_o         (ingress_forward_wait)
  );

  uk_ni_tx_path u_ingress_reverse_path (
      .source_i       (tile_tx_tdest_i),
      .dest_i         (port_index_i),
      .labels_i       (fault_tx_labels_i),
      .stagem_enable_i(fault_tx_stagem_enable_i),
      .stagem_active_i(fabric_tx_stagem_active_i),
      .stage0_bypass_i(fault_tx_stage0_bypass_i),
      .purged_i       (purged_reverse[tile_tx_tdest_i[LogPorts-1:0]]),
      .path_o         (ingress_reverse_path_unused),
      .available_o    (ingress_reverse_available),
      .wait_o         (ingress_reverse_wait)
  );

  uk_ni_tx_path u_prep_path (
      .source_i       (port_index_i),
      .dest_i         (prep_dest),
      .labels_i       (fault_tx_labels_i),
      .stagem_enable_i(fault_tx_stagem_enable_i),
      .stagem_active_i(fabric_tx_stagem_active_i),
      .stage0_bypass_i(fault_tx_stage0_bypass_i),
      .purged_i       (purged_forward[prep_dest[LogPorts-1:0]]),
      .path_o         (prep_path),
      .available_o    (prep_forward_available),
      .wait_o         (prep_forward_wait)
  );

  uk_ni_tx_path u_prep_reverse_path (
      .source_i       (prep_dest),
      .dest_i         (port_index_i),
      .labels_i       (fault_tx_labels_i),
      .stagem_enable_i(fault_tx_stagem_enable_i),
      .stagem_active_i(fabric_tx_stagem_active_i),
      .stage0_bypass_i(fault_tx_stage0_bypass_i),
      .purged_i       (purged_reverse[prep_dest[LogPorts-1:0]]),
      .path_o         (prep_reverse_path_unused),
      .available_o    (prep_reverse_available),
      .wait_o         (prep_reverse_wait)
  );

  // A pair waits when each direction is available or waits for a stage-m box, and not both
  // are available. Only a pair that the labels cut is unreachable.
  assign ingress_available = ingress_forward_available && ingress_reverse_available;
  assign ingress_wait = !ingress_available &&
      (ingress_forward_available || ingress_forward_wait) &&
      (ingress_reverse_available || ingress_reverse_wait);
  assign prep_available = prep_forward_available && prep_reverse_available;
  assign prep_wait = !prep_available && (prep_forward_available || prep_forward_wait) &&
                     (prep_reverse_available || prep_reverse_wait);

  // An acknowledgment goes out on the path chosen now even when none is clean, because its
  // data packet was already accepted and the source will time out on its own.
  uk_ni_tx_path u_ack_path (
      .source_i       (port_index_i),
      .dest_i         (ack_path_dest),
      .labels_i       (fault_tx_labels_i),
      .stagem_enable_i(fault_tx_stagem_enable_i),
      .stagem_active_i(fabric_tx_stagem_active_i),
      .stage0_bypass_i(fault_tx_stage0_bypass_i),
      .purged_i       (purged_forward[ack_path_dest[LogPorts-1:0]]),
      .path_o         (ack_path),
      .available_o    (ack_path_available),
      .wait_o         (ack_path_wait)
  );

  assign own_box_active = fault_tx_stagem_enable_i[port_index_i[LogPorts-1:1]] &&
                          fabric_tx_stagem_active_i[port_index_i[LogPorts-1:1]];

  // INGRESS
  logic                        slot_free_valid;
  logic        [SlotWidth-1:0] slot_free_index;
  logic                        slot_allocate;
  logic                        beat_pop;
  logic                        beat_valid;
  uk_tx_beat_t                 beat;
  logic                        ingress_busy;

  uk_ni_tx_ingress u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .port_index_i     (port_index_i),
      .accept_enable_i  (accept_enable_i),
      .tile_tx_tvalid_i (tile_tx_tvalid_i),
      .tx_tile_tready_o (tx_tile_tready_o),
      .tile_tx_tdata_i  (tile_tx_tdata_i),
      .tile_tx_tlast_i  (tile_tx_tlast_i),
      .tile_tx_tdest_i  (tile_tx_tdest_i),
      .tile_tx_tuser_i  (tile_tx_tuser_i),
      .part_tx_hold_i   (part_tx_hold_i),
      .free_mask_i      (part_tx_free_mask_i),
      .path_i           (ingress_path),
      .path_available_i (ingress_available),
      .path_wait_i      (ingress_wait),
      .gen_i            (fault_tx_gen_i),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_index_i(slot_free_index),
      .slot_allocate_o  (slot_allocate),
      .beat_pop_i       (beat_pop),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .ingress_busy_o   (ingress_busy)
  );

  // SLOTS
  logic                                                launch_valid;
  logic       [     SlotWidth-1:0]                     launch_slot;
  logic       [     AddrWidth-1:0]                     launch_dest;
  logic                                                refuse_valid;
  logic       [     SlotWidth-1:0]                     refuse_slot;
  logic       [     AddrWidth-1:0]                     refuse_dest;
  uk_status_e                                          refuse_code;
  logic                                                complete_valid;
  logic       [     SlotWidth-1:0]                     complete_slot;
  logic       [BeatCountWidth-1:0]                     complete_length;
  logic                                                abort_valid;
  logic       [     SlotWidth-1:0]                     abort_slot;
  logic                                                resend_head;
  logic                                                resend_done;
  logic       [     SlotWidth-1:0]                     resend_current;
  logic                                                drop_valid;
  logic       [     SlotWidth-1:0]                     drop_slot;
  uk_status_e                                          drop_code;
  logic       [   UniSeqWidth-1:0]                     query_seq;
  logic                                                query_resync;
  logic                                                resend_valid;
  logic       [     SlotWidth-1:0]                     resend_slot;
  logic       [      NumSlots-1:0][     AddrWidth-1:0] slot_dest;
  logic       [      NumSlots-1:0][   UniSeqWidth-1:0] slot_seq;
  logic       [      NumSlots-1:0][BeatCountWidth-1:0] slot_length;
  logic       [      NumSlots-1:0]                     slot_resync;
  logic       [      NumSlots-1:0]                     slot_unicast_in_flight;
  logic                                                slots_all_free;
  logic       [      NumPorts-1:0][   UniSeqWidth-1:0] dest_seq;
  logic       [      NumPorts-1:0]                     seq_advance;
  logic       [      NumPorts-1:0]                     seq_resync;
  logic                                                launch_mcast;
  logic                                                ack_unicast_free;
  logic                                                mcast_complete;
  logic                                                mcast_ready;
  logic       [     SlotWidth-1:0]                     mcast_slot;
  logic                                                mcast_resend;
  logic                                                mcast_dropped;
  logic                                                mcast_report_valid;
  logic       [     AddrWidth-1:0]                     mcast_report_dest;
  logic                                                mcast_report_ready;

  uk_ni_tx_slots u_slots (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .gen_i                   (fault_tx_gen_i),
      .retrans_timeout_i       (csr_tx_cfg_i.retrans_timeout),
      .retry_limit_i           (csr_tx_cfg_i.retry_limit),
      .allocate_i              (slot_allocate),
      .free_valid_o            (slot_free_valid),
      .free_index_o            (slot_free_index),
      .launch_valid_i          (launch_valid),
      .launch_slot_i           (launch_slot),
      .launch_dest_i           (launch_dest),
      .launch_mcast_i          (launch_mcast),
      .refuse_valid_i          (refuse_valid),
      .refuse_slot_i           (refuse_slot),
      .refuse_dest_i           (refuse_dest),
      .refuse_code_i           (refuse_code),
      .complete_valid_i        (complete_valid),
      .complete_slot_i         (complete_slot),
      .complete_length_i       (complete_length),
      .abort_valid_i           (abort_valid),
      .abort_slot_i            (abort_slot),
      .resend_head_i           (resend_head),
      .resend_done_i           (resend_done),
      .resend_current_i        (resend_current),
      .drop_valid_i            (drop_valid),
      .drop_slot_i             (drop_slot),
      .drop_code_i             (drop_code),
      .ack_valid_i             (rx_tx_ack_rcv_valid_i),
      .ack_i                   (rx_tx_ack_rcv_i),
      .ack_unicast_free_o      (ack_unicast_free),
      .mcast_complete_i        (mcast_complete),
      .mcast_ready_o           (mcast_ready),
      .mcast_slot_o            (mcast_slot),
      .mcast_resend_o          (mcast_resend),
      .mcast_dropped_o         (mcast_dropped),
      .mcast_report_valid_i    (mcast_report_valid),
      .mcast_report_dest_i     (mcast_report_dest),
      .mcast_report_ready_o    (mcast_report_ready),
      .query_dest_i            (beat.dest),
      .query_seq_o             (query_seq),
      .query_resync_o          (query_resync),
      .dest_seq_o              (dest_seq),
      .seq_advance_i           (seq_advance),
      .seq_resync_i            (seq_resync),
      .resend_valid_o          (resend_valid),
      .resend_slot_o           (resend_slot),
      .slot_dest_o             (slot_dest),
      .slot_seq_o              (slot_seq),
      .slot_length_o           (slot_length),
      .slot_resync_o           (slot_resync),
      .slot_unicast_in_flight_o(slot_unicast_in_flight),
      .all_free_o              (slots_all_free),
      .status_valid_o          (tx_tile_status_valid_o),
      .status_code_o           (tx_tile_status_code_o),
      .status_dest_o           (tx_tile_status_dest_o)
  );

  // MULTICAST
  logic                 mcast_tree;
  logic                 mcast_member_busy;
  logic                 mcast_switching;
  logic                 mcast_number_valid;
  logic [ SeqWidth-1:0] mcast_free_number;
  logic                 mcast_token_want;
  logic                 mcast_token_cancel;
  logic                 mcast_token_granted;
  logic                 mcast_launch;
  logic                 mcast_launch_tree;
  logic [AddrWidth-1:0] mcast_bcast;
  logic                 mcast_tree_tail;
  logic                 mcast_abort;
  logic                 mcast_copy_head;
  logic                 mcast_copy_drop;
  logic                 mcast_active;
  logic                 mcast_copy_valid;
  logic [AddrWidth-1:0] mcast_copy_dest;
  logic                 mcast_copy_retransmit;
  logic                 mcast_copy_unicast;
  logic [ SeqWidth-1:0] mcast_number;
  logic                 mcast_idle;

  uk_ni_tx_mcast u_mcast (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .port_index_i           (port_index_i),
      .gen_i                  (fault_tx_gen_i),
      .labels_i               (fault_tx_labels_i),
      .stagem_enable_i        (fault_tx_stagem_enable_i),
      .stagem_active_i        (fabric_tx_stagem_active_i),
      .stage0_bypass_i        (fault_tx_stage0_bypass_i),
      .purged_forward_i       (purged_forward),
      .purged_reverse_i       (purged_reverse),
      .head_dest_i            (beat.dest),
      .head_bcast_i           (mcast_bcast),
      .head_tree_o            (mcast_tree),
      .head_member_busy_o     (mcast_member_busy),
      .head_switching_o       (mcast_switching),
      .number_valid_o         (mcast_number_valid),
      .free_number_o          (mcast_free_number),
      .token_want_i           (mcast_token_want),
      .token_cancel_i         (mcast_token_cancel),
      .part_tx_token_grant_i  (part_tx_token_grant_i),
      .token_granted_o        (mcast_token_granted),
      .tx_part_token_request_o(tx_part_token_request_o),
      .tx_part_token_release_o(tx_part_token_release_o),
      .launch_i               (mcast_launch),
      .launch_dest_i          (beat.dest),
      .launch_bcast_i         (mcast_bcast),
      .launch_tree_i          (mcast_launch_tree),
      .tree_tail_i            (mcast_tree_tail),
      .abort_i                (mcast_abort),
      .copy_head_i            (mcast_copy_head),
      .copy_drop_i            (mcast_copy_drop),
      .slot_ready_i           (mcast_ready),
      .slot_resend_i          (mcast_resend),
      .slot_dropped_i         (mcast_dropped),
      .complete_o             (mcast_complete),
      .ack_valid_i            (rx_tx_ack_rcv_valid_i),
      .ack_i                  (rx_tx_ack_rcv_i),
      .ack_unicast_free_i     (ack_unicast_free),
      .active_o               (mcast_active),
      .copy_valid_o           (mcast_copy_valid),
      .copy_dest_o            (mcast_copy_dest),
      .copy_retransmit_o      (mcast_copy_retransmit),
      .copy_unicast_o         (mcast_copy_unicast),
      .dest_seq_i             (dest_seq),
      .seq_advance_o          (seq_advance),
      .seq_resync_o           (seq_resync),
      .number_o               (mcast_number),
      .report_valid_o         (mcast_report_valid),
      .report_dest_o          (mcast_report_dest),
      .report_ready_i         (mcast_report_ready),
      .idle_o                 (mcast_idle)
  );

  // DATA SENDER
  logic     data_valid;
  uk_flit_t data_flit;
  logic     data_grant;
  logic     data_in_worm;
  logic     send_idle;

  uk_ni_tx_send u_send (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .port_index_i            (port_index_i),
      .beat_valid_i            (beat_valid),
      .beat_i                  (beat),
      .beat_pop_o              (beat_pop),
      .gen_i                   (fault_tx_gen_i),
      .hold_i                  (fabric_tx_hold_i[VcData]),
      .prep_dest_o             (prep_dest),
      .prep_path_i             (prep_path),
      .prep_available_i        (prep_available),
      .prep_wait_i             (prep_wait),
      .resend_valid_i          (resend_valid),
      .resend_slot_i           (resend_slot),
      .slot_dest_i             (slot_dest),
      .slot_seq_i              (slot_seq),
      .slot_length_i           (slot_length),
      .slot_resync_i           (slot_resync),
      .slot_unicast_in_flight_i(slot_unicast_in_flight),
      .query_seq_i             (query_seq),
      .query_resync_i          (query_resync),
      .mcast_active_i          (mcast_active),
      .mcast_tree_i            (mcast_tree),
      .mcast_switching_i       (mcast_switching),
      .mcast_member_busy_i     (mcast_member_busy),
      .mcast_number_valid_i    (mcast_number_valid),
      .mcast_free_number_i     (mcast_free_number),
      .mcast_token_granted_i   (mcast_token_granted),
      .mcast_copy_valid_i      (mcast_copy_valid),
      .mcast_copy_dest_i       (mcast_copy_dest),
      .mcast_copy_retransmit_i (mcast_copy_retransmit),
      .mcast_copy_unicast_i    (mcast_copy_unicast),
      .dest_seq_i              (dest_seq),
      .mcast_number_i          (mcast_number),
      .mcast_slot_i            (mcast_slot),
      .mcast_bcast_o           (mcast_bcast),
      .mcast_token_want_o      (mcast_token_want),
      .mcast_token_cancel_o    (mcast_token_cancel),
      .mcast_launch_o          (mcast_launch),
      .mcast_launch_tree_o     (mcast_launch_tree),
      .mcast_tree_tail_o       (mcast_tree_tail),
      .mcast_abort_o           (mcast_abort),
      .mcast_copy_head_o       (mcast_copy_head),
      .mcast_copy_drop_o       (mcast_copy_drop),
      .launch_valid_o          (launch_valid),
      .launch_slot_o           (launch_slot),
      .launch_dest_o           (launch_dest),
      .launch_mcast_o          (launch_mcast),
      .refuse_valid_o          (refuse_valid),
      .refuse_slot_o           (refuse_slot),
      .refuse_dest_o           (refuse_dest),
      .refuse_code_o           (refuse_code),
      .complete_valid_o        (complete_valid),
      .complete_slot_o         (complete_slot),
      .complete_length_o       (complete_length),
      .abort_valid_o           (abort_valid),
      .abort_slot_o            (abort_slot),
      .resend_head_o           (resend_head),
      .resend_done_o           (resend_done),
      .resend_current_o        (resend_current),
      .drop_valid_o            (drop_valid),
      .drop_slot_o             (drop_slot),
      .drop_code_o             (drop_code),
      .flit_valid_o            (data_valid),
      .flit_o                  (data_flit),
      .flit_grant_i            (data_grant),
      .in_worm_o               (data_in_worm),
      .idle_o                  (send_idle)
  );

  // LINK
  logic ack_busy;
  logic ack_stale;
  logic watchdog_event;
  logic link_idle;

  uk_ni_tx_link u_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .port_index_i      (port_index_i),
      .data_valid_i      (data_valid),
      .data_flit_i       (data_flit),
      .data_grant_o      (data_grant),
      .data_in_worm_i    (data_in_worm),
      .ack_req_valid_i   (rx_tx_ack_req_valid_i),
      .ack_req_i         (rx_tx_ack_req_i),
      .ack_req_ready_o   (tx_rx_ack_req_ready_o),
      .ack_dest_o        (ack_path_dest),
      .ack_path_i        (ack_path),
      .ack_wait_i        (ack_path_wait),
      .ack_cut_i         (!ack_path_available && !ack_path_wait),
      .box_active_i      (own_box_active),
      .gen_i             (fault_tx_gen_i),
      .ack_busy_o        (ack_busy),
      .ack_stale_o       (ack_stale),
      .watchdog_limit_i  (csr_tx_cfg_i.watchdog_limit),
      .watchdog_event_o  (watchdog_event),
      .idle_o            (link_idle),
      .exchange_o        (tx_fabric_exchange_o),
      .tx_fabric_flit_o  (tx_fabric_flit_o),
      .fabric_tx_rsp_i   (fabric_tx_rsp_i),
      .fabric_tx_hold_i  (fabric_tx_hold_i),
      .fabric_tx_resync_i(fabric_tx_resync_i)
  );

  // PARTITION CONTROL
  // Every injection credit must be home, or a flit sent under the old masks is still on its way
  assign tx_part_idle_o = slots_all_free && !ack_busy && !ingress_busy && send_idle &&
                          mcast_idle && link_idle;

  // FAULT MANAGER
  // The injection link has no receiver check of its own, so only the watchdog reports. Every
  // data head leaves with the current generation, so only queued acknowledgments can be of the
  // previous one. The bit is registered and rises in the cycle after a bump.
  assign tx_fault_event_o = '{
          parity: 1'b0,
          misroute: 1'b0,
          watchdog: watchdog_event,
          overflow: 1'b0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_fault_stale_o <= 1'b0;
    end else begin
      tx_fault_stale_o <= ack_stale;
    end
  end

endmodule
