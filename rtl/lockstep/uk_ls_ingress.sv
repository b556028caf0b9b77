// Replica ingress: AXI4-Stream slave, framing check and skew FIFO of one replica.
module uk_ls_ingress
  import uk_ls_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic accept_enable_i,

    // REPLICA STREAM
    input  logic                 replica_ls_tvalid_i,
    output logic                 ls_replica_tready_o,
    input  logic [DataWidth-1:0] replica_ls_tdata_i,
    input  logic                 replica_ls_tlast_i,
    input  logic [DestWidth-1:0] replica_ls_tdest_i,
    input  logic [UserWidth-1:0] replica_ls_tuser_i,

    // CONTROL AND VOTE
    input  uk_ls_ingress_mode_e recovery_ingress_mode_i,
    input  logic                vote_ingress_pop_i,
    input  logic                vote_ingress_seek_i,
    output uk_ls_head_t         ingress_vote_head_o
);

  localparam int unsigned EntryWidth = BeatWidth + 1;  // framing flag and beat

  typedef struct packed {
    logic        framing;
    uk_ls_beat_t beat;
  } entry_t;

  // MODE DECODE
  logic aligned_q;  // the first marker of this alignment has been pushed
  logic run_mode;
  logic align_mode;
  logic discard_mode;
  logic seeking;

  assign run_mode     = recovery_ingress_mode_i == INGRESS_RUN;
  assign align_mode   = recovery_ingress_mode_i == INGRESS_ALIGN;
  assign discard_mode = recovery_ingress_mode_i == INGRESS_DISCARD;
  assign seeking      = align_mode && !aligned_q;

  // FIFO
  logic                        fifo_push;
  entry_t                      fifo_push_entry;
  logic                        fifo_pop;
  logic                        fifo_head_valid;
  entry_t                      fifo_head_entry;
  // The ingress needs only the full flag of the count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [FifoCountWidth-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        fifo_full;

  uk_ls_fifo #(
      .Width     (EntryWidth),
      .Depth     (FifoDepth),
      .CountWidth(FifoCountWidth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (discard_mode),
      .push_i      (fifo_push),
      .push_data_i (fifo_push_entry),
      .pop_i       (fifo_pop),
      .head_valid_o(fifo_head_valid),
      .head_data_o (fifo_head_entry),
      .count_o     (fifo_count),
      .full_o      (fifo_full)
  );

  // HANDSHAKE
  logic        accept;
  uk_ls_beat_t in_beat;

  assign ls_replica_tready_o = accept_enable_i &&
      (discard_mode || ((run_mode || align_mode) && !fifo_full));
  assign accept = replica_ls_tvalid_i && ls_replica_tready_o;

  assign in_beat.marker = replica_ls_tuser_i[MarkerBit];
  assign in_beat.user = replica_ls_tuser_i[PassUserWidth-1:0];
  assign in_beat.dest = replica_ls_tdest_i;
  assign in_beat.last = replica_ls_tlast_i;
  assign in_beat.data = replica_ls_tdata_i;

  // While seeking with an empty FIFO the beats before the first marker are dropped. With
  // beats still queued behind a marker that the vote dropped as too old, every beat is
  // pushed and the queue is searched from its head instead.
  assign fifo_push = accept &&
      (run_mode || (align_mode && (aligned_q || fifo_head_valid || in_beat.marker)));

  // FRAMING
  logic [PacketCountWidth-1:0] packet_beats_q;  // beats of the open packet
  logic                        framing_error;
  logic                        framing_restart;

  assign framing_error = in_beat.marker ? (!in_beat.last || packet_beats_q != '0) :
      (packet_beats_q == PacketCountWidth'(MaxPacketBeats));
  assign framing_restart = discard_mode || (seeking && !fifo_head_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_beats_q <= '0;
    end else if (framing_restart) begin
      packet_beats_q <= '0;
    end else if (fifo_push) begin
      if (framing_error || in_beat.marker || in_beat.last) begin
        packet_beats_q <= '0;
      end else begin
        packet_beats_q <= packet_beats_q + 1'b1;
      end
    end
  end

  assign fifo_push_entry.framing = framing_error;
  assign fifo_push_entry.beat    = in_beat;

  // ALIGNMENT
  logic seek_drop;
  logic aligned_set;

  assign seek_drop = seeking && fifo_head_valid && !fifo_head_entry.beat.marker;
  assign aligned_set = seeking && (fifo_head_valid ? fifo_head_entry.beat.marker :
      (accept && in_beat.marker));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_q <= 1'b0;
    end else if (!align_mode || vote_ingress_seek_i) begin
      aligned_q <= 1'b0;
    end else if (aligned_set) begin
      aligned_q <= 1'b1;
    end
  end

  // HEAD
  assign ingress_vote_head_o.valid = fifo_head_valid && !seeking;
  assign ingress_vote_head_o.framing = fifo_head_entry.framing;
  assign ingress_vote_head_o.beat = fifo_head_entry.beat;

  assign fifo_pop = (vote_ingress_pop_i && ingress_vote_head_o.valid) || seek_drop;

endmodule
