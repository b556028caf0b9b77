// AXI4-Stream ingress of the transmitter with slot reservation and overlength cut-off.
module uk_ni_tx_ingress
  import uk_pkg::*;
  import uk_ni_tx_pkg::*;
(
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

    input logic part_tx_hold_i,
    input logic [AddrWidth-1:0] free_mask_i,

    // Path of tile_tx_tdest_i, chosen while the first beat arrives
    input logic                path_i,
    input logic                path_available_i,
    input logic                path_wait_i,
    input logic [GenWidth-1:0] gen_i,

    input  logic                 slot_free_valid_i,
    input  logic [SlotWidth-1:0] slot_free_index_i,
    output logic                 slot_allocate_o,

    input  logic        beat_pop_i,
    output logic        beat_valid_o,
    output uk_tx_beat_t beat_o,
    output logic        ingress_busy_o
);

  localparam int unsigned QueueDepth = 3;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  logic                             in_packet_q;
  logic                             discard_q;
  logic        [BeatCountWidth-1:0] beat_count_q;
  logic        [     AddrWidth-1:0] dest_q;
  logic        [     AddrWidth-1:0] bcast_q;
  logic        [     SlotWidth-1:0] slot_q;

  logic                             queue_full;
  logic                             queue_empty;
  logic                             beat_accept;
  logic                             beat_push;
  logic                             beat_overlength;
  uk_tx_beat_t                      beat_in;

  // HANDSHAKE
  // A new packet needs a free slot, and the beats past the 16th are drained without a queue.
  assign tx_tile_tready_o = accept_enable_i && (discard_q || (!queue_full &&
                            (in_packet_q || (slot_free_valid_i && !part_tx_hold_i))));
  assign beat_accept = tile_tx_tvalid_i && tx_tile_tready_o;
  assign beat_overlength = in_packet_q && (beat_count_q == BeatCountWidth'(MaxPayloadBeats));
  assign beat_push = beat_accept && !discard_q;
  assign slot_allocate_o = beat_accept && !in_packet_q;

  always_comb begin
    beat_in.data = tile_tx_tdata_i;
    beat_in.path = path_i;
    beat_in.available = path_available_i;
    beat_in.waiting = path_wait_i;
    beat_in.gen = gen_i;
    beat_in.outside = ((tile_tx_tdest_i ^ port_index_i) & ~free_mask_i) != '0;
    beat_in.multicast = (tile_tx_tuser_i != '0);
    beat_in.first = !in_packet_q;
    beat_in.last = tile_tx_tlast_i || beat_overlength;
    beat_in.overlength = beat_overlength;
    beat_in.dest = in_packet_q ? dest_q : tile_tx_tdest_i;
    beat_in.bcast = in_packet_q ? bcast_q : (tile_tx_tuser_i & free_mask_i);
    beat_in.slot = in_packet_q ? slot_q : slot_free_index_i;
  end

  // PACKET TRACKING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      discard_q <= 1'b0;
      beat_count_q <= '0;
    end else if (beat_accept) begin
      if (tile_tx_tlast_i) begin
        in_packet_q <= 1'b0;
        discard_q <= 1'b0;
        beat_count_q <= '0;
      end else begin
        in_packet_q <= 1'b1;
        discard_q   <= discard_q || beat_overlength;
        if (!discard_q && !beat_overlength) begin
          beat_count_q <= beat_count_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_q  <= '0;
      bcast_q <= '0;
      slot_q  <= '0;
    end else if (slot_allocate_o) begin
      dest_q  <= tile_tx_tdest_i;
      bcast_q <= tile_tx_tuser_i & free_mask_i;
      slot_q  <= slot_free_index_i;
    end
  end

  // BEAT QUEUE
  // A shift queue keeps the head in fixed flops, because the sender's decision starts there.
  // Three entries absorb the cycle of the head flit, so a packet streams in without a gap.
  uk_tx_beat_t [     QueueDepth-1:0] queue_q;
  logic        [QueueCountWidth-1:0] queue_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
    end else if (beat_push && !beat_pop_i) begin
      queue_count_q <= queue_count_q + 1'b1;
    end else if (beat_pop_i && !beat_push) begin
      queue_count_q <= queue_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (beat_pop_i) begin
        if (entry < QueueDepth - 1) begin
          queue_q[entry] <= queue_q[entry+1];
        end
        if (beat_push && (QueueCountWidth'(entry + 1) == queue_count_q)) begin
          queue_q[entry] <= beat_in;
        end
      end else if (beat_push && (QueueCountWidth'(entry) == queue_count_q)) begin
        queue_q[entry] <= beat_in;
      end
    end
  end

  assign beat_o = queue_q[0];
  assign beat_valid_o = (queue_count_q != '0);
  assign queue_full = (queue_count_q == QueueCountWidth'(QueueDepth));
  assign queue_empty = (queue_count_q == '0);

  assign ingress_busy_o = in_packet_q || !queue_empty;

endmodule
