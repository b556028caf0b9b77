// Data channel sender: cut-through from the ingress, resends from the retransmission buffer.
module uk_ni_tx_send
  import uk_pkg::*;
  import uk_ni_tx_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AddrWidth-1:0] port_index_i,  // own port number, tied to a constant

    // Ingress queue head
    input  logic                       beat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The first flag is implied by the state.
    input  uk_tx_beat_t                beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       beat_pop_o,
    input  logic        [GenWidth-1:0] gen_i,
    input  logic                       hold_i,

    // Path of the next buffer worm or waiting packet, registered here
    output logic [AddrWidth-1:0] prep_dest_o,
    input  logic                 prep_path_i,
    input  logic                 prep_available_i,
    input  logic                 prep_wait_i,

    // Slot contents
    input logic                                       resend_valid_i,
    input logic [  SlotWidth-1:0]                     resend_slot_i,
    input logic [   NumSlots-1:0][     AddrWidth-1:0] slot_dest_i,
    input logic [   NumSlots-1:0][   UniSeqWidth-1:0] slot_seq_i,
    input logic [   NumSlots-1:0][BeatCountWidth-1:0] slot_length_i,
    input logic [   NumSlots-1:0]                     slot_resync_i,
    input logic [   NumSlots-1:0]                     slot_unicast_in_flight_i,
    input logic [UniSeqWidth-1:0]                     query_seq_i,
    input logic                                       query_resync_i,

    // Multicast
    input logic mcast_active_i,
    input logic mcast_tree_i,
    input logic mcast_switching_i,  // a member's stage-m box is switching in
    input logic mcast_member_busy_i,
    input logic mcast_number_valid_i,
    input logic [SeqWidth-1:0] mcast_free_number_i,
    input logic mcast_token_granted_i,
    input logic mcast_copy_valid_i,
    input logic [AddrWidth-1:0] mcast_copy_dest_i,
    input logic mcast_copy_retransmit_i,
    input logic mcast_copy_unicast_i,
    input logic [NumPorts-1:0][UniSeqWidth-1:0] dest_seq_i,
    input logic [SeqWidth-1:0] mcast_number_i,
    input logic [SlotWidth-1:0] mcast_slot_i,
    output logic [AddrWidth-1:0] mcast_bcast_o,
    output logic mcast_token_want_o,
    output logic mcast_token_cancel_o,  // multicast head leaves without a tree
    output logic mcast_launch_o,
    output logic mcast_launch_tree_o,
    output logic mcast_tree_tail_o,
    output logic mcast_abort_o,
    output logic mcast_copy_head_o,
    output logic mcast_copy_drop_o,

    // Slot events
    output logic                            launch_valid_o,
    output logic       [     SlotWidth-1:0] launch_slot_o,
    output logic       [     AddrWidth-1:0] launch_dest_o,
    output logic                            launch_mcast_o,
    output logic                            refuse_valid_o,
    output logic       [     SlotWidth-1:0] refuse_slot_o,
    output logic       [     AddrWidth-1:0] refuse_dest_o,
    output uk_status_e                      refuse_code_o,
    output logic                            complete_valid_o,
    output logic       [     SlotWidth-1:0] complete_slot_o,
    output logic       [BeatCountWidth-1:0] complete_length_o,
    output logic                            abort_valid_o,
    output logic       [     SlotWidth-1:0] abort_slot_o,
    output logic                            resend_head_o,
    output logic                            resend_done_o,
    output logic       [     SlotWidth-1:0] resend_current_o,
    output logic                            drop_valid_o,
    output logic       [     SlotWidth-1:0] drop_slot_o,
    output uk_status_e                      drop_code_o,

    // Data VC towards the link
    output logic     flit_valid_o,
    output uk_flit_t flit_o,
    input  logic     flit_grant_i,
    output logic     in_worm_o,
    output logic     idle_o
);

  localparam int unsigned WordWidth = $clog2(MaxPayloadBeats);
  localparam logic DataVc = 1'(VcData);

  typedef enum logic [2:0] {
    SEND_IDLE,
    SEND_NEW,
    SEND_NEW_TAIL,
    SEND_DISCARD,
    SEND_STORE,
    SEND_RESEND,
    SEND_RESEND_TAIL
  } uk_send_state_e;

  uk_send_state_e state_q;
  uk_send_state_e state_d;
  logic [SlotWidth-1:0] slot_q;
  logic [BeatCountWidth-1:0] word_count_q;  // payload words sent in this worm
  logic [BeatCountWidth-1:0] length_q;
  logic [CrcWidth-1:0] crc_q;
  logic mcast_q;  // worm is a multicast tree or its store
  logic copy_q;  // buffer worm is a multicast copy

  logic decode_valid;
  logic decode_fail;
  logic [DataWidth-1:0] decode_data;
  logic buffer_head_grant;

  logic prep_valid_q;
  logic prep_copy_q;
  logic prep_head_q;
  logic prep_wait_q;
  logic [SlotWidth-1:0] prep_slot_q;
  logic [AddrWidth-1:0] prep_dest_q;
  logic prep_path_q;
  logic prep_available_q;
  logic [GenWidth-1:0] prep_gen_q;
  logic prep_current;
  logic buffer_due;

  uk_header_t new_header;
  uk_header_t resend_header;
  uk_header_t tree_header;
  uk_header_t copy_header;
  logic resend_pick;
  logic copy_pick;
  logic head_pick;
  logic head_recheck;
  logic destination_outside;
  logic multicast;
  logic [AddrWidth-1:0] bcast_masked;
  logic member_in_flight;
  logic mcast_ready;
  logic [SlotWidth-1:0] buffer_slot;
  logic payload_send;
  logic [DataWidth-1:0] payload_word;
  logic drop_valid;
  uk_status_e drop_code;
  logic crc_head_load;
  logic [DataWidth-1:0] crc_head_word;

  logic ram_write_enable;
  logic ram_read_first;
  logic decode_consume;
  logic resend_abort;

  // HEADERS
  always_comb begin
    new_header.pkt_type = PKT_DATA;
    new_header.space = SPACE_UNICAST;
    new_header.dest = beat_i.dest;
    new_header.source = port_index_i;
    new_header.bcast = '0;
    new_header.path = head_recheck ? prep_path_q : beat_i.path;
    new_header.retransmit = 1'b0;
    new_header.resync = query_resync_i;
    new_header.seq = SeqWidth'(query_seq_i);
    new_header.gen = head_recheck ? gen_i : beat_i.gen;

    resend_header.pkt_type = PKT_DATA;
    resend_header.space = SPACE_UNICAST;
    resend_header.dest = slot_dest_i[resend_slot_i];
    resend_header.source = port_index_i;
    resend_header.bcast = '0;
    resend_header.path = prep_path_q;
    resend_header.retransmit = 1'b1;
    resend_header.resync = slot_resync_i[resend_slot_i];
    resend_header.seq = SeqWidth'(slot_seq_i[resend_slot_i]);
    resend_header.gen = gen_i;

    tree_header.pkt_type = PKT_DATA;
    tree_header.space = SPACE_MULTICAST;
    tree_header.dest = beat_i.dest;
    tree_header.source = port_index_i;
    tree_header.bcast = bcast_masked;
    tree_header.path = 1'b0;
    tree_header.retransmit = 1'b0;
    tree_header.resync = 1'b0;
    tree_header.seq = mcast_free_number_i;
    tree_header.gen = gen_i;

    // A member given up earlier gets its copy in the unicast space with resync and the copy mark
    copy_header.pkt_type = PKT_DATA;
    copy_header.space = mcast_copy_unicast_i ? SPACE_UNICAST : SPACE_MULTICAST;
    copy_header.dest = prep_dest_q;
    copy_header.source = port_index_i;
    copy_header.bcast = '0;
    copy_header.path = prep_path_q;
    copy_header.retransmit = mcast_copy_retransmit_i;
    copy_header.resync = mcast_copy_unicast_i;
    copy_header.seq = mcast_copy_unicast_i ?
        (SeqWidth'(dest_seq_i[prep_dest_q[LogPorts-1:0]]) | McastCopyMark) : mcast_number_i;
    copy_header.gen = gen_i;
  end

  // MULTICAST CONDITIONS
  // A multicast starts only when no unicast to a member is in flight, and it needs a number
  // that no member may still hold.
  assign bcast_masked  = beat_i.bcast;
  assign mcast_bcast_o = bcast_masked;

  always_comb begin
    member_in_flight = 1'b0;
    for (int k = 0; k < NumSlots; k++) begin
      if (slot_unicast_in_flight_i[k] &&
          (((slot_dest_i[k] ^ beat_i.dest) & ~bcast_masked) == '0)) begin
        member_in_flight = 1'b1;
      end
    end
  end

  assign mcast_ready = !mcast_active_i && !member_in_flight && mcast_number_valid_i;

  // BUFFER WORM PREPARATION
  // The path of the next resend or copy is chosen a cycle ahead and used only while the
  // same worm is still due under the same generation. Until then nothing else starts, so
  // resends and copies keep their priority over new packets. With no buffer worm due, the
  // same path logic rechecks a unicast at the queue head that waits for a stage-m box or whose
  // path was chosen in an older generation, so every head leaves with the current one.

  assign head_recheck = !beat_i.multicast && (beat_i.waiting || (beat_i.gen != gen_i));
  assign prep_dest_o = resend_valid_i ? slot_dest_i[resend_slot_i] :
                       mcast_copy_valid_i ? mcast_copy_dest_i : beat_i.dest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
      prep_copy_q <= 1'b0;
      prep_head_q <= 1'b0;
      prep_wait_q <= 1'b0;
      prep_slot_q <= '0;
      prep_dest_q <= '0;
      prep_path_q <= 1'b0;
      prep_available_q <= 1'b0;
      prep_gen_q <= '0;
    end else begin
      prep_valid_q <= resend_valid_i || mcast_copy_valid_i || beat_valid_i;
      prep_copy_q <= !resend_valid_i && mcast_copy_valid_i;
      prep_head_q <= !resend_valid_i && !mcast_copy_valid_i;
      prep_wait_q <= prep_wait_i;
      prep_slot_q <= resend_slot_i;
      prep_dest_q <= prep_dest_o;
      prep_path_q <= prep_path_i;
      prep_available_q <= prep_available_i;
      prep_gen_q <= gen_i;
    end
  end

  assign buffer_due = resend_valid_i || mcast_copy_valid_i;
  always_comb begin
    if (prep_head_q) begin
      prep_current = !buffer_due && beat_valid_i && (beat_i.dest == prep_dest_q);
    end else if (prep_copy_q) begin
      prep_current = !resend_valid_i && mcast_copy_valid_i && (mcast_copy_dest_i == prep_dest_q);
    end else begin
      prep_current = resend_valid_i && (resend_slot_i == prep_slot_q);
    end
    prep_current = prep_current && prep_valid_q && (prep_gen_q == gen_i);
  end
  assign resend_pick = prep_current && !prep_copy_q && !prep_head_q && !hold_i;
  assign copy_pick = prep_current && prep_copy_q && !hold_i;
  assign head_pick = prep_current && prep_head_q;

  assign destination_outside = beat_i.outside;
  assign multicast = beat_i.multicast;

  // The head CRC is formed beside the link decision, not behind it
  always_comb begin
    if (resend_pick) begin
      crc_head_word = resend_header;
    end else if (copy_pick) begin
      crc_head_word = copy_header;
    end else if (multicast) begin
      crc_head_word = tree_header;
    end else begin
      crc_head_word = new_header;
    end
  end

  // WORM SEQUENCE
  always_comb begin
    state_d = state_q;
    flit_valid_o = 1'b0;
    flit_o = '0;
    beat_pop_o = 1'b0;
    launch_valid_o = 1'b0;
    launch_mcast_o = 1'b0;
    mcast_token_want_o = 1'b0;
    mcast_launch_o = 1'b0;
    mcast_launch_tree_o = 1'b0;
    mcast_tree_tail_o = 1'b0;
    mcast_abort_o = 1'b0;
    mcast_copy_head_o = 1'b0;
    mcast_copy_drop_o = 1'b0;
    refuse_valid_o = 1'b0;
    refuse_code_o = STATUS_NONE;
    complete_valid_o = 1'b0;
    abort_valid_o = 1'b0;
    resend_head_o = 1'b0;
    resend_done_o = 1'b0;
    drop_valid = 1'b0;
    drop_code = STATUS_NONE;
    payload_send = 1'b0;
    payload_word = beat_i.data;
    crc_head_load = 1'b0;
    buffer_head_grant = 1'b0;
    resend_abort = 1'b0;

    unique case (state_q)
      SEND_IDLE: begin
        if (resend_pick) begin
          // A pair whose stage-m box is still switching in waits, only a label drops it
          if (prep_wait_q) begin
            state_d = SEND_IDLE;
          end else if (!prep_available_q) begin
            drop_valid = 1'b1;
            drop_code  = STATUS_DROPPED;
          end else begin
            flit_valid_o = 1'b1;
            flit_o = make_flit(DataVc, 1'b1, 1'b0, 1'b0, resend_header);
            if (flit_grant_i) begin
              resend_head_o = 1'b1;
              crc_head_load = 1'b1;
              buffer_head_grant = 1'b1;
              state_d = SEND_RESEND;
            end
          end
        end else if (copy_pick) begin
          if (prep_wait_q) begin
            state_d = SEND_IDLE;
          end else if (!prep_available_q) begin
            mcast_copy_drop_o = 1'b1;
          end else begin
            flit_valid_o = 1'b1;
            flit_o = make_flit(DataVc, 1'b1, 1'b0, 1'b0, copy_header);
            if (flit_grant_i) begin
              mcast_copy_head_o = 1'b1;
              crc_head_load = 1'b1;
              buffer_head_grant = 1'b1;
              state_d = SEND_RESEND;
            end
          end
        end else if (beat_valid_i && !buffer_due) begin
          if (destination_outside ||
              (!beat_i.available && !beat_i.waiting && (beat_i.multicast || !head_recheck))) begin
            refuse_valid_o = 1'b1;
            refuse_code_o = destination_outside ? STATUS_OUTSIDE : STATUS_UNREACHABLE;
            beat_pop_o = 1'b1;
            if (!beat_i.last) begin
              state_d = SEND_DISCARD;
            end
          end else if (multicast) begin
            // Without a tree the payload only goes into the buffer, and every member gets a copy
            // A tree waits while a member's stage-m box switches in, so that no member has
            // to hold its answer for that box.
            if (mcast_tree_i) begin
              if (mcast_ready && !mcast_switching_i) begin
                mcast_token_want_o = 1'b1;
                if (mcast_token_granted_i && !hold_i) begin
                  flit_valid_o = 1'b1;
                  flit_o = make_flit(DataVc, 1'b1, 1'b0, 1'b0, tree_header);
                  if (flit_grant_i) begin
                    launch_valid_o = 1'b1;
                    launch_mcast_o = 1'b1;
                    mcast_launch_o = 1'b1;
                    mcast_launch_tree_o = 1'b1;
                    crc_head_load = 1'b1;
                    state_d = SEND_NEW;
                  end
                end
              end
            end else if (mcast_ready) begin
              launch_valid_o = 1'b1;
              launch_mcast_o = 1'b1;
              mcast_launch_o = 1'b1;
              crc_head_load = 1'b1;
              state_d = SEND_STORE;
            end
          end else if (head_recheck) begin
            // Launched on the path chosen in the cycle before, refused only for a label
            if (head_pick && !prep_available_q && !prep_wait_q) begin
              refuse_valid_o = 1'b1;
              refuse_code_o = STATUS_UNREACHABLE;
              beat_pop_o = 1'b1;
              if (!beat_i.last) begin
                state_d = SEND_DISCARD;
              end
            end else if (head_pick && prep_available_q && !hold_i && !mcast_member_busy_i) begin
              flit_valid_o = 1'b1;
              flit_o = make_flit(DataVc, 1'b1, 1'b0, 1'b0, new_header);
              if (flit_grant_i) begin
                launch_valid_o = 1'b1;
                crc_head_load = 1'b1;
                state_d = SEND_NEW;
              end
            end
          end else if (!hold_i && !mcast_member_busy_i) begin
            flit_valid_o = 1'b1;
            flit_o = make_flit(DataVc, 1'b1, 1'b0, 1'b0, new_header);
            if (flit_grant_i) begin
              launch_valid_o = 1'b1;
              crc_head_load = 1'b1;
              state_d = SEND_NEW;
            end
          end
        end
      end

      SEND_NEW: begin
        if (beat_valid_i) begin
          flit_valid_o = 1'b1;
          if (beat_i.overlength) begin
            flit_o = make_flit(DataVc, 1'b0, 1'b1, 1'b1, '0);
            if (flit_grant_i) begin
              beat_pop_o = 1'b1;
              abort_valid_o = 1'b1;
              mcast_abort_o = mcast_q;
              mcast_tree_tail_o = mcast_q;
              state_d = SEND_IDLE;
            end
          end else begin
            flit_o = make_flit(DataVc, 1'b0, 1'b0, 1'b0, beat_i.data);
            if (flit_grant_i) begin
              beat_pop_o   = 1'b1;
              payload_send = 1'b1;
              if (beat_i.last) begin
                state_d = SEND_NEW_TAIL;
              end
            end
          end
        end
      end

      SEND_NEW_TAIL: begin
        flit_valid_o = 1'b1;
        flit_o = make_flit(DataVc, 1'b0, 1'b1, 1'b0, crc_q ^ CrcXorOut);
        if (flit_grant_i) begin
          complete_valid_o = 1'b1;
          mcast_tree_tail_o = mcast_q;
          state_d = SEND_IDLE;
        end
      end

      SEND_STORE: begin
        if (beat_valid_i) begin
          beat_pop_o = 1'b1;
          if (beat_i.overlength) begin
            abort_valid_o = 1'b1;
            mcast_abort_o = 1'b1;
            state_d = SEND_IDLE;
          end else begin
            payload_send = 1'b1;
            if (beat_i.last) begin
              complete_valid_o = 1'b1;
              state_d = SEND_IDLE;
            end
          end
        end
      end

      SEND_DISCARD: begin
        if (beat_valid_i) begin
          beat_pop_o = 1'b1;
          if (beat_i.last) begin
            state_d = SEND_IDLE;
          end
        end
      end

      SEND_RESEND: begin
        payload_word = decode_data;
        if (decode_valid) begin
          flit_valid_o = 1'b1;
          if (decode_fail) begin
            flit_o = make_flit(DataVc, 1'b0, 1'b1, 1'b1, '0);
            if (flit_grant_i) begin
              drop_valid = 1'b1;
              drop_code = STATUS_ECC;
              resend_abort = 1'b1;
              state_d = SEND_IDLE;
            end
          end else begin
            flit_o = make_flit(DataVc, 1'b0, 1'b0, 1'b0, decode_data);
            if (flit_grant_i) begin
              payload_send = 1'b1;
              if (word_count_q + 1'b1 == length_q) begin
                state_d = SEND_RESEND_TAIL;
              end
            end
          end
        end
      end

      SEND_RESEND_TAIL: begin
        flit_valid_o = 1'b1;
        flit_o = make_flit(DataVc, 1'b0, 1'b1, 1'b0, crc_q ^ CrcXorOut);
        if (flit_grant_i) begin
          resend_done_o = !copy_q;
          state_d = SEND_IDLE;
        end
      end

      default: begin
        state_d = SEND_IDLE;
      end
    endcase
  end

  // A multicast head leaves without a tree when it is refused or sent as copies only
  assign mcast_token_cancel_o = (refuse_valid_o && multicast) ||
                                (mcast_launch_o && !mcast_launch_tree_o);

  assign launch_slot_o = beat_i.slot;
  assign launch_dest_o = beat_i.dest;
  assign refuse_slot_o = beat_i.slot;
  assign refuse_dest_o = beat_i.dest;
  assign complete_slot_o = slot_q;
  // A store completes with its last word, which is not yet counted
  assign complete_length_o = (state_q == SEND_STORE) ? word_count_q + 1'b1 : word_count_q;
  assign abort_slot_o = slot_q;
  assign resend_current_o = (state_q == SEND_IDLE) ? resend_slot_i : slot_q;
  assign in_worm_o = (state_q == SEND_NEW) || (state_q == SEND_NEW_TAIL) ||
                     (state_q == SEND_RESEND) || (state_q == SEND_RESEND_TAIL);
  assign idle_o = (state_q == SEND_IDLE);

  // DROP REQUEST
  // Registered so that the path and link decisions stay out of the slot update. A request
  // repeated while the first is in flight finds its slot no longer outstanding.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_o <= 1'b0;
      drop_slot_o  <= '0;
      drop_code_o  <= STATUS_NONE;
    end else begin
      drop_valid_o <= drop_valid;
      if (drop_valid) begin
        drop_slot_o <= (state_q == SEND_IDLE) ? resend_slot_i : slot_q;
        drop_code_o <= drop_code;
      end
    end
  end

  // WORM REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEND_IDLE;
      slot_q <= '0;
      word_count_q <= '0;
      length_q <= '0;
      crc_q <= CrcInit;
      mcast_q <= 1'b0;
      copy_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (crc_head_load) begin
        crc_q <= crc32_step(CrcInit, crc_head_word);
        word_count_q <= '0;
      end else if (payload_send) begin
        crc_q <= crc32_step(crc_q, payload_word);
        word_count_q <= word_count_q + 1'b1;
      end
      if (launch_valid_o) begin
        slot_q  <= beat_i.slot;
        mcast_q <= launch_mcast_o;
      end
      if (buffer_head_grant) begin
        slot_q   <= buffer_slot;
        length_q <= slot_length_i[buffer_slot];
        copy_q   <= mcast_copy_head_o;
      end
    end
  end

  // RETRANSMISSION BUFFER
  assign buffer_slot = copy_pick ? mcast_slot_i : resend_slot_i;
  assign ram_write_enable = ((state_q == SEND_NEW) || (state_q == SEND_STORE)) && payload_send;
  assign ram_read_first = (state_q == SEND_IDLE) && (resend_pick || copy_pick) && prep_available_q;
  assign decode_consume = (state_q == SEND_RESEND) && decode_valid && flit_grant_i;

  uk_ni_tx_buffer u_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot_q),
      .write_enable_i(ram_write_enable),
      .write_word_i  (word_count_q[WordWidth-1:0]),
      .write_data_i  (beat_i.data),
      .first_read_i  (ram_read_first),
      .first_slot_i  (buffer_slot),
      .start_i       (buffer_head_grant),
      .active_i      (state_q == SEND_RESEND),
      .length_i      (length_q),
      .abort_i       (resend_abort),
      .word_pop_i    (decode_consume),
      .word_valid_o  (decode_valid),
      .word_fail_o   (decode_fail),
      .word_data_o   (decode_data)
  );

endmodule
