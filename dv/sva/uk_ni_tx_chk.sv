// Assertions for uk_ni_tx, bound into every instance.
module uk_ni_tx_chk
  import uk_pkg::*;
  import uk_ni_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic accept_enable_i,

    input logic                 tile_tx_tvalid_i,
    input logic                 tx_tile_tready_o,
    input logic [DataWidth-1:0] tile_tx_tdata_i,
    input logic                 tile_tx_tlast_i,

    input logic                       tx_tile_status_valid_o,
    input logic [StatusCodeWidth-1:0] tx_tile_status_code_o,

    input uk_flit_t              tx_fabric_flit_o,
    input logic                  tx_fabric_exchange_o,
    input logic     [NumVcs-1:0] fabric_tx_credit_i,
    input logic                  fabric_tx_resync_i,

    input logic        rx_tx_ack_req_valid_i,
    input uk_ack_req_t rx_tx_ack_req_i,
    input logic        tx_rx_ack_req_ready_o,

    input logic                                            tx_part_idle_o,
    input logic                                            tx_part_token_request_o,
    input logic                                            tx_part_token_release_o,
    input logic                                            part_tx_token_grant_i,
    input logic                                            mcast_launch,
    input logic                                            mcast_launch_tree,
    input logic           [   NumVcs-1:0][CreditWidth-1:0] credit_q,
    input logic           [   NumVcs-1:0]                  watchdog_reload,
    input logic           [   NumVcs-1:0]                  abort_pending_q,
    input logic                                            data_in_worm,
    input uk_slot_state_e [ NumSlots-1:0]                  slot_state_q,
    input logic                                            slot_allocate,
    input logic           [SlotWidth-1:0]                  slot_free_index,
    input logic                                            launch_valid,
    input logic           [SlotWidth-1:0]                  launch_slot,
    input logic                                            complete_valid,
    input logic           [SlotWidth-1:0]                  complete_slot,

    // Stage-m box waits, link events and previous generation
    input logic           [ GenWidth-1:0]                  fault_tx_gen_i,
    input uk_link_event_t                                  tx_fault_event_o,
    input logic                                            tx_fault_stale_o,
    input logic           [   NumVcs-1:0]                  watchdog_fire,
    input logic                                            ack_grant,
    input logic                                            ack_drop,
    input logic                                            ack_head_wait,
    input logic           [ GenWidth-1:0]                  ack_head_gen,
    input logic                                            own_box_active,
    input logic                                            beat_waiting,
    input logic                                            beat_multicast,
    input logic                                            refuse_valid,
    input uk_status_e                                      refuse_code,
    input logic                                            prep_available_q,
    input logic                                            prep_wait_q,
    input logic                                            head_pick,
    input logic                                            resend_pick,
    input logic                                            copy_pick,
    input logic                                            send_drop_valid,
    input logic                                            copy_drop,
    input logic                                            mcast_switching,
    input logic                                            part_tx_hold_i,
    input logic                                            slot_allocate_hold,

    // Members given up in an earlier multicast
    input logic                                            tree_resync_member,
    input logic                                            mcast_copy_head,
    input logic                                            mcast_copy_unicast,

    // Retry counts
    input logic           [ NumSlots-1:0][ RetryWidth-1:0] slot_retries_q,
    input logic                                            slot_expire_valid,
    input logic           [SlotWidth-1:0]                  slot_expire_slot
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

  localparam logic [NumVcs-1:0][CreditWidth-1:0] FullCredits = {
    CreditWidth'(AckFifoDepth), CreditWidth'(DataFifoDepth)
  };

  // LINK SHADOW
  // Flits the receiver holds or will credit, and worm state on each VC as seen on the link.
  // A watchdog reload or the end of a resync restarts the count from an empty receiver.
  logic [NumVcs-1:0] worm_open_q;
  logic [NumVcs-1:0][CreditWidth:0] owed_q;
  logic resync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (fabric_tx_resync_i || resync_q || watchdog_reload[vc]) begin
          owed_q[vc] <= '0;
        end else begin
          owed_q[vc] <= owed_q[vc] +
              (CreditWidth + 1)'(tx_fabric_flit_o.valid && (tx_fabric_flit_o.vc == 1'(vc))) -
              (CreditWidth + 1)'(fabric_tx_credit_i[vc]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      worm_open_q <= '0;
      resync_q <= 1'b0;
    end else begin
      resync_q <= fabric_tx_resync_i;
      if (tx_fabric_flit_o.valid) begin
        if (tx_fabric_flit_o.head && !tx_fabric_flit_o.tail) begin
          worm_open_q[tx_fabric_flit_o.vc] <= 1'b1;
        end else if (tx_fabric_flit_o.tail) begin
          worm_open_q[tx_fabric_flit_o.vc] <= 1'b0;
        end
      end
    end
  end

  // AXI4-STREAM INGRESS
  a_closed_no_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) !accept_enable_i |-> !tx_tile_tready_o);

  a_tile_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tile_tx_tvalid_i && !tx_tile_tready_o |=>
                   tile_tx_tvalid_i && $stable(
      tile_tx_tdata_i
  ) && $stable(
      tile_tx_tlast_i
  ));

  // ACKNOWLEDGMENT REQUESTS
  a_ack_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   rx_tx_ack_req_valid_i && !tx_rx_ack_req_ready_o |=>
                   rx_tx_ack_req_valid_i && $stable(
      rx_tx_ack_req_i
  ));

  // CREDITS
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_vc
    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) credit_q[vc] <= FullCredits[vc]);

    // Sender credits, flits on the link and flits not yet credited add up to the depth
    a_credit_conservation :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                     !fabric_tx_resync_i && !resync_q && !$past(
        watchdog_reload[vc]
    ) |-> (CreditWidth + 1)'(credit_q[vc]) + owed_q[vc] +
        (CreditWidth + 1)'(tx_fabric_flit_o.valid && (tx_fabric_flit_o.vc == 1'(vc))) ==
        (CreditWidth + 1)'(FullCredits[vc]));

    // A flit on the link used a credit held in the cycle before
    a_send_with_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                     tx_fabric_flit_o.valid && (tx_fabric_flit_o.vc == 1'(vc)) |->
                     $past(
        credit_q[vc]
    ) != '0);
  end

  a_resync_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) $past(
      fabric_tx_resync_i
  ) |-> !tx_fabric_flit_o.valid);

  a_resync_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) $past(
      fabric_tx_resync_i
  ) |-> credit_q == '0);

  // WORM FRAMING
  a_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   !tx_fabric_flit_o.valid |-> tx_fabric_flit_o == '0);

  a_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid |->
                   (tx_fabric_flit_o.frame_parity == frame_parity(
      tx_fabric_flit_o.vc, tx_fabric_flit_o.head, tx_fabric_flit_o.tail, tx_fabric_flit_o.poison
  )) && (tx_fabric_flit_o.data_parity == odd_parity32(
      tx_fabric_flit_o.data
  )));

  a_head_outside_worm :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid && tx_fabric_flit_o.head |->
                   !worm_open_q[tx_fabric_flit_o.vc]);

  // A body needs an open worm. A lone tail is the watchdog's aborted tail and carries poison.
  a_body_inside_worm :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid && !tx_fabric_flit_o.head |->
                   worm_open_q[tx_fabric_flit_o.vc] ||
                   (tx_fabric_flit_o.tail && tx_fabric_flit_o.poison));

  a_ack_single_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid && (tx_fabric_flit_o.vc == 1'(VcAck)) &&
                   tx_fabric_flit_o.head |-> tx_fabric_flit_o.tail);

  // SLOT OWNERSHIP
  a_allocate_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   slot_allocate |-> slot_state_q[slot_free_index] == SLOT_FREE);

  a_launch_reserved_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   launch_valid |-> slot_state_q[launch_slot] == SLOT_RESERVED);

  a_complete_sending_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   complete_valid |-> slot_state_q[complete_slot] == SLOT_SENDING);

  // At most one slot is sent from the ingress at a time
  logic [NumSlots-1:0] slot_sending;

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      slot_sending[k] = (slot_state_q[k] == SLOT_SENDING);
    end
  end

  a_one_sending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) $onehot0(slot_sending));

  // MULTICAST TOKEN
  // A tree is open from its head to the release that its tail gives
  logic tree_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_open_q <= 1'b0;
    end else if (mcast_launch_tree) begin
      tree_open_q <= 1'b1;
    end else if (tx_part_token_release_o) begin
      tree_open_q <= 1'b0;
    end
  end

  a_tree_with_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   mcast_launch_tree |-> tx_part_token_request_o && part_tx_token_grant_i);

  a_release_with_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_part_token_release_o && tree_open_q |->
                   tx_fabric_flit_o.valid && tx_fabric_flit_o.tail &&
                   (tx_fabric_flit_o.vc == 1'(VcData)));

  a_release_without_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_part_token_release_o && !tree_open_q |->
                   $past((refuse_valid && beat_multicast) || (mcast_launch && !mcast_launch_tree)));

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_part_token_request_o |=> tx_part_token_request_o || tx_part_token_release_o);

  // A head that leaves without a tree takes its request with it
  a_refuse_withdraws :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   refuse_valid && beat_multicast |=> !tx_part_token_request_o);

  a_copies_only_withdraws :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   mcast_launch && !mcast_launch_tree |=> !tx_part_token_request_o);

  // The arbiter sees a request a cycle late, so none rises straight after a release
  a_no_request_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_part_token_release_o |=> !tx_part_token_request_o);

  // STATUS PORT
  a_status_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_tile_status_valid_o |-> tx_tile_status_code_o != STATUS_NONE);

  uk_header_t link_header;

  assign link_header = uk_header_t'(tx_fabric_flit_o.data);

  // STAGE-M BOX WAITS
  // A unicast that waits for a stage-m box leaves only on a path chosen with the box in, and
  // only a label or a purged link refuses or drops a pair.
  a_waiting_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   launch_valid && beat_waiting && !beat_multicast |-> head_pick && prep_available_q);

  a_refuse_not_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   refuse_valid && (refuse_code == STATUS_UNREACHABLE) |->
                   beat_multicast ? !beat_waiting : (!beat_waiting || (head_pick && !prep_wait_q)));

  a_resend_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   (resend_pick || copy_pick) && prep_wait_q |-> !send_drop_valid && !copy_drop);

  a_tree_not_switching :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   mcast_launch_tree |-> !mcast_switching);

  // A held acknowledgment leaves only through the switched-in box in its own generation
  a_ack_wait_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   ack_grant && ack_head_wait |-> own_box_active && (ack_head_gen == fault_tx_gen_i));

  a_ack_drop_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   ack_drop |-> (ack_head_gen != fault_tx_gen_i) && !ack_grant);

  // GIVEN-UP MEMBERS
  // A member whose mirror is not trusted gets no tree and a unicast copy with resync
  a_tree_trusted_members :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   mcast_launch_tree |-> !tree_resync_member);

  a_copy_unicast_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   mcast_copy_head |=> tx_fabric_flit_o.valid && tx_fabric_flit_o.head &&
                   ((link_header.space == SPACE_UNICAST) == $past(mcast_copy_unicast)) &&
                   (link_header.resync == $past(mcast_copy_unicast)));

  // The copy mark is the top sequence bit, which other unicast heads leave clear
  logic copy_head_q;
  logic copy_unicast_q;

  always_ff @(posedge clk_i) begin
    copy_head_q <= mcast_copy_head;
    copy_unicast_q <= mcast_copy_head && mcast_copy_unicast;
  end

  a_copy_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   copy_unicast_q |-> link_header.seq[SeqWidth-1]);

  a_unicast_seq_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid && tx_fabric_flit_o.head &&
                   (tx_fabric_flit_o.vc == 1'(VcData)) && (link_header.space == SPACE_UNICAST) &&
                   !copy_head_q |-> link_header.seq[SeqWidth-1:UniSeqWidth] == '0);

  // RETRY COUNTS
  // Only an expiry of the slot's own timer raises its count
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_retry
    logic expired_q;

    always_ff @(posedge clk_i) begin
      expired_q <= slot_expire_valid && (slot_expire_slot == SlotWidth'(slot));
    end

    a_retry_own_expiry :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                     slot_retries_q[slot] > $past(slot_retries_q[slot]) |-> expired_q);
  end

  // INJECTION LINK EVENT
  a_watchdog_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fault_event_o.watchdog == $past(|watchdog_fire));

  a_event_watchdog_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   !tx_fault_event_o.parity && !tx_fault_event_o.misroute &&
                   !tx_fault_event_o.overflow);

  // PREVIOUS GENERATION
  // Every data head leaves with the generation current when it was formed. An acknowledgment
  // of the previous generation was counted in the previous-generation bit.
  a_head_current_gen :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid && tx_fabric_flit_o.head &&
                   (tx_fabric_flit_o.vc == 1'(VcData)) |-> link_header.gen == $past(fault_tx_gen_i));

  a_stale_ack_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid && (tx_fabric_flit_o.vc == 1'(VcAck)) &&
                   tx_fabric_flit_o.head && (link_header.gen == $past(fault_tx_gen_i) - 1'b1) |->
                   tx_fault_stale_o);

  // PARTITION HOLD
  a_hold_no_new_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   part_tx_hold_i |-> !slot_allocate_hold);

  a_idle_means_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) tx_part_idle_o |-> !data_in_worm);

  // Idle only with every injection credit home and no aborted tail due, and nothing follows
  a_idle_link_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_part_idle_o |-> (owed_q == '0) && !tx_fabric_flit_o.valid &&
                   (abort_pending_q == '0));

  a_idle_then_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_part_idle_o |=> !tx_fabric_flit_o.valid && !tx_fabric_exchange_o);

  // EXCHANGE PATH
  // Every flit of a worm with the path bit leaves while the flag is high, tail included.
  logic exchange_worm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exchange_worm_q <= 1'b0;
    end else if (tx_fabric_flit_o.valid && (tx_fabric_flit_o.vc == 1'(VcData))) begin
      if (tx_fabric_flit_o.head) begin
        exchange_worm_q <= link_header.path && !tx_fabric_flit_o.tail;
      end else if (tx_fabric_flit_o.tail) begin
        exchange_worm_q <= 1'b0;
      end
    end
  end

  a_exchange_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid && tx_fabric_flit_o.head && link_header.path |->
                   tx_fabric_exchange_o);

  a_exchange_worm :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
                   tx_fabric_flit_o.valid && (tx_fabric_flit_o.vc == 1'(VcData)) &&
                   !tx_fabric_flit_o.head && exchange_worm_q |-> tx_fabric_exchange_o);

endmodule

// A hierarchical simulation build compiles this unit as a block of its own. The parent's
// pass sees only the block's ports, so the bind is left to the block's pass.
`ifndef UK_HIER_PARENT
bind uk_ni_tx uk_ni_tx_chk u_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .accept_enable_i        (accept_enable_i),
    .tile_tx_tvalid_i       (tile_tx_tvalid_i),
    .tx_tile_tready_o       (tx_tile_tready_o),
    .tile_tx_tdata_i        (tile_tx_tdata_i),
    .tile_tx_tlast_i        (tile_tx_tlast_i),
    .tx_tile_status_valid_o (tx_tile_status_valid_o),
    .tx_tile_status_code_o  (tx_tile_status_code_o),
    .tx_fabric_flit_o       (tx_fabric_flit_o),
    .tx_fabric_exchange_o   (tx_fabric_exchange_o),
    .fabric_tx_credit_i     (fabric_tx_rsp_i.credit),
    .fabric_tx_resync_i     (fabric_tx_resync_i),
    .rx_tx_ack_req_valid_i  (rx_tx_ack_req_valid_i),
    .rx_tx_ack_req_i        (rx_tx_ack_req_i),
    .tx_rx_ack_req_ready_o  (tx_rx_ack_req_ready_o),
    .tx_part_idle_o         (tx_part_idle_o),
    .tx_part_token_request_o(tx_part_token_request_o),
    .tx_part_token_release_o(tx_part_token_release_o),
    .part_tx_token_grant_i  (part_tx_token_grant_i),
    .mcast_launch           (mcast_launch),
    .mcast_launch_tree      (mcast_launch_tree),
    .credit_q               (u_link.credit_q),
    .watchdog_reload        (u_link.watchdog_reload),
    .abort_pending_q        (u_link.abort_pending_q),
    .data_in_worm           (data_in_worm),
    .slot_state_q           (u_slots.state_q),
    .slot_allocate          (slot_allocate),
    .slot_free_index        (slot_free_index),
    .launch_valid           (launch_valid),
    .launch_slot            (launch_slot),
    .complete_valid         (complete_valid),
    .complete_slot          (complete_slot),
    .fault_tx_gen_i         (fault_tx_gen_i),
    .tx_fault_event_o       (tx_fault_event_o),
    .tx_fault_stale_o       (tx_fault_stale_o),
    .watchdog_fire          (u_link.watchdog_fire),
    .ack_grant              (u_link.ack_grant),
    .ack_drop               (u_link.ack_drop),
    .ack_head_wait          (u_link.ack_head_wait),
    .ack_head_gen           (u_link.ack_head.gen),
    .own_box_active         (own_box_active),
    .beat_waiting           (beat.waiting),
    .beat_multicast         (beat.multicast),
    .refuse_valid           (refuse_valid),
    .refuse_code            (refuse_code),
    .prep_available_q       (u_send.prep_available_q),
    .prep_wait_q            (u_send.prep_wait_q),
    .head_pick              (u_send.head_pick),
    .resend_pick            (u_send.resend_pick),
    .copy_pick              (u_send.copy_pick),
    .send_drop_valid        (u_send.drop_valid),
    .copy_drop              (u_send.mcast_copy_drop_o),
    .mcast_switching        (mcast_switching),
    .part_tx_hold_i         (part_tx_hold_i),
    .slot_allocate_hold     (slot_allocate),
    .tree_resync_member     ((u_mcast.launch_members & u_mcast.resync_member_q) != '0),
    .mcast_copy_head        (mcast_copy_head),
    .mcast_copy_unicast     (mcast_copy_unicast),
    .slot_retries_q         (u_slots.retries_q),
    .slot_expire_valid      (u_slots.expire_valid),
    .slot_expire_slot       (u_slots.expire_slot)
);
`endif
