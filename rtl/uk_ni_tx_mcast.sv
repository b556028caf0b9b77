// Multicast bookkeeping: number choice, member scan, pending members, copies and token.
module uk_ni_tx_mcast
  import uk_pkg::*;
  import uk_ni_tx_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AddrWidth-1:0] port_index_i,  // own port number, tied to a constant

    input logic          [ GenWidth-1:0] gen_i,
    input uk_label_t     [NumLabels-1:0] labels_i,
    input logic          [ NumBoxes-1:0] stagem_enable_i,
    input logic          [ NumBoxes-1:0] stagem_active_i,
    input logic          [ NumBoxes-1:0] stage0_bypass_i,
    input uk_tx_purged_t [ NumPorts-1:0] purged_forward_i,
    input uk_tx_purged_t [ NumPorts-1:0] purged_reverse_i,

    // Candidate at the ingress queue head
    input  logic [AddrWidth-1:0] head_dest_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Mask bits above the port count are unused in reduced builds.
    input  logic [AddrWidth-1:0] head_bcast_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 head_tree_o,         // the primary tree may be launched
    output logic                 head_member_busy_o,  // head_dest_i belongs to the active multicast
    output logic                 head_switching_o,    // a member's stage-m box is switching in
    output logic                 number_valid_o,
    output logic [ SeqWidth-1:0] free_number_o,

    // Token
    input logic token_want_i,
    input logic token_cancel_i,  // the head leaves without a tree
    input logic part_tx_token_grant_i,
    output logic token_granted_o,
    output logic tx_part_token_request_o,
    output logic tx_part_token_release_o,

    // Sender events
    input logic                 launch_i,
    input logic [AddrWidth-1:0] launch_dest_i,
    input logic [AddrWidth-1:0] launch_bcast_i,
    input logic                 launch_tree_i,
    input logic                 tree_tail_i,
    input logic                 abort_i,
    input logic                 copy_head_i,
    input logic                 copy_drop_i,

    // Slot events for the multicast slot
    input  logic slot_ready_i,    // payload complete in the buffer
    input  logic slot_resend_i,   // timer expiry below the retry limit
    input  logic slot_dropped_i,  // retry limit or memory error
    output logic complete_o,

    // Acknowledgments
    input logic        ack_valid_i,
    input uk_ack_rcv_t ack_i,
    input logic        ack_unicast_free_i,

    // Unicast numbers for members that need resynchronization
    input  logic [NumPorts-1:0][UniSeqWidth-1:0] dest_seq_i,
    output logic [NumPorts-1:0]                  seq_advance_o,
    output logic [NumPorts-1:0]                  seq_resync_o,

    // Copies to send
    output logic                 active_o,
    output logic                 copy_valid_o,
    output logic [AddrWidth-1:0] copy_dest_o,
    output logic                 copy_retransmit_o,
    output logic                 copy_unicast_o,     // unicast space with resync
    output logic [ SeqWidth-1:0] number_o,

    // Member reports
    output logic                 report_valid_o,
    output logic [AddrWidth-1:0] report_dest_o,
    input  logic                 report_ready_i,

    output logic idle_o
);

  localparam int unsigned NumNumbers = 2 ** SeqWidth;
  localparam int unsigned BoxWidth = LogPorts - 1;

  logic                                active_q;
  logic [  SeqWidth-1:0]               number_q;
  logic                                retransmit_q;
  logic                                tree_q;
  logic [ AddrWidth-1:0]               dest_q;
  logic [ AddrWidth-1:0]               bcast_q;
  logic [  NumPorts-1:0]               pending_q;
  logic [  NumPorts-1:0]               copy_q;
  logic [  NumPorts-1:0]               scan_q;
  logic [  NumPorts-1:0]               dropped_q;
  logic [  NumPorts-1:0]               resync_member_q;  // mirror not trusted after a give-up
  logic [  NumPorts-1:0]               unicast_q;  // copy goes in the unicast space
  logic [  NumPorts-1:0]               unicast_sent_q;  // its unicast number is used
  logic                                token_request_q;
  logic                                token_release_q;
  logic [  GenWidth-1:0]               gen_q;

  logic [  NumPorts-1:0][SeqWidth-1:0] mirror_q;
  logic [  NumPorts-1:0]               mirror_valid_q;
  logic [NumNumbers-1:0]               occupied_q;
  logic [NumNumbers-1:0]               shadow_q;
  logic [NumNumbers-1:0]               set_in_pass_q;
  logic [  LogPorts-1:0]               pass_index_q;

  logic [  NumPorts-1:0]               launch_members;
  logic [  NumBoxes-1:0]               head_member_boxes;
  logic                                ack_hit;
  logic [  LogPorts-1:0]               ack_source;
  logic                                gen_change;

  // Index only, the callers check for an empty vector themselves
  function automatic logic [LogPorts-1:0] first_set(input logic [NumPorts-1:0] members);
    return LogPorts'(first_one(FirstOneWidth'(members)));
  endfunction

  // MEMBERSHIP
  // A member agrees with the destination in every bit that the mask leaves clear.
  always_comb begin
    for (int q = 0; q < NumPorts; q++) begin
      launch_members[q] = ((AddrWidth'(q) ^ launch_dest_i) & ~launch_bcast_i) == '0;
    end
    for (int box = 0; box < NumBoxes; box++) begin
      head_member_boxes[box] = ((BoxWidth'(box) ^ head_dest_i[LogPorts-1:1]) &
                                ~head_bcast_i[LogPorts-1:1]) == '0;
    end
  end

  assign head_member_busy_o = active_q && (((head_dest_i ^ dest_q) & ~bcast_q) == '0);

  assign head_switching_o = (head_member_boxes & stagem_enable_i & ~stagem_active_i) != '0;

  // The tree would deliver through a bypassed stage-0 box to a non-member neighbour. A member
  // given up in an earlier multicast may hold any number, so it needs a unicast copy and the
  // tree is not sent either.
  assign head_tree_o = !(!head_bcast_i[0] && (head_dest_i[0] != port_index_i[0]) &&
                         ((head_member_boxes & stage0_bypass_i) != '0)) &&
                       ((launch_members & resync_member_q) == '0);

  // NUMBER CHOICE
  // Occupancy is rebuilt from the mirrors by a pass of one port per cycle. Numbers set during a
  // pass are kept beside it, so the vector never misses a value that a member may hold.
  logic [NumNumbers-1:0] number_set;
  logic [NumNumbers-1:0] shadow_next;
  logic                  pass_end;

  assign number_set = ack_hit ? (NumNumbers'(1) << number_q) : '0;
  assign shadow_next = shadow_q |
      (mirror_valid_q[pass_index_q] ? (NumNumbers'(1) << mirror_q[pass_index_q]) : '0);
  assign pass_end = (pass_index_q == LogPorts'(NumPorts - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      shadow_q <= '0;
      set_in_pass_q <= '0;
      pass_index_q <= '0;
    end else begin
      pass_index_q <= pass_end ? '0 : pass_index_q + 1'b1;
      if (pass_end) begin
        occupied_q <= shadow_next | set_in_pass_q | number_set;
        shadow_q <= '0;
        set_in_pass_q <= '0;
      end else begin
        occupied_q <= occupied_q | number_set;
        shadow_q <= shadow_next;
        set_in_pass_q <= set_in_pass_q | number_set;
      end
    end
  end

  // The free number is registered. It can lag one cycle, because a number only becomes
  // occupied while its own multicast is outstanding and no launch can happen then.
  logic [FirstOneIndexWidth:0] free_found;

  assign free_found = first_one(FirstOneWidth'(~occupied_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_valid_o <= 1'b0;
      free_number_o  <= '0;
    end else begin
      number_valid_o <= free_found[FirstOneIndexWidth];
      free_number_o  <= SeqWidth'(free_found[FirstOneIndexWidth-1:0]);
    end
  end

  // ACKNOWLEDGMENTS
  assign ack_source = ack_i.source[LogPorts-1:0];
  assign ack_hit = ack_valid_i && active_q && (ack_i.space == SPACE_MULTICAST) &&
                   (ack_i.gen == gen_i) && (ack_i.seq == number_q) && !ack_i.nack &&
                   pending_q[ack_source];
  assign gen_change = (gen_q != gen_i);

  // A unicast copy is retired by the unicast acknowledgment of its own number
  logic ack_unicast_hit;

  assign ack_unicast_hit = ack_valid_i && active_q && (ack_i.space == SPACE_UNICAST) &&
                           (ack_i.gen == gen_i) && !ack_i.nack && pending_q[ack_source] &&
                           unicast_q[ack_source] && unicast_sent_q[ack_source] &&
                           (ack_i.seq[UniSeqWidth-1:0] == dest_seq_i[ack_source]);

  // A receiver that accepted a unicast holds no multicast number
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mirror_q <= '0;
      mirror_valid_q <= '0;
    end else if (ack_valid_i) begin
      if (ack_hit) begin
        mirror_q[ack_source] <= number_q;
        mirror_valid_q[ack_source] <= 1'b1;
      end else if (ack_unicast_free_i || ack_unicast_hit) begin
        mirror_valid_q[ack_source] <= 1'b0;
      end
    end
  end

  // MEMBER SCAN
  // Each member is checked once, one per cycle, against its own unicast path.
  logic [ LogPorts-1:0] scan_member;
  logic [AddrWidth-1:0] scan_dest;
  logic                 scan_path;
  logic                 scan_available;
  logic                 scan_wait;
  logic                 scan_reverse_available;
  logic                 scan_reverse_wait;
  logic                 scan_reverse_path_unused;
  logic                 scan_valid;
  logic                 scan_copy;
  logic                 scan_drop;

  assign scan_valid  = |scan_q;
  assign scan_member = first_set(scan_q);
  assign scan_dest   = AddrWidth'(scan_member);

  uk_ni_tx_path u_scan_path (
      .source_i       (port_index_i),
      .dest_i         (scan_dest),
      .labels_i       (labels_i),
      .stagem_enable_i(stagem_enable_i),
      .stagem_active_i(stagem_active_i),
      .stage0_bypass_i(stage0_bypass_i),
      .purged_i       (purged_forward_i[scan_member]),
      .path_o         (scan_path),
      .available_o    (scan_available),
      .wait_o         (scan_wait)
  );

  uk_ni_tx_path u_scan_reverse_path (
      .source_i       (scan_dest),
      .dest_i         (port_index_i),
      .labels_i       (labels_i),
      .stagem_enable_i(stagem_enable_i),
      .stagem_active_i(stagem_active_i),
      .stage0_bypass_i(stage0_bypass_i),
      .purged_i       (purged_reverse_i[scan_member]),
      .path_o         (scan_reverse_path_unused),
      .available_o    (scan_reverse_available),
      .wait_o         (scan_reverse_wait)
  );

  // A member whose path waits for a stage-m box gets a copy, which waits at the sender
  assign scan_drop = scan_valid && pending_q[scan_member] &&
                     !((scan_available || scan_wait) &&
                       (scan_reverse_available || scan_reverse_wait));
  assign scan_copy = scan_valid && pending_q[scan_member] && !scan_drop && (!tree_q || scan_path);

  // COPIES AND REPORTS
  logic [LogPorts-1:0] copy_member_q;
  logic [LogPorts-1:0] report_member;

  // The member is registered, and a copy starts only while its bit is still set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_member_q <= '0;
    end else begin
      copy_member_q <= first_set(copy_q);
    end
  end

  assign copy_dest_o = AddrWidth'(copy_member_q);
  assign copy_valid_o = active_q && slot_ready_i && copy_q[copy_member_q];
  assign copy_retransmit_o = retransmit_q;
  assign copy_unicast_o = unicast_q[copy_member_q];
  assign number_o = number_q;
  assign active_o = active_q;

  assign report_member = first_set(dropped_q);
  assign report_valid_o = (dropped_q != '0);
  assign report_dest_o = AddrWidth'(report_member);

  // Completion waits for the scan, so a member is never left without its copy
  assign complete_o = active_q && slot_ready_i && !scan_valid && (pending_q == '0);

  // MULTICAST STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      number_q <= '0;
      retransmit_q <= 1'b0;
      tree_q <= 1'b0;
      dest_q <= '0;
      bcast_q <= '0;
      pending_q <= '0;
      copy_q <= '0;
      scan_q <= '0;
      dropped_q <= '0;
      unicast_q <= '0;
      unicast_sent_q <= '0;
      gen_q <= '0;
    end else begin
      gen_q <= gen_i;

      if (launch_i) begin
        active_q <= 1'b1;
        number_q <= free_number_o;
        retransmit_q <= 1'b0;
        tree_q <= launch_tree_i;
        dest_q <= launch_dest_i;
        bcast_q <= launch_bcast_i;
        pending_q <= launch_members;
        scan_q <= launch_members;
        copy_q <= '0;
        unicast_q <= launch_members & resync_member_q;
        unicast_sent_q <= '0;
      end else if (complete_o || abort_i || slot_dropped_i) begin
        active_q <= 1'b0;
        pending_q <= '0;
        copy_q <= '0;
        scan_q <= '0;
      end else begin
        if (scan_valid) begin
          scan_q[scan_member] <= 1'b0;
        end
        if (scan_copy) begin
          copy_q[scan_member] <= 1'b1;
        end
        if (slot_resend_i || gen_change) begin
          copy_q <= copy_q | pending_q;
          retransmit_q <= 1'b1;
        end
        if (copy_head_i) begin
          copy_q[copy_member_q] <= 1'b0;
          unicast_sent_q[copy_member_q] <= unicast_sent_q[copy_member_q] ||
                                           unicast_q[copy_member_q];
        end
        if (ack_hit || ack_unicast_hit) begin
          pending_q[ack_source] <= 1'b0;
          copy_q[ack_source] <= 1'b0;
        end
        if (ack_valid_i && active_q && ack_i.nack && (ack_i.space == SPACE_MULTICAST) &&
            (ack_i.seq == number_q) && (ack_i.gen == gen_i) && pending_q[ack_source]) begin
          copy_q[ack_source] <= 1'b1;
          retransmit_q <= 1'b1;
        end
        // An unreachable member is given up and reported
        if (scan_drop) begin
          pending_q[scan_member] <= 1'b0;
        end
        if (copy_drop_i) begin
          pending_q[copy_member_q] <= 1'b0;
          copy_q[copy_member_q] <= 1'b0;
        end
      end

      if (report_valid_o && report_ready_i) begin
        dropped_q[report_member] <= 1'b0;
      end
      if (active_q && !launch_i && scan_drop) begin
        dropped_q[scan_member] <= 1'b1;
      end
      if (active_q && !launch_i && copy_drop_i && pending_q[copy_member_q]) begin
        dropped_q[copy_member_q] <= 1'b1;
      end
    end
  end

  // GIVEN-UP MEMBERS
  // A member is given up when it becomes unreachable or when the whole multicast is dropped.
  // It may or may not hold the number, so its mirror is not trusted until a unicast from this
  // port is acknowledged. A unicast copy already sent has used its number, so the next unicast
  // to that member takes the following one and carries resync.
  logic [NumPorts-1:0] give_up;
  logic [NumPorts-1:0] unicast_hit_member;

  always_comb begin
    give_up = '0;
    if (active_q && !launch_i) begin
      if (scan_drop) begin
        give_up[scan_member] = 1'b1;
      end
      if (copy_drop_i && pending_q[copy_member_q]) begin
        give_up[copy_member_q] = 1'b1;
      end
      if (slot_dropped_i) begin
        give_up = give_up | pending_q;
      end
    end
    unicast_hit_member = '0;
    unicast_hit_member[ack_source] = ack_unicast_hit;
  end

  assign seq_advance_o = (give_up & unicast_q & unicast_sent_q) | unicast_hit_member;
  assign seq_resync_o  = give_up & unicast_q & unicast_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_member_q <= '0;
    end else begin
      for (int q = 0; q < NumPorts; q++) begin
        if (give_up[q]) begin
          resync_member_q[q] <= 1'b1;
        end else if (ack_valid_i && (ack_source == LogPorts'(q)) &&
                     (ack_unicast_hit || ack_unicast_free_i)) begin
          resync_member_q[q] <= 1'b0;
        end
      end
    end
  end

  // TOKEN
  // The request is held from before the tree head until its tail, and released with the tail.
  // A head that asked and then leaves without a tree (refused, or sent as copies only)
  // withdraws the request with a release pulse, so the grant falls at once.
  // The request stays low in the cycle after a release, because the arbiter sees requests a
  // cycle late and could still grant the withdrawn one.
  logic token_withdraw;

  assign token_withdraw = token_cancel_i && token_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_request_q <= 1'b0;
      token_release_q <= 1'b0;
    end else begin
      token_release_q <= tree_tail_i || token_withdraw;
      if (tree_tail_i || token_withdraw) begin
        token_request_q <= 1'b0;
      end else if (token_want_i && !token_release_q) begin
        token_request_q <= 1'b1;
      end
    end
  end

  assign token_granted_o = token_request_q && part_tx_token_grant_i;
  assign tx_part_token_request_o = token_request_q;
  assign tx_part_token_release_o = token_release_q;
  assign idle_o = !active_q && (dropped_q == '0) && !token_request_q;

endmodule
