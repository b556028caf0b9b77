// Assertions for the epoch buffer pointers: release once and in order, replay, bounds.
module uk_ls_epoch_chk
  import uk_ls_pkg::*;
// A checker reads only the fields that it checks.
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input uk_ls_vote_beat_t                          vote_epoch_beat_i,
    input uk_ls_epoch_command_t                      recovery_epoch_command_i,
    input logic                 [BufferPtrWidth-1:0] egress_epoch_sent_i,
    input logic                                      epoch_vote_room_o,
    input logic                 [BufferPtrWidth-1:0] epoch_egress_release_o,
    input uk_ls_epoch_event_t                        epoch_all_event_o,
    input uk_ls_epoch_status_t                       epoch_csr_status_o,
    input uk_ls_ram_request_t                        epoch_ram_request_o,
    input logic                 [BufferPtrWidth-1:0] write_ptr_q,
    input logic                 [BufferPtrWidth-1:0] commit_ptr_q,
    input logic                 [BufferPtrWidth-1:0] release_ptr_q,
    input logic                 [   OffsetWidth-1:0] release_count_q,
    input logic                                      halted_q,
    input logic                                      replaying,
    input logic                                      write,
    input logic                                      commit
);
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  // POINTER RELATIONS
  logic [BufferPtrWidth-1:0] epoch_written;
  logic [BufferPtrWidth-1:0] unsent;
  logic                      release_matches_count;
  logic                      written_within_release;
  logic                      count_bound;
  logic                      sent_behind_release;
  logic                      write_at_release;
  logic                      write_to_free_slot;
  logic                      halt_stops;

  assign epoch_written = write_ptr_q - commit_ptr_q;
  assign unsent = release_ptr_q - egress_epoch_sent_i;
  assign release_matches_count = release_ptr_q == commit_ptr_q + BufferPtrWidth'(release_count_q);
  assign written_within_release = epoch_written <= BufferPtrWidth'(release_count_q);
  assign count_bound = release_count_q <= OffsetWidth'(MaxEpochBeats);
  assign sent_behind_release = unsent <= BufferPtrWidth'(BufferDepth);
  assign write_at_release = !write || write_ptr_q == release_ptr_q;
  assign write_to_free_slot = !(epoch_ram_request_o.enable && epoch_ram_request_o.write) ||
      unsent < BufferPtrWidth'(BufferDepth);
  assign halt_stops = !halted_q || (!write && !commit);

  // RELEASE STEP
  // The release pointer moves by one, and only for a beat written at the release pointer,
  // so a beat compared during a replay is never released again.
  logic [BufferPtrWidth-1:0] release_past_q;
  logic                      write_past_q;
  logic                      past_valid_q;
  logic                      release_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q   <= 1'b0;
      release_past_q <= '0;
      write_past_q   <= 1'b0;
    end else begin
      past_valid_q   <= 1'b1;
      release_past_q <= release_ptr_q;
      write_past_q   <= write && write_ptr_q == release_ptr_q;
    end
  end

  assign release_step = !past_valid_q || (release_ptr_q == release_past_q) ||
      (write_past_q && release_ptr_q == release_past_q + 1'b1);

`ifdef FORMAL
  // PROOF FORM
  always_ff @(posedge clk_i) begin
    if (rst_ni && reset_seen) begin
      assert (release_matches_count);
      assert (written_within_release);
      assert (count_bound);
      assert (write_at_release);
      assert (halt_stops);
      assert (release_step);
      assert (!(epoch_all_event_o.commit && epoch_all_event_o.mismatch));
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // POINTER BOUNDS
  a_release_matches_count :
  assert property (release_matches_count);
  a_written_within_release :
  assert property (written_within_release);
  a_count_bound :
  assert property (count_bound);
  a_sent_behind_release :
  assert property (sent_behind_release);

  // RELEASE ONCE AND IN ORDER
  a_write_at_release :
  assert property (write_at_release);
  a_write_to_free_slot :
  assert property (write_to_free_slot);
  a_release_step :
  assert property (release_step);
  a_replay_never_releases :
  assert property (replaying |=> $stable(release_ptr_q));
  a_release_from_flop :
  assert property (epoch_egress_release_o == release_ptr_q);
  a_ram_write_slot :
  assert property (epoch_ram_request_o.enable && epoch_ram_request_o.write |->
      epoch_ram_request_o.addr == release_ptr_q[BufferAddrWidth-1:0]);

  // HALT, COMMIT AND MISMATCH
  a_halt_stops :
  assert property (halt_stops);
  a_commit_or_mismatch :
  assert property (!(epoch_all_event_o.commit && epoch_all_event_o.mismatch));
  a_mismatch_halts :
  assert property (epoch_all_event_o.mismatch |-> halted_q);
  a_commit_clears_count :
  assert property (commit |=> release_count_q == '0);
  a_rollback_keeps_count :
  assert property (recovery_epoch_command_i.rollback && !recovery_epoch_command_i.realign |=>
      write_ptr_q == commit_ptr_q && $stable(
      release_count_q
  ) && !halted_q);
  a_realign_clears_count :
  assert property (recovery_epoch_command_i.realign |=> write_ptr_q == commit_ptr_q &&
      release_count_q == '0 && !halted_q);
`endif

endmodule

bind uk_ls_epoch uk_ls_epoch_chk u_ls_epoch_chk (.*);
