// Epoch buffer pointers: write, commit and release, replay compare after a rollback, room.
module uk_ls_epoch
  import uk_ls_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // VOTE AND RECOVERY
    input  uk_ls_vote_beat_t     vote_epoch_beat_i,
    input  uk_ls_epoch_command_t recovery_epoch_command_i,
    output logic                 epoch_vote_room_o,

    // EGRESS
    input  logic [BufferPtrWidth-1:0] egress_epoch_sent_i,
    output logic [BufferPtrWidth-1:0] epoch_egress_release_o,

    // EVENTS AND STATUS
    output uk_ls_epoch_event_t  epoch_all_event_o,
    output uk_ls_epoch_status_t epoch_csr_status_o,

    // RAM PORT A
    output uk_ls_ram_request_t                epoch_ram_request_o,
    // The copies of last serve the egress only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [RamWidth-1:0] ram_epoch_data_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned UsedWidth = BufferPtrWidth + 1;

  // POINTERS
  logic [BufferPtrWidth-1:0] write_ptr_q;
  logic [BufferPtrWidth-1:0] commit_ptr_q;
  logic [BufferPtrWidth-1:0] release_ptr_q;
  logic [   OffsetWidth-1:0] release_count_q;
  logic                      halted_q;
  logic [   OffsetWidth-1:0] write_count;
  logic                      replaying;

  assign write_count = OffsetWidth'(write_ptr_q - commit_ptr_q);
  assign replaying   = write_count < release_count_q;

  // REPLAY COMPARE
  // The reference read on port A returns in the cycle after the beat, where the stored word
  // is compared with the code word of the registered beat.
  typedef struct packed {
    uk_ls_stored_beat_t         beat;
    logic [CheckWidth-1:0]      check;
    logic [BufferAddrWidth-1:0] slot;
    logic [OffsetWidth-1:0]     offset;
  } compare_t;

  localparam int unsigned TreeLevels = $clog2(CodeWidth);

  function automatic logic two_or_more(input logic [CodeWidth-1:0] bits);
    logic [2**TreeLevels-1:0] any;
    logic [2**TreeLevels-1:0] many;
    any  = (2 ** TreeLevels)'(bits);
    many = '0;
    for (int level = TreeLevels - 1; level >= 0; level--) begin
      for (int unsigned index = 0; index < 2 ** level; index++) begin
        many[index] = many[2*index] || many[2*index+1] || (any[2*index] && any[2*index+1]);
        any[index]  = any[2*index] || any[2*index+1];
      end
    end
    return many[0];
  endfunction

  logic                           compare_valid_q;
  compare_t                       compare_q;
  // Only the error flags of the decoded reference are used.
  /* verilator lint_off UNUSEDSIGNAL */
  uk_ls_decoded_t                 reference;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           command;
  logic                           compare_valid;
  logic                           beat_mismatch;
  logic           [CodeWidth-1:0] difference;

  assign reference = secded_decode(
      ram_epoch_data_i[StoredWidth-1:0], ram_epoch_data_i[StoredWidth+:CheckWidth]
  );
  assign command = recovery_epoch_command_i.rollback || recovery_epoch_command_i.realign;

  // A rollback in the cycle of a compare moves the write pointer under the read, so the
  // compare is discarded and the re-execution is compared again.
  assign compare_valid = compare_valid_q && !command;

  // The macro output arrives late in the cycle, so the mismatch is taken from the code
  // words instead of the corrected beat. A word that differs from the code word of the beat
  // in one bit decodes to the beat, one that differs in two bits is uncorrected, and one
  // that differs in more and is not uncorrected decodes to another beat.
  assign difference = ram_epoch_data_i[CodeWidth-1:0] ^ {compare_q.check, compare_q.beat};
  assign beat_mismatch = compare_valid && !reference.uncorrected && two_or_more(difference);

  // BEAT FROM THE VOTE
  // The RAM request does not wait for the compare of the beat before, so the path from the
  // macro output through the decode ends in flops. A beat written in the cycle of a
  // mismatch lands in the free slot at the release pointer and is not released.
  logic ram_take;
  logic take;
  logic take_marker;
  logic take_beat;
  logic marker_mismatch;
  logic commit;
  logic replay_read;
  logic write;

  assign ram_take = vote_epoch_beat_i.valid && !vote_epoch_beat_i.marker && !halted_q && !command;
  assign take = vote_epoch_beat_i.valid && !halted_q && !beat_mismatch && !command;
  assign take_marker = take && vote_epoch_beat_i.marker;
  assign take_beat = take && !vote_epoch_beat_i.marker;
  assign marker_mismatch = take_marker && replaying;
  assign commit = take_marker && !replaying;
  assign replay_read = take_beat && replaying;
  assign write = take_beat && !replaying;

  // RAM REQUEST
  logic [CheckWidth-1:0] check;

  assign check = secded_encode(vote_epoch_beat_i.beat);

  always_comb begin
    epoch_ram_request_o                               = '0;
    epoch_ram_request_o.enable                        = ram_take;
    epoch_ram_request_o.write                         = !replaying;
    epoch_ram_request_o.addr                          = write_ptr_q[BufferAddrWidth-1:0];
    epoch_ram_request_o.data[StoredWidth-1:0]         = vote_epoch_beat_i.beat;
    epoch_ram_request_o.data[StoredWidth+:CheckWidth] = check;
    epoch_ram_request_o.data[RamLastCopyLow]          = vote_epoch_beat_i.beat.last;
    epoch_ram_request_o.data[RamLastCopyHigh]         = vote_epoch_beat_i.beat.last;
  end

  // POINTER UPDATE
  logic [BufferPtrWidth-1:0] write_ptr_d;
  logic [BufferPtrWidth-1:0] commit_ptr_d;
  logic [BufferPtrWidth-1:0] release_ptr_d;
  logic [   OffsetWidth-1:0] release_count_d;
  logic                      halted_d;

  always_comb begin
    write_ptr_d     = write_ptr_q;
    commit_ptr_d    = commit_ptr_q;
    release_ptr_d   = release_ptr_q;
    release_count_d = release_count_q;
    halted_d        = halted_q || beat_mismatch || marker_mismatch;
    if (recovery_epoch_command_i.realign) begin
      // The released beats of the abandoned epoch stay behind the commit pointer until
      // they are sent, and the new alignment writes after them.
      write_ptr_d     = release_ptr_q;
      commit_ptr_d    = release_ptr_q;
      release_count_d = '0;
      halted_d        = 1'b0;
    end else if (recovery_epoch_command_i.rollback) begin
      write_ptr_d = commit_ptr_q;
      halted_d    = 1'b0;
    end else if (commit) begin
      commit_ptr_d    = write_ptr_q;
      release_count_d = '0;
    end else if (replay_read) begin
      write_ptr_d = write_ptr_q + 1'b1;
    end else if (write) begin
      write_ptr_d     = write_ptr_q + 1'b1;
      release_ptr_d   = release_ptr_q + 1'b1;
      release_count_d = release_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q     <= '0;
      commit_ptr_q    <= '0;
      release_ptr_q   <= '0;
      release_count_q <= '0;
      halted_q        <= 1'b0;
    end else begin
      write_ptr_q     <= write_ptr_d;
      commit_ptr_q    <= commit_ptr_d;
      release_ptr_q   <= release_ptr_d;
      release_count_q <= release_count_d;
      halted_q        <= halted_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= replay_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay_read) begin
      compare_q.beat   <= vote_epoch_beat_i.beat;
      compare_q.check  <= check;
      compare_q.slot   <= write_ptr_q[BufferAddrWidth-1:0];
      compare_q.offset <= write_count;
    end
  end

  // ROOM
  // Room is registered, so it must cover the beat in c2 now, a beat the vote may classify
  // in this cycle and the one it may classify in the next.
  logic [BufferPtrWidth-1:0] sent_distance;
  logic [BufferPtrWidth-1:0] commit_distance;
  logic [     UsedWidth-1:0] used;
  logic [     UsedWidth-1:0] claimed;
  logic                      room_q;

  assign sent_distance = release_ptr_q - egress_epoch_sent_i;
  assign commit_distance = release_ptr_q - commit_ptr_q;
  assign used = UsedWidth'((sent_distance > commit_distance) ? sent_distance : commit_distance);
  assign claimed = used + UsedWidth'(vote_epoch_beat_i.valid) + UsedWidth'(room_q) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= claimed <= UsedWidth'(BufferDepth);
    end
  end

  // EVENTS AND STATUS
  uk_ls_epoch_event_t  event_q;
  uk_ls_epoch_status_t status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q.commit             <= commit;
      event_q.number             <= vote_epoch_beat_i.beat.data[EpochWidth-1:0];
      event_q.mismatch           <= beat_mismatch || marker_mismatch;
      event_q.offset             <= beat_mismatch ? compare_q.offset : write_count;
      event_q.memory.corrected   <= compare_valid_q && reference.corrected;
      event_q.memory.uncorrected <= compare_valid_q && reference.uncorrected;
      event_q.memory.slot        <= compare_q.slot;
    end
  end

  // The status is decoded from the pointer flops, which hold the same values as flops
  // loaded from the next-state logic would, without the path from the compare.
  assign status.replaying       = replaying;
  assign status.halted          = halted_q;
  assign status.release_count   = release_count_q;

  // OUTPUTS
  assign epoch_vote_room_o      = room_q;
  assign epoch_egress_release_o = release_ptr_q;
  assign epoch_all_event_o      = event_q;
  assign epoch_csr_status_o     = status;

endmodule
