// Egress: AXI4-Stream master fed from the epoch buffer through a prefetch queue.
module uk_ls_egress
  import uk_ls_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // EPOCH BUFFER
    input  logic                [BufferPtrWidth-1:0] epoch_egress_release_i,
    output logic                [BufferPtrWidth-1:0] egress_epoch_sent_o,
    output uk_ls_ram_read_t                          egress_ram_request_o,
    // Bits outside the code and the copies of last are written as zero and not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                [      RamWidth-1:0] ram_egress_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output uk_ls_memory_event_t                      egress_csr_memory_o,

    // SINK
    output logic                 ls_sink_tvalid_o,
    input  logic                 sink_ls_tready_i,
    output logic [DataWidth-1:0] ls_sink_tdata_o,
    output logic                 ls_sink_tlast_o,
    output logic [DestWidth-1:0] ls_sink_tdest_o,
    output logic [UserWidth-1:0] ls_sink_tuser_o
);

  localparam int unsigned QueueCountWidth = $clog2(PrefetchDepth + 1);

  typedef struct packed {
    logic               error;
    uk_ls_stored_beat_t beat;
  } entry_t;

  // READ ISSUE
  logic [ BufferPtrWidth-1:0] read_ptr_q;
  logic                       read_valid_q;  // read data arrives in this cycle
  logic [BufferAddrWidth-1:0] read_slot_q;
  logic [QueueCountWidth-1:0] queue_count;
  logic                       issue;

  assign issue = (read_ptr_q != epoch_egress_release_i) &&
      (queue_count + QueueCountWidth'(read_valid_q) < QueueCountWidth'(PrefetchDepth));

  assign egress_ram_request_o.enable = issue;
  assign egress_ram_request_o.addr = read_ptr_q[BufferAddrWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q   <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      if (issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_slot_q <= read_ptr_q[BufferAddrWidth-1:0];
    end
  end

  // DECODE
  // The end of the packet comes from the majority of the three copies of last, so a
  // double error that hits last still closes the packet at the right beat.
  uk_ls_decoded_t decoded;
  logic           last_vote;
  logic           packet_error_q;  // a double error earlier in the open packet
  entry_t         decoded_entry;

  assign decoded = secded_decode(
      ram_egress_data_i[StoredWidth-1:0], ram_egress_data_i[StoredWidth+:CheckWidth]
  );
  assign last_vote = (ram_egress_data_i[DataWidth] && ram_egress_data_i[RamLastCopyLow]) ||
      (ram_egress_data_i[DataWidth] && ram_egress_data_i[RamLastCopyHigh]) ||
      (ram_egress_data_i[RamLastCopyLow] && ram_egress_data_i[RamLastCopyHigh]);

  always_comb begin
    decoded_entry.beat      = decoded.beat;
    decoded_entry.beat.last = last_vote;
    decoded_entry.error     = last_vote && (packet_error_q || decoded.uncorrected);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_error_q <= 1'b0;
    end else if (read_valid_q) begin
      packet_error_q <= !last_vote && (packet_error_q || decoded.uncorrected);
    end
  end

  // PREFETCH QUEUE
  // The queue head is the output register of the port.
  logic   queue_pop;
  logic   queue_head_valid;
  entry_t queue_head;
  // The read issue keeps its own count of the queue, so the full flag is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_pop = queue_head_valid && sink_ls_tready_i;

  uk_ls_fifo #(
      .Width     (StoredWidth + 1),
      .Depth     (PrefetchDepth),
      .CountWidth(QueueCountWidth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (read_valid_q),
      .push_data_i (decoded_entry),
      .pop_i       (queue_pop),
      .head_valid_o(queue_head_valid),
      .head_data_o (queue_head),
      .count_o     (queue_count),
      .full_o      (queue_full)
  );

  // SENT POINTER
  logic [BufferPtrWidth-1:0] sent_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_ptr_q <= '0;
    end else if (queue_pop) begin
      sent_ptr_q <= sent_ptr_q + 1'b1;
    end
  end

  // MEMORY ERRORS
  uk_ls_memory_event_t memory_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memory_q <= '0;
    end else begin
      memory_q.corrected   <= read_valid_q && decoded.corrected;
      memory_q.uncorrected <= read_valid_q && decoded.uncorrected;
      memory_q.slot        <= read_slot_q;
    end
  end

  // OUTPUTS
  assign egress_epoch_sent_o = sent_ptr_q;
  assign egress_csr_memory_o = memory_q;
  assign ls_sink_tvalid_o    = queue_head_valid;
  assign ls_sink_tdata_o     = queue_head.beat.data;
  // The queue storage has no reset, so last and the error flag are gated by valid to
  // leave reset known.
  assign ls_sink_tlast_o     = queue_head_valid && queue_head.beat.last;
  assign ls_sink_tdest_o     = queue_head.beat.dest;
  assign ls_sink_tuser_o     = {queue_head_valid && queue_head.error, queue_head.beat.user};

endmodule
