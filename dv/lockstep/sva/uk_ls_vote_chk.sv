// Assertions for the vote: release only on agreement, pops, in-sync set and offset.
module uk_ls_vote_chk
  import uk_ls_pkg::*;
// A checker reads only the fields that it checks.
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input uk_ls_cfg_t                             csr_all_cfg_i,
    input uk_ls_head_t          [NumReplicas-1:0] ingress_vote_head_i,
    input logic                 [NumReplicas-1:0] vote_ingress_pop_o,
    input logic                 [NumReplicas-1:0] vote_ingress_seek_o,
    input logic                                   epoch_vote_room_i,
    input uk_ls_vote_control_t                    recovery_vote_control_i,
    input uk_ls_epoch_command_t                   recovery_epoch_command_i,
    input uk_ls_vote_beat_t                       vote_epoch_beat_o,
    input uk_ls_vote_event_t                      vote_all_event_o,
    input logic                 [NumReplicas-1:0] vote_all_sync_o,
    input logic                 [NumReplicas-1:0] in_sync,
    input logic                                   waiting_q,
    input logic                 [OffsetWidth-1:0] offset_q
);
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  // VOTED HEADS OF THE LAST CYCLE
  // The heads taken in c1 are kept so that the beat of c2 can be checked against them.
  uk_ls_head_t [NumReplicas-1:0] taken_head_q;
  logic        [NumReplicas-1:0] taken_q;
  logic                          single_q;
  logic        [            1:0] agreeing;

  always_ff @(posedge clk_i) begin
    taken_head_q <= ingress_vote_head_i;
    taken_q      <= vote_ingress_pop_o & in_sync & ~vote_ingress_seek_o;
    single_q     <= recovery_vote_control_i.single;
  end

  always_comb begin
    agreeing = '0;
    for (int replica = 0; replica < NumReplicas; replica++) begin
      if (taken_q[replica] && !taken_head_q[replica].framing &&
          taken_head_q[replica].beat.marker == vote_epoch_beat_o.marker &&
          {taken_head_q[replica].beat.user, taken_head_q[replica].beat.dest,
           taken_head_q[replica].beat.last, taken_head_q[replica].beat.data} ==
          vote_epoch_beat_o.beat) begin
        agreeing = agreeing + 1'b1;
      end
    end
  end

  logic released_on_agreement;
  logic pops_in_sync;
  logic pops_allowed;

  assign released_on_agreement = !vote_epoch_beat_o.valid || agreeing >= 2'd2 ||
      (single_q && agreeing >= 2'd1);
  assign pops_in_sync = (vote_ingress_pop_o & ~in_sync) == '0;
  assign pops_allowed = vote_ingress_pop_o == '0 || (epoch_vote_room_i &&
      recovery_vote_control_i.enable && !waiting_q && !recovery_vote_control_i.resume);

  // OFFSET WITHIN THE EPOCH
  // The offset steps by one per written beat and restarts only at an agreed marker, a
  // rollback or an alignment, whose pulse reaches the vote one cycle before its effect.
  logic [OffsetWidth-1:0] offset_before_q;
  logic                   restored_q;
  logic                   epoch_boundary;
  logic                   offset_steps;
  logic                   offset_restarts;

  always_ff @(posedge clk_i) begin
    offset_before_q <= offset_q;
    restored_q <= recovery_epoch_command_i.rollback || recovery_epoch_command_i.realign;
  end

  assign epoch_boundary = restored_q || (vote_all_event_o.valid && vote_all_event_o.marker &&
      vote_all_event_o.outcome inside {OUTCOME_AGREED, OUTCOME_AGREED_DISSENT, OUTCOME_SINGLE});
  assign offset_steps = offset_q == offset_before_q || offset_q == offset_before_q + 1'b1 ||
      (offset_q == '0 && epoch_boundary);
  assign offset_restarts = !epoch_boundary || offset_q == '0;

`ifdef FORMAL
  // PROOF FORM
  logic past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && reset_seen && past_valid_q) begin
      assert (released_on_agreement);
      assert (pops_in_sync);
      assert (pops_allowed);
      assert (offset_q <= OffsetWidth'(MaxEpochBeats));
      assert (offset_steps);
      assert (offset_restarts);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // RELEASE ON AGREEMENT
  a_release_on_agreement :
  assert property ($past(rst_ni) |-> released_on_agreement);
  a_beat_has_event :
  assert property (vote_epoch_beat_o.valid |-> vote_all_event_o.valid &&
      vote_all_event_o.outcome inside {OUTCOME_AGREED, OUTCOME_AGREED_DISSENT, OUTCOME_SINGLE});
  a_split_releases_nothing :
  assert property (vote_all_event_o.valid && vote_all_event_o.outcome == OUTCOME_SPLIT
      |-> !vote_epoch_beat_o.valid && vote_all_event_o.leave == '0);

  // POPS
  a_pops_in_sync :
  assert property (pops_in_sync);
  a_pops_allowed :
  assert property (pops_allowed);
  for (genvar replica = 0; replica < NumReplicas; replica++) begin : g_replica
    a_pop_valid_head :
    assert property (vote_ingress_pop_o[replica] |-> ingress_vote_head_i[replica].valid);
    a_seek_with_pop :
    assert property (vote_ingress_seek_o[replica] |-> vote_ingress_pop_o[replica] &&
        ingress_vote_head_i[replica].beat.marker);
  end

  // IN-SYNC SET AND OFFSET
  a_sync_shrinks :
  assert property (!$past(
      recovery_vote_control_i.resume
  ) |-> (vote_all_sync_o & ~$past(
      vote_all_sync_o
  )) == '0);
  a_leave_was_in_sync :
  assert property (vote_all_event_o.valid |-> (vote_all_event_o.leave & vote_all_sync_o) == '0);
  a_offset_bound :
  assert property (offset_q <= OffsetWidth'(MaxEpochBeats));
  a_offset_steps :
  assert property (offset_steps);
  a_offset_restarts_at_boundary :
  assert property (offset_restarts);
  a_limit_respected :
  assert property (vote_epoch_beat_o.valid && !vote_epoch_beat_o.marker |->
      vote_all_event_o.offset < $past(
      csr_all_cfg_i.epoch_limit
  ));
  a_no_vote_while_waiting :
  assert property (waiting_q && !recovery_vote_control_i.resume |=> !vote_all_event_o.valid);
`endif

endmodule

bind uk_ls_vote uk_ls_vote_chk u_ls_vote_chk (.*);
