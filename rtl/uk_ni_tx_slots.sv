// Retransmission slot state, sequence numbers, timers and status reports of the transmitter.
module uk_ni_tx_slots
  import uk_pkg::*;
  import uk_ni_tx_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  GenWidth-1:0] gen_i,
    input logic [TimerWidth-1:0] retrans_timeout_i,
    input logic [RetryWidth-1:0] retry_limit_i,

    // Ingress reservation
    input  logic                 allocate_i,
    output logic                 free_valid_o,
    output logic [SlotWidth-1:0] free_index_o,

    // Sender events
    input logic                            launch_valid_i,
    input logic       [     SlotWidth-1:0] launch_slot_i,
    input logic       [     AddrWidth-1:0] launch_dest_i,
    input logic                            launch_mcast_i,
    input logic                            refuse_valid_i,
    input logic       [     SlotWidth-1:0] refuse_slot_i,
    input logic       [     AddrWidth-1:0] refuse_dest_i,
    input uk_status_e                      refuse_code_i,
    input logic                            complete_valid_i,
    input logic       [     SlotWidth-1:0] complete_slot_i,
    input logic       [BeatCountWidth-1:0] complete_length_i,
    input logic                            abort_valid_i,
    input logic       [     SlotWidth-1:0] abort_slot_i,
    input logic                            resend_head_i,
    input logic                            resend_done_i,
    input logic       [     SlotWidth-1:0] resend_current_i,
    input logic                            drop_valid_i,
    input logic       [     SlotWidth-1:0] drop_slot_i,
    input uk_status_e                      drop_code_i,

    // Acknowledgments received by the own rx
    input  logic        ack_valid_i,
    input  uk_ack_rcv_t ack_i,
    output logic        ack_unicast_free_o,

    // Multicast slot
    input  logic                 mcast_complete_i,
    output logic                 mcast_ready_o,
    output logic [SlotWidth-1:0] mcast_slot_o,
    output logic                 mcast_resend_o,
    output logic                 mcast_dropped_o,
    input  logic                 mcast_report_valid_i,
    input  logic [AddrWidth-1:0] mcast_report_dest_i,
    output logic                 mcast_report_ready_o,

    // Per-destination lookup for a new packet
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits above the port count are unused in reduced builds.
    input  logic [  AddrWidth-1:0] query_dest_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [UniSeqWidth-1:0] query_seq_o,
    output logic                   query_resync_o,

    // Unicast numbers of multicast members that need resynchronization
    output logic [NumPorts-1:0][UniSeqWidth-1:0] dest_seq_o,
    input  logic [NumPorts-1:0]                  seq_advance_i,
    input  logic [NumPorts-1:0]                  seq_resync_i,

    // Slot contents for the sender
    output logic                                     resend_valid_o,
    output logic [SlotWidth-1:0]                     resend_slot_o,
    output logic [ NumSlots-1:0][     AddrWidth-1:0] slot_dest_o,
    output logic [ NumSlots-1:0][   UniSeqWidth-1:0] slot_seq_o,
    output logic [ NumSlots-1:0][BeatCountWidth-1:0] slot_length_o,
    output logic [ NumSlots-1:0]                     slot_resync_o,
    output logic [ NumSlots-1:0]                     slot_unicast_in_flight_o,
    output logic                                     all_free_o,

    // Ingress status port
    output logic                       status_valid_o,
    output logic [StatusCodeWidth-1:0] status_code_o,
    output logic [      AddrWidth-1:0] status_dest_o
);

  // SLOT REGISTERS
  uk_slot_state_e [ NumSlots-1:0]                     state_q;
  logic           [ NumSlots-1:0][     AddrWidth-1:0] dest_q;
  logic           [ NumSlots-1:0][   UniSeqWidth-1:0] seq_q;
  logic           [ NumSlots-1:0][BeatCountWidth-1:0] length_q;
  logic           [ NumSlots-1:0]                     resync_q;
  logic           [ NumSlots-1:0]                     resend_q;
  logic           [ NumSlots-1:0]                     mcast_q;
  logic           [ NumSlots-1:0][    TimerWidth-1:0] timer_q;
  logic           [ NumSlots-1:0][    RetryWidth-1:0] retries_q;
  uk_status_e     [ NumSlots-1:0]                     code_q;
  logic           [ NumSlots-1:0][      NumSlots-1:0] older_q;  // [i][j]: i launched before j

  // DESTINATION TABLES
  logic           [ NumPorts-1:0][   UniSeqWidth-1:0] next_seq_q;
  logic           [ NumPorts-1:0]                     resync_pending_q;
  logic           [ GenWidth-1:0]                     gen_q;

  logic           [ NumSlots-1:0]                     is_free;
  logic           [ NumSlots-1:0]                     is_outstanding;
  logic           [ NumSlots-1:0]                     in_flight;
  logic           [ NumSlots-1:0]                     unicast_outstanding;
  logic           [ NumSlots-1:0]                     unicast_in_flight;
  logic           [ NumSlots-1:0]                     mcast_outstanding;
  logic           [ NumSlots-1:0]                     is_report;
  logic           [ NumSlots-1:0]                     ack_free;
  logic           [ NumSlots-1:0]                     expired;
  logic           [ NumSlots-1:0]                     resend_set;
  logic           [ NumSlots-1:0]                     resync_set;
  logic           [ NumSlots-1:0]                     resend_candidates;
  logic           [ NumSlots-1:0]                     resend_oldest;
  logic                                               gen_change;

  logic                                               expire_valid;
  logic           [SlotWidth-1:0]                     expire_slot;
  logic                                               expire_drop;
  logic                                               sender_drop;
  logic                                               dropping_valid;
  logic           [SlotWidth-1:0]                     dropping_slot;
  uk_status_e                                         dropping_code;
  logic           [AddrWidth-1:0]                     dropping_dest;
  logic                                               dropping_remaining;
  logic                                               report_valid;
  logic           [SlotWidth-1:0]                     report_slot;

  function automatic logic [NumSlots-1:0] oldest_of(input logic [NumSlots-1:0] members,
                                                    input logic [NumSlots-1:0][NumSlots-1:0] older);
    logic [NumSlots-1:0] result;
    for (int i = 0; i < NumSlots; i++) begin
      result[i] = members[i];
      for (int j = 0; j < NumSlots; j++) begin
        if (j != i && members[j] && older[j][i]) begin
          result[i] = 1'b0;
        end
      end
    end
    return result;
  endfunction

  function automatic logic [SlotWidth-1:0] first_index(input logic [NumSlots-1:0] members);
    logic [SlotWidth-1:0] index;
    index = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (members[i]) begin
        index = SlotWidth'(i);
      end
    end
    return index;
  endfunction

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      is_free[k] = (state_q[k] == SLOT_FREE);
      is_outstanding[k] = (state_q[k] == SLOT_OUTSTANDING);
      in_flight[k] = (state_q[k] == SLOT_OUTSTANDING) || (state_q[k] == SLOT_SENDING);
      is_report[k] = (state_q[k] == SLOT_REPORT);
      unicast_outstanding[k] = is_outstanding[k] && !mcast_q[k];
      unicast_in_flight[k] = in_flight[k] && !mcast_q[k];
      mcast_outstanding[k] = is_outstanding[k] && mcast_q[k];
    end
  end

  assign mcast_ready_o = |mcast_outstanding;
  assign mcast_slot_o = first_index(mcast_outstanding);

  assign free_valid_o = |is_free;
  assign free_index_o = first_index(is_free);
  assign all_free_o = &is_free;
  assign gen_change = (gen_q != gen_i);

  // ACKNOWLEDGMENTS
  // A cumulative number frees every outstanding slot to that destination at or behind it.
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      logic [UniSeqWidth-1:0] distance;
      distance = ack_i.seq[UniSeqWidth-1:0] - seq_q[k];
      ack_free[k] = ack_valid_i && unicast_outstanding[k] && (ack_i.source == dest_q[k]) &&
                    (ack_i.space == SPACE_UNICAST) && !ack_i.nack && (ack_i.gen == gen_i) &&
                    (distance < UniSeqWidth'(NumSlots));
    end
  end

  assign ack_unicast_free_o = |ack_free;

  // TIMERS
  // Only the oldest unicast packet to a destination expires. Go-back-N resends the rest with
  // it, and the retry limit must never drop a younger packet ahead of an older one.
  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      expired[k] = (retrans_timeout_i != '0) && is_outstanding[k] && !resend_q[k] &&
                   !ack_free[k] && (timer_q[k] >= retrans_timeout_i);
      for (int j = 0; j < NumSlots; j++) begin
        if ((j != k) && !mcast_q[k] && unicast_outstanding[j] && older_q[j][k] &&
            (dest_q[j] == dest_q[k])) begin
          expired[k] = 1'b0;
        end
      end
    end
  end

  // The sender's drop goes first and an expiry waits one cycle, so one slot drops per cycle.
  assign sender_drop = drop_valid_i && is_outstanding[drop_slot_i] && !ack_free[drop_slot_i];
  assign expire_valid = (|expired) && !sender_drop;
  assign expire_slot = first_index(expired);
  assign expire_drop = expire_valid && (retry_limit_i != '0) &&
                       (retries_q[expire_slot] >= retry_limit_i);

  // A multicast expiry below the limit resends copies to the missing members
  assign mcast_resend_o = expire_valid && !expire_drop && mcast_q[expire_slot];
  assign mcast_dropped_o = dropping_valid && mcast_q[dropping_slot];

  always_comb begin
    dropping_valid = sender_drop || expire_drop;
    dropping_slot  = sender_drop ? drop_slot_i : expire_slot;
    dropping_code  = sender_drop ? drop_code_i : STATUS_UNDELIVERABLE;
    dropping_dest  = dest_q[dropping_slot];
  end

  // GO-BACK-N AND RESYNCHRONIZATION
  // After a drop only the oldest packet left to that destination carries resync. A later one
  // with the flag could be accepted ahead of it, and the older one would then be lost.
  always_comb begin
    logic [NumSlots-1:0] remaining;
    logic [NumSlots-1:0] remaining_oldest;

    for (int k = 0; k < NumSlots; k++) begin
      resend_set[k] = gen_change && unicast_in_flight[k];
      if (expire_valid && !expire_drop && !mcast_q[expire_slot] && unicast_outstanding[k] &&
          (dest_q[k] == dest_q[expire_slot])) begin
        resend_set[k] = 1'b1;
      end
      remaining[k] = dropping_valid && !mcast_q[dropping_slot] && unicast_in_flight[k] &&
                     !ack_free[k] && (SlotWidth'(k) != dropping_slot) &&
                     (dest_q[k] == dropping_dest);
      if (remaining[k] && unicast_outstanding[k]) begin
        resend_set[k] = 1'b1;
      end
    end
    remaining_oldest = oldest_of(remaining, older_q);
    resync_set = remaining_oldest;
    dropping_remaining = |remaining;
  end

  assign resend_candidates = unicast_outstanding & resend_q;
  assign resend_oldest = oldest_of(resend_candidates, older_q);

  // The choice is registered to keep the slot state out of the sender's path decision. It is
  // used only while that slot is still marked, and slots to one destination are always
  // marked together, so the oldest one is still first.
  logic                 resend_valid_q;
  logic [SlotWidth-1:0] resend_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_valid_q <= 1'b0;
      resend_slot_q  <= '0;
    end else begin
      resend_valid_q <= |resend_candidates;
      resend_slot_q  <= first_index(resend_oldest);
    end
  end

  assign resend_valid_o = resend_valid_q && resend_candidates[resend_slot_q];
  assign resend_slot_o = resend_slot_q;

  // STATUS REPORTS
  // Slot reports go first, a multicast member given up waits behind them.
  assign report_valid = |is_report;
  assign report_slot = first_index(is_report);
  assign mcast_report_ready_o = !report_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_o <= 1'b0;
      status_code_o  <= '0;
      status_dest_o  <= '0;
    end else begin
      status_valid_o <= report_valid || mcast_report_valid_i;
      if (report_valid) begin
        status_code_o <= code_q[report_slot];
        status_dest_o <= dest_q[report_slot];
      end else if (mcast_report_valid_i) begin
        status_code_o <= STATUS_DROPPED;
        status_dest_o <= mcast_report_dest_i;
      end
    end
  end

  // SLOT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumSlots; k++) begin
        state_q[k] <= SLOT_FREE;
        dest_q[k] <= '0;
        seq_q[k] <= '0;
        length_q[k] <= '0;
        resync_q[k] <= 1'b0;
        resend_q[k] <= 1'b0;
        mcast_q[k] <= 1'b0;
        timer_q[k] <= '0;
        retries_q[k] <= '0;
        code_q[k] <= STATUS_NONE;
      end
    end else begin
      for (int k = 0; k < NumSlots; k++) begin
        // Timer runs while the packet waits for its acknowledgment
        if (is_outstanding[k] && !resend_q[k] && !expired[k]) begin
          timer_q[k] <= timer_q[k] + 1'b1;
        end

        if (allocate_i && (free_index_o == SlotWidth'(k))) begin
          state_q[k] <= SLOT_RESERVED;
        end

        if (launch_valid_i && (launch_slot_i == SlotWidth'(k))) begin
          state_q[k] <= SLOT_SENDING;
          dest_q[k] <= launch_dest_i;
          seq_q[k] <= next_seq_q[launch_dest_i[LogPorts-1:0]];
          resync_q[k] <= resync_pending_q[launch_dest_i[LogPorts-1:0]] && !launch_mcast_i;
          mcast_q[k] <= launch_mcast_i;
          retries_q[k] <= '0;
          timer_q[k] <= '0;
        end

        if (refuse_valid_i && (refuse_slot_i == SlotWidth'(k))) begin
          state_q[k] <= SLOT_REPORT;
          dest_q[k]  <= refuse_dest_i;
          code_q[k]  <= refuse_code_i;
        end

        if (complete_valid_i && (complete_slot_i == SlotWidth'(k))) begin
          state_q[k]  <= SLOT_OUTSTANDING;
          length_q[k] <= complete_length_i;
          timer_q[k]  <= '0;
        end

        if (abort_valid_i && (abort_slot_i == SlotWidth'(k))) begin
          state_q[k] <= SLOT_REPORT;
          code_q[k]  <= STATUS_OVERLENGTH;
        end

        if (resend_head_i && (resend_current_i == SlotWidth'(k))) begin
          timer_q[k] <= '0;
        end

        if (resend_done_i && (resend_current_i == SlotWidth'(k)) && is_outstanding[k]) begin
          timer_q[k] <= '0;
        end

        if (ack_free[k] || (mcast_complete_i && mcast_outstanding[k])) begin
          state_q[k] <= SLOT_FREE;
        end

        if (mcast_resend_o && (expire_slot == SlotWidth'(k))) begin
          timer_q[k] <= '0;
        end

        // Only the slot's own expiries count, not resends behind an older packet or a bump
        if (expire_valid && !expire_drop && (expire_slot == SlotWidth'(k)) &&
            (retries_q[k] != '1)) begin
          retries_q[k] <= retries_q[k] + 1'b1;
        end

        if (dropping_valid && (dropping_slot == SlotWidth'(k))) begin
          state_q[k] <= SLOT_REPORT;
          code_q[k]  <= dropping_code;
        end

        if (report_valid && (report_slot == SlotWidth'(k))) begin
          state_q[k] <= SLOT_FREE;
        end

        // Resend flags, a set in the same cycle as a resend head wins
        if (launch_valid_i && (launch_slot_i == SlotWidth'(k))) begin
          resend_q[k] <= 1'b0;
        end else if (resend_set[k]) begin
          resend_q[k] <= 1'b1;
        end else if ((resend_head_i && (resend_current_i == SlotWidth'(k))) || ack_free[k] ||
                     (dropping_valid && (dropping_slot == SlotWidth'(k)))) begin
          resend_q[k] <= 1'b0;
        end

        if (resync_set[k]) begin
          resync_q[k] <= 1'b1;
        end
      end
    end
  end

  // AGE ORDER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (launch_valid_i) begin
      for (int k = 0; k < NumSlots; k++) begin
        older_q[launch_slot_i][k] <= 1'b0;
        if (SlotWidth'(k) != launch_slot_i) begin
          older_q[k][launch_slot_i] <= 1'b1;
        end
      end
    end
  end

  // DESTINATION STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
      resync_pending_q <= '0;
      gen_q <= '0;
    end else begin
      gen_q <= gen_i;
      if (complete_valid_i && !mcast_q[complete_slot_i]) begin
        next_seq_q[dest_q[complete_slot_i][LogPorts-1:0]] <= seq_q[complete_slot_i] + 1'b1;
        if (resync_q[complete_slot_i]) begin
          resync_pending_q[dest_q[complete_slot_i][LogPorts-1:0]] <= 1'b0;
        end
      end
      if (dropping_valid && !mcast_q[dropping_slot] && !dropping_remaining) begin
        resync_pending_q[dropping_dest[LogPorts-1:0]] <= 1'b1;
      end

      // A unicast copy of a multicast resynchronizes its member when it is acknowledged. No
      // unicast to a member is in flight meanwhile, so these never meet the updates above.
      for (int q = 0; q < NumPorts; q++) begin
        if (seq_advance_i[q]) begin
          next_seq_q[q] <= next_seq_q[q] + 1'b1;
          resync_pending_q[q] <= seq_resync_i[q];
        end
      end
    end
  end

  assign query_seq_o = next_seq_q[query_dest_i[LogPorts-1:0]];
  assign query_resync_o = resync_pending_q[query_dest_i[LogPorts-1:0]];
  assign dest_seq_o = next_seq_q;

  // SLOT CONTENTS
  assign slot_dest_o = dest_q;
  assign slot_seq_o = seq_q;
  assign slot_length_o = length_q;
  assign slot_resync_o = resync_q;
  assign slot_unicast_in_flight_o = unicast_in_flight;

endmodule
