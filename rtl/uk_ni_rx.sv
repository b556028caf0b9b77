// Network interface receiver with packet checks, acknowledgment requests and tile egress.
module uk_ni_rx
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [AddrWidth-1:0] port_index_i,  // own port number, tied to a constant

    // EJECTION LINK
    input  uk_flit_t     fabric_rx_flit_i,
    output uk_link_rsp_t rx_fabric_rsp_o,

    // TILE EGRESS
    output logic                 rx_tile_tvalid_o,
    input  logic                 tile_rx_tready_i,
    output logic [DataWidth-1:0] rx_tile_tdata_o,
    output logic                 rx_tile_tlast_o,
    output logic [AddrWidth-1:0] rx_tile_tid_o,
    output logic [          1:0] rx_tile_tuser_o,

    // ACKNOWLEDGMENTS
    output logic        rx_tx_ack_rcv_valid_o,
    output uk_ack_rcv_t rx_tx_ack_rcv_o,
    output logic        rx_tx_ack_req_valid_o,
    output uk_ack_req_t rx_tx_ack_req_o,
    input  logic        tx_rx_ack_req_ready_i,

    // PARTITION CONTROL AND FAULTS
    output logic rx_part_idle_o,
    output logic rx_part_mcast_present_o,
    input logic [GenWidth-1:0] fault_rx_gen_i,
    output uk_link_event_t rx_fault_event_o,
    output logic rx_fault_stale_o  // unchecked head of the previous generation
);

  localparam int unsigned AckQueueDepth = 4;
  localparam int unsigned DuplicateWindow = NumSlots;  // unicast numbers behind expected
  localparam int unsigned BeatCountWidth = $clog2(MaxPayloadBeats + 1);
  localparam int unsigned DataCountWidth = $clog2(DataFifoDepth + 1);
  localparam int unsigned AckCountWidth = $clog2(AckFifoDepth + 1);
  localparam int unsigned QueueCountWidth = $clog2(AckQueueDepth + 1);
  localparam int unsigned HeaderCrcLow = 12;  // CRC-6 covers header[31:18] and header[11:0]

  // Receive FIFO entry, the same on both VCs
  typedef struct packed {
    logic                 head;
    logic                 tail;
    logic                 poison;  // poisoned upstream or data parity failed here
    logic                 mcast;   // flit of a multicast worm, data VC only
    logic [DataWidth-1:0] data;
  } rx_entry_t;

  typedef enum logic [1:0] {
    RxIdle    = 2'd0,
    RxDeliver = 2'd1,
    RxDrop    = 2'd2
  } rx_state_e;

  // ARRIVAL CHECKS
  logic       link_frame_ok;
  logic       link_data_ok;
  logic       link_data_push;
  logic       link_ack_push;
  logic       link_parity_event;
  logic       arrival_mcast_open_q;
  logic       arrival_mcast_open_d;
  logic       arrival_head_mcast;
  uk_header_t link_header;
  rx_entry_t  link_entry;

  assign link_frame_ok = (frame_parity(
      fabric_rx_flit_i.vc, fabric_rx_flit_i.head, fabric_rx_flit_i.tail, fabric_rx_flit_i.poison
  ) == fabric_rx_flit_i.frame_parity);
  assign link_data_ok = (odd_parity32(fabric_rx_flit_i.data) == fabric_rx_flit_i.data_parity);
  assign link_parity_event = fabric_rx_flit_i.valid && !(link_frame_ok && link_data_ok);

  assign link_data_push = fabric_rx_flit_i.valid && link_frame_ok && (fabric_rx_flit_i.vc == 1'(VcData));
  assign link_ack_push = fabric_rx_flit_i.valid && link_frame_ok && (fabric_rx_flit_i.vc == 1'(VcAck));

  assign link_header = uk_header_t'(fabric_rx_flit_i.data);
  assign arrival_head_mcast = (link_header.space == SPACE_MULTICAST);

  always_comb begin
    link_entry.head   = fabric_rx_flit_i.head;
    link_entry.tail   = fabric_rx_flit_i.tail;
    link_entry.poison = fabric_rx_flit_i.poison || !link_data_ok;
    link_entry.mcast  = fabric_rx_flit_i.head ? arrival_head_mcast : arrival_mcast_open_q;
    link_entry.data   = fabric_rx_flit_i.data;
  end

  // Tracks whether the worm being written into the data FIFO is multicast.
  always_comb begin
    arrival_mcast_open_d = arrival_mcast_open_q;
    if (fabric_rx_flit_i.head) begin
      arrival_mcast_open_d = arrival_head_mcast && !fabric_rx_flit_i.tail;
    end else if (fabric_rx_flit_i.tail) begin
      arrival_mcast_open_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_mcast_open_q <= 1'b0;
    end else if (link_data_push) begin
      arrival_mcast_open_q <= arrival_mcast_open_d;
    end
  end

  // RECEIVE FIFOS
  rx_entry_t                      data_head;
  logic                           data_head_valid;
  logic                           data_pop;
  logic                           data_credit;
  logic                           data_empty;
  logic                           data_overflow;
  logic      [DataCountWidth-1:0] data_count;
  rx_entry_t                      ack_head;
  logic                           ack_head_valid;
  logic                           ack_credit;
  logic                           ack_empty;
  logic                           ack_overflow;
  logic      [ AckCountWidth-1:0] ack_count;

  uk_fifo #(
      .Depth(DataFifoDepth),
      .Width($bits(rx_entry_t))
  ) u_data_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (link_data_push),
      .push_data_i (link_entry),
      .pop_i       (data_pop),
      .head_data_o (data_head),
      .head_valid_o(data_head_valid),
      .overflow_o  (data_overflow),
      .credit_o    (data_credit),
      .empty_o     (data_empty),
      .count_o     (data_count)
  );

  // The acknowledgment VC is popped in every cycle, so it never blocks.
  uk_fifo #(
      .Depth(AckFifoDepth),
      .Width($bits(rx_entry_t))
  ) u_ack_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (link_ack_push),
      .push_data_i (link_entry),
      .pop_i       (ack_head_valid),
      .head_data_o (ack_head),
      .head_valid_o(ack_head_valid),
      .overflow_o  (ack_overflow),
      .credit_o    (ack_credit),
      .empty_o     (ack_empty),
      .count_o     (ack_count)
  );

  // ORDER STATE
  logic       [      NumPorts-1:0][UniSeqWidth-1:0] order_expected_q;
  logic       [      NumPorts-1:0][   SeqWidth-1:0] order_mcast_seq_q;
  logic       [      NumPorts-1:0]                  order_mcast_valid_q;
  logic       [      NumPorts-1:0]                  order_write;

  // PACKET CONTEXT
  rx_state_e                                        state_q;
  rx_state_e                                        state_d;
  logic                                             state_enable;
  logic       [     AddrWidth-1:0]                  packet_source_q;
  uk_space_e                                        packet_space_q;
  logic       [      SeqWidth-1:0]                  packet_seq_q;
  logic       [      GenWidth-1:0]                  packet_gen_q;
  logic                                             packet_load;
  logic       [      CrcWidth-1:0]                  packet_crc_q;
  logic       [      CrcWidth-1:0]                  packet_crc_d;
  logic                                             packet_crc_enable;
  logic                                             packet_poison_q;
  logic                                             packet_overlength_q;
  logic       [BeatCountWidth-1:0]                  packet_beats_q;
  logic                                             hold_valid_q;
  logic                                             hold_valid_d;
  logic       [     DataWidth-1:0]                  hold_data_q;
  logic                                             hold_load;

  // HEADER CHECK
  uk_header_t                                       head_header;
  logic       [      LogPorts-1:0]                  head_source_index;
  logic       [   UniSeqWidth-1:0]                  head_expected;
  logic       [   UniSeqWidth-1:0]                  head_distance;
  logic                                             head_uni_duplicate;
  logic                                             head_uni_accept;
  logic                                             head_mcast_duplicate;
  logic                                             head_duplicate;
  logic                                             head_accept;
  logic                                             head_misroute;
  logic                                             head_foreign_gen;
  logic                                             head_malformed;
  logic       [   UniSeqWidth-1:0]                  head_last_accepted;
  logic       [      SeqWidth-1:0]                  head_reack_seq;

  assign head_header = uk_header_t'(data_head.data);
  assign head_source_index = head_header.source[LogPorts-1:0];
  assign head_expected = order_expected_q[head_source_index];
  assign head_distance = head_expected - head_header.seq[UniSeqWidth-1:0];

  assign head_uni_duplicate = (head_distance != '0) &&
      (head_distance <= UniSeqWidth'(DuplicateWindow));
  assign head_uni_accept = (head_distance == '0) || (head_header.resync && !head_uni_duplicate);
  assign head_mcast_duplicate = order_mcast_valid_q[head_source_index] &&
      (order_mcast_seq_q[head_source_index] == head_header.seq);

  // Parity failures were counted on arrival, so these heads are dropped without an event.
  assign head_malformed = data_head.poison || data_head.tail || (head_header.pkt_type != PKT_DATA);
  assign head_misroute = ((head_header.dest ^ port_index_i) & ~head_header.bcast) != '0;
  assign head_foreign_gen = (head_header.gen != fault_rx_gen_i);

  always_comb begin
    head_duplicate = 1'b0;
    head_accept = 1'b0;
    if (!head_malformed && !head_misroute && !head_foreign_gen) begin
      if (head_header.space == SPACE_UNICAST) begin
        head_duplicate = head_uni_duplicate;
        head_accept = head_uni_accept;
      end else begin
        head_duplicate = head_mcast_duplicate;
        head_accept = !head_mcast_duplicate;
      end
    end
  end

  assign head_last_accepted = head_expected - 1'b1;
  assign head_reack_seq = (head_header.space == SPACE_UNICAST) ?
      SeqWidth'(head_last_accepted) : order_mcast_seq_q[head_source_index];

  // DELIVERY
  logic ack_queue_full;
  logic ack_queue_push;
  logic data_is_head;
  logic data_is_tail;
  logic data_is_payload;
  logic data_crc_good;
  logic packet_error;
  logic egress_last;
  logic egress_valid;  // beat offered by the hold register
  logic egress_fire;  // beat moves into the output register
  logic out_ready;
  logic close_fire;
  logic close_good;
  logic head_fire;

  assign data_is_head = data_head_valid && data_head.head;
  assign data_is_tail = data_head_valid && data_head.tail && !data_head.head;
  assign data_is_payload = data_head_valid && !data_head.head && !data_head.tail;

  assign data_crc_good = ((packet_crc_q ^ CrcXorOut) == data_head.data);
  assign packet_error = data_head.head || data_head.poison || packet_poison_q ||
      packet_overlength_q || !data_crc_good;

  // The last word waits in the hold register until the flit behind it shows how the packet ends.
  assign egress_last = data_is_tail || data_is_head;
  assign egress_valid = (state_q == RxDeliver) && hold_valid_q &&
      (data_is_payload || (egress_last && !ack_queue_full));
  assign egress_fire = egress_valid && out_ready;

  always_comb begin
    state_d = state_q;
    data_pop = 1'b0;
    hold_load = 1'b0;
    hold_valid_d = hold_valid_q;
    head_fire = 1'b0;
    close_fire = 1'b0;
    close_good = 1'b0;
    case (state_q)
      RxIdle: begin
        if (data_is_head) begin
          if (!ack_queue_full) begin
            head_fire = 1'b1;
            data_pop  = 1'b1;
            if (head_accept) begin
              state_d = RxDeliver;
            end else if (!data_head.tail) begin
              state_d = RxDrop;
            end
          end
        end else begin
          data_pop = data_head_valid;
        end
      end
      RxDeliver: begin
        if (data_is_payload) begin
          if (!hold_valid_q || egress_fire) begin
            data_pop = 1'b1;
            hold_load = 1'b1;
            hold_valid_d = 1'b1;
          end
        end else if (egress_last) begin
          // A packet that ends before its first payload word produces no egress beat.
          if (hold_valid_q ? egress_fire : !ack_queue_full) begin
            close_fire = 1'b1;
            close_good = hold_valid_q && !packet_error;
            data_pop = data_is_tail;
            hold_valid_d = 1'b0;
            state_d = RxIdle;
          end
        end
      end
      RxDrop: begin
        if (data_is_head) begin
          state_d = RxIdle;
        end else if (data_head_valid) begin
          data_pop = 1'b1;
          if (data_head.tail) begin
            state_d = RxIdle;
          end
        end
      end
      default: begin
        state_d = RxIdle;
      end
    endcase
  end

  assign state_enable = (state_d != state_q);
  assign packet_load  = head_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RxIdle;
    end else if (state_enable) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_source_q <= '0;
      packet_space_q <= SPACE_UNICAST;
      packet_seq_q <= '0;
      packet_gen_q <= '0;
    end else if (packet_load) begin
      packet_source_q <= head_header.source;
      packet_space_q <= head_header.space;
      packet_seq_q <= head_header.seq;
      packet_gen_q <= head_header.gen;
    end
  end

  // CRC AND LENGTH
  assign packet_crc_enable = head_fire || hold_load;
  assign packet_crc_d = crc32_step(head_fire ? CrcInit : packet_crc_q, data_head.data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_crc_q <= CrcInit;
    end else if (packet_crc_enable) begin
      packet_crc_q <= packet_crc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_poison_q <= 1'b0;
      packet_overlength_q <= 1'b0;
      packet_beats_q <= '0;
    end else if (head_fire) begin
      packet_poison_q <= 1'b0;
      packet_overlength_q <= 1'b0;
      packet_beats_q <= '0;
    end else if (hold_load) begin
      packet_poison_q <= packet_poison_q || data_head.poison;
      if (packet_beats_q == BeatCountWidth'(MaxPayloadBeats)) begin
        packet_overlength_q <= 1'b1;
      end else begin
        packet_beats_q <= packet_beats_q + 1'b1;
      end
    end
  end

  // HOLD REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (hold_valid_d != hold_valid_q) begin
      hold_valid_q <= hold_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_data_q <= '0;
    end else if (hold_load) begin
      hold_data_q <= data_head.data;
    end
  end

  // EGRESS REGISTER
  // Every egress output comes from this register, so the tile sees no FIFO read or CRC
  // compare in its input budget. It costs one cycle of latency and no throughput.
  logic                 out_valid_q;
  logic [DataWidth-1:0] out_data_q;
  logic                 out_last_q;
  logic                 out_error_q;
  logic                 out_mcast_q;
  logic                 out_mcast_space_q;
  logic [AddrWidth-1:0] out_tid_q;

  assign out_ready = !out_valid_q || tile_rx_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_ready) begin
      out_valid_q <= egress_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q <= '0;
      out_last_q <= 1'b0;
      out_error_q <= 1'b0;
      out_mcast_q <= 1'b0;
      out_mcast_space_q <= 1'b0;
      out_tid_q <= '0;
    end else if (egress_fire) begin
      out_data_q <= hold_data_q;
      out_last_q <= egress_last;
      out_error_q <= egress_last && packet_error;
      out_mcast_q <= (packet_space_q == SPACE_MULTICAST) || packet_seq_q[SeqWidth-1];  // copy mark
      out_mcast_space_q <= (packet_space_q == SPACE_MULTICAST);
      out_tid_q <= packet_source_q;
    end
  end

  assign rx_tile_tvalid_o = out_valid_q;
  assign rx_tile_tdata_o  = out_data_q;
  assign rx_tile_tlast_o  = out_valid_q && out_last_q;
  assign rx_tile_tid_o    = out_tid_q;
  assign rx_tile_tuser_o  = {out_mcast_q, out_valid_q && out_error_q};

  // ORDER UPDATE
  // The order state moves only for a packet delivered whole with a good CRC.
  always_comb begin
    order_write = '0;
    order_write[packet_source_q[LogPorts-1:0]] = close_good;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_expected_q <= '0;
      order_mcast_seq_q <= '0;
      order_mcast_valid_q <= '0;
    end else begin
      for (int unsigned source = 0; source < NumPorts; source++) begin
        if (order_write[source]) begin
          if (packet_space_q == SPACE_UNICAST) begin
            order_expected_q[source] <= packet_seq_q[UniSeqWidth-1:0] + 1'b1;
            order_mcast_valid_q[source] <= 1'b0;
          end else begin
            order_mcast_seq_q[source]   <= packet_seq_q;
            order_mcast_valid_q[source] <= 1'b1;
          end
        end
      end
    end
  end

  // ACKNOWLEDGMENT REQUESTS
  uk_ack_req_t                       ack_queue_entry;
  logic                              ack_queue_overflow;
  logic                              ack_queue_credit;
  logic                              ack_queue_empty;
  logic        [QueueCountWidth-1:0] ack_queue_count;

  // Accepted and duplicate packets are answered, and so is every failed multicast copy.
  always_comb begin
    ack_queue_push = 1'b0;
    ack_queue_entry.gen = packet_gen_q;
    ack_queue_entry.dest = packet_source_q;
    ack_queue_entry.space = packet_space_q;
    ack_queue_entry.nack = !close_good;
    ack_queue_entry.seq = (packet_space_q == SPACE_UNICAST) ?
        SeqWidth'(packet_seq_q[UniSeqWidth-1:0]) : packet_seq_q;
    if (head_fire) begin
      ack_queue_push = head_duplicate;
      ack_queue_entry.gen = fault_rx_gen_i;
      ack_queue_entry.dest = head_header.source;
      ack_queue_entry.space = head_header.space;
      ack_queue_entry.nack = 1'b0;
      ack_queue_entry.seq = head_reack_seq;
    end else if (close_fire) begin
      ack_queue_push = close_good || (packet_space_q == SPACE_MULTICAST);
    end
  end

  assign ack_queue_full = (ack_queue_count == QueueCountWidth'(AckQueueDepth));

  uk_fifo #(
      .Depth(AckQueueDepth),
      .Width($bits(uk_ack_req_t))
  ) u_ack_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (ack_queue_push),
      .push_data_i (ack_queue_entry),
      .pop_i       (tx_rx_ack_req_ready_i),
      .head_data_o (rx_tx_ack_req_o),
      .head_valid_o(rx_tx_ack_req_valid_o),
      .overflow_o  (ack_queue_overflow),
      .credit_o    (ack_queue_credit),
      .empty_o     (ack_queue_empty),
      .count_o     (ack_queue_count)
  );

  // RECEIVED ACKNOWLEDGMENTS
  uk_header_t                   ack_header;
  logic       [AckCrcWidth-1:0] ack_crc;
  logic                         ack_well_formed;
  logic                         ack_crc_good;
  logic                         ack_for_port;
  logic                         ack_misroute;

  assign ack_header = uk_header_t'(ack_head.data);
  assign ack_crc = ack_crc6(
      {ack_head.data[DataWidth-1:AddrWidth*3], ack_head.data[HeaderCrcLow-1:0]}
  );
  assign ack_well_formed = ack_head_valid && ack_head.head && ack_head.tail && !ack_head.poison &&
      (ack_header.pkt_type == PKT_ACK);
  assign ack_crc_good = (ack_crc == ack_header.bcast);
  assign ack_for_port = (ack_header.dest == port_index_i);
  assign ack_misroute = ack_well_formed && ack_crc_good && !ack_for_port;

  assign rx_tx_ack_rcv_valid_o = ack_well_formed && ack_crc_good && ack_for_port;
  assign rx_tx_ack_rcv_o.source = ack_header.source;
  assign rx_tx_ack_rcv_o.space = ack_header.space;
  assign rx_tx_ack_rcv_o.nack = ack_header.retransmit;
  assign rx_tx_ack_rcv_o.seq = ack_header.seq;
  assign rx_tx_ack_rcv_o.gen = ack_header.gen;

  // LINK RESPONSE
  logic data_blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_blocked_q <= 1'b0;
    end else begin
      data_blocked_q <= data_head_valid && !data_pop;
    end
  end

  assign rx_fabric_rsp_o.credit  = {ack_credit, data_credit};
  assign rx_fabric_rsp_o.empty   = {ack_empty, data_empty};
  assign rx_fabric_rsp_o.blocked = {1'b0, data_blocked_q};

  // FAULT EVENTS
  // A data head and an acknowledgment can both be misrouted in one cycle, so misroutes
  // wait in a small saturating count and leave one per cycle.
  localparam int unsigned PendingWidth = 2;

  uk_link_event_t                    event_q;
  logic           [PendingWidth-1:0] misroute_pending_q;
  logic           [  PendingWidth:0] misroute_pending_sum;
  logic           [PendingWidth-1:0] misroute_pending_d;
  logic                              misroute_out;
  logic                              head_misroute_event;

  assign head_misroute_event = head_fire && !head_malformed && head_misroute;
  assign misroute_pending_sum = (PendingWidth + 1)'(misroute_pending_q) +
      (PendingWidth + 1)'(head_misroute_event) + (PendingWidth + 1)'(ack_misroute);
  assign misroute_out = (misroute_pending_sum != '0);

  always_comb begin
    if (misroute_pending_sum > (PendingWidth + 1)'({PendingWidth{1'b1}}) + 1'b1) begin
      misroute_pending_d = '1;
    end else begin
      misroute_pending_d = PendingWidth'(misroute_pending_sum - (PendingWidth + 1)'(misroute_out));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      misroute_pending_q <= '0;
    end else begin
      event_q.parity <= link_parity_event;
      event_q.misroute <= misroute_out;
      event_q.watchdog <= 1'b0;
      event_q.overflow <= data_overflow || ack_overflow;
      misroute_pending_q <= misroute_pending_d;
    end
  end

  assign rx_fault_event_o = event_q;

  // PARTITION STATUS
  logic [DataCountWidth-1:0] mcast_entries_q;
  logic                      mcast_entry_push;
  logic                      mcast_entry_pop;

  assign mcast_entry_push = link_data_push && !data_overflow && link_entry.mcast;
  assign mcast_entry_pop  = data_pop && data_head.mcast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcast_entries_q <= '0;
    end else if (mcast_entry_push != mcast_entry_pop) begin
      mcast_entries_q <= mcast_entry_push ? mcast_entries_q + 1'b1 : mcast_entries_q - 1'b1;
    end
  end

  assign rx_part_mcast_present_o = (mcast_entries_q != '0) ||
      ((state_q != RxIdle) && (packet_space_q == SPACE_MULTICAST)) ||
      (out_valid_q && out_mcast_space_q);
  assign rx_part_idle_o = ack_queue_empty && data_empty && ack_empty && (state_q == RxIdle) &&
      !out_valid_q;

  // PREVIOUS-GENERATION HEADS
  // Heads waiting in each FIFO are counted per generation field. A data head leaves only
  // through its header check and an acknowledgment only through the hand-over to the tx,
  // so a count falls exactly when its head has been checked.
  localparam int unsigned NumGens = 1 << GenWidth;

  logic [ NumGens-1:0][DataCountWidth-1:0] stale_data_count_q;
  logic [ NumGens-1:0][ AckCountWidth-1:0] stale_ack_count_q;
  logic [GenWidth-1:0]                     stale_gen;
  logic                                    stale_data_push;
  logic                                    stale_ack_push;
  logic                                    stale_ack_pop;

  assign stale_data_push = link_data_push && !data_overflow && fabric_rx_flit_i.head;
  assign stale_ack_push  = link_ack_push && !ack_overflow && fabric_rx_flit_i.head;
  assign stale_ack_pop   = ack_head_valid && ack_head.head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_data_count_q <= '0;
      stale_ack_count_q  <= '0;
    end else begin
      for (int unsigned gen = 0; gen < NumGens; gen++) begin
        if ((stale_data_push && (link_header.gen == GenWidth'(gen))) !=
            (head_fire && (head_header.gen == GenWidth'(gen)))) begin
          stale_data_count_q[gen] <= (stale_data_push && (link_header.gen == GenWidth'(gen))) ?
              stale_data_count_q[gen] + 1'b1 : stale_data_count_q[gen] - 1'b1;
        end
        if ((stale_ack_push && (link_header.gen == GenWidth'(gen))) !=
            (stale_ack_pop && (ack_header.gen == GenWidth'(gen)))) begin
          stale_ack_count_q[gen] <= (stale_ack_push && (link_header.gen == GenWidth'(gen))) ?
              stale_ack_count_q[gen] + 1'b1 : stale_ack_count_q[gen] - 1'b1;
        end
      end
    end
  end

  assign stale_gen = fault_rx_gen_i - 1'b1;
  assign rx_fault_stale_o = (stale_data_count_q[stale_gen] != '0) ||
      (stale_ack_count_q[stale_gen] != '0);

  // UNUSED
  // Path, retransmit and resync bits that no check reads, the multicast tag of the
  // acknowledgment VC and the FIFO counts are left to the bound checker.
  logic unused_status;
  assign unused_status = ^{data_count, ack_count, ack_queue_overflow, ack_queue_credit,
                           ack_head.mcast, link_header, head_header.path, head_header.retransmit,
                           ack_header.path, ack_header.resync};

endmodule
