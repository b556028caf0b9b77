// Assertions for the recovery: resyncs at the epoch boundary, the vote's wait and restarts.
module uk_ls_recovery_chk
  import uk_ls_pkg::*;
// A checker reads only the fields that it checks.
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input uk_ls_command_t                          csr_recovery_command_i,
    input uk_ls_vote_event_t                       vote_all_event_i,
    input uk_ls_epoch_event_t                      epoch_all_event_i,
    input uk_ls_vote_control_t                     recovery_vote_control_o,
    input uk_ls_epoch_command_t                    recovery_epoch_command_o,
    input uk_ls_recovery_event_t                   recovery_csr_event_o,
    input logic                  [NumReplicas-1:0] ls_replica_request_o,
    input logic                  [NumReplicas-1:0] ls_replica_command_o,
    input uk_ls_state_e                            state_q,
    input logic                  [NumReplicas-1:0] live_q,
    input logic                  [NumReplicas-1:0] pending_q,
    input logic                  [NumReplicas-1:0] targets_q,
    input logic                                    handshakes_idle,
    input logic                                    restart_held_q
);
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  // EPOCH BOUNDARY
  // A vote event reaches the recovery in the cycle after its heads were voted. Any voted
  // head set other than an agreed marker belongs to the epoch after the boundary, until a
  // rollback or an alignment returns the buffer to its commit pointer.
  logic                   agreed_marker;
  logic                   beat_voted;
  logic                   voted_q;  // a head set voted since the boundary
  logic [NumReplicas-1:0] request_before_q;
  logic [NumReplicas-1:0] resync_rise;
  logic [NumReplicas-1:0] resync_open_q;  // from the rise of a resync until the vote resumes
  logic                   restart_asked;
  logic                   restart_taken;

  assign agreed_marker = vote_all_event_i.valid && vote_all_event_i.marker &&
      vote_all_event_i.outcome inside {OUTCOME_AGREED, OUTCOME_AGREED_DISSENT, OUTCOME_SINGLE};
  assign beat_voted = vote_all_event_i.valid && !agreed_marker;
  assign resync_rise = ls_replica_request_o & ls_replica_command_o & ~request_before_q;
  assign restart_asked = (csr_recovery_command_i.restart || restart_held_q) &&
      state_q == STATE_STOP;
  assign restart_taken = restart_asked && handshakes_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      voted_q          <= 1'b0;
      request_before_q <= '0;
      resync_open_q    <= '0;
    end else begin
      request_before_q <= ls_replica_request_o;
      if (recovery_epoch_command_o.rollback || recovery_epoch_command_o.realign) begin
        voted_q <= 1'b0;
      end else if (vote_all_event_i.valid) begin
        voted_q <= beat_voted;
      end
      if (recovery_vote_control_o.resume) begin
        resync_open_q <= '0;
      end else begin
        resync_open_q <= resync_open_q | resync_rise;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // RESYNC BEFORE THE NEXT EPOCH
  a_resync_at_boundary :
  assert property (resync_rise != '0 |-> !voted_q && !beat_voted);
  a_no_vote_during_resync :
  assert property (resync_open_q != '0 |-> !vote_all_event_i.valid);
  a_commit_targets_taken :
  assert property (epoch_all_event_i.commit && targets_q != '0 && state_q != STATE_STOP |=>
      state_q inside {STATE_RESYNC, STATE_STOP});

  // RESTART
  // A restart accepted in the stopped state is carried out or held, never dropped
  a_restart_held :
  assert property (restart_asked && !handshakes_idle |=> restart_held_q);
  a_restart_held_only_stopped :
  assert property (restart_held_q |-> state_q == STATE_STOP);
  a_restart_taken :
  assert property (restart_taken |=> recovery_csr_event_o.rollback || recovery_csr_event_o.realign);
  a_restart_without_live_aligns :
  assert property (restart_taken && live_q == '0 |=> recovery_epoch_command_o.realign &&
      pending_q == '0 && live_q == $past(
      pending_q | csr_recovery_command_i.readmit
  ));

endmodule

bind uk_ls_recovery uk_ls_recovery_chk u_ls_recovery_chk (.*);
