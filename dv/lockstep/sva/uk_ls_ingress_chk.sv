// Assertions for the replica ingress.
module uk_ls_ingress_chk
  import uk_ls_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                accept_enable_i,
    input logic                replica_ls_tvalid_i,
    input logic                ls_replica_tready_o,
    input uk_ls_ingress_mode_e recovery_ingress_mode_i,
    input logic                vote_ingress_pop_i,
    input uk_ls_head_t         ingress_vote_head_o,
    input logic                fifo_push,
    input logic                fifo_pop,
    input logic                fifo_head_valid,
    input logic                fifo_full,
    input logic                aligned_q,
    input logic                framing_error,
    input uk_ls_beat_t         in_beat,
    input logic                accept
);

  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // PORT CLOSED AND MODES
  a_closed_before_open :
  assert property (!accept_enable_i |-> !ls_replica_tready_o);
  a_hold_blocks :
  assert property (recovery_ingress_mode_i == INGRESS_HOLD |-> !ls_replica_tready_o);
  a_discard_open :
  assert property (accept_enable_i && recovery_ingress_mode_i == INGRESS_DISCARD
      |-> ls_replica_tready_o);
  a_discard_drops :
  assert property (recovery_ingress_mode_i == INGRESS_DISCARD |-> !fifo_push);
  a_discard_empties :
  assert property (recovery_ingress_mode_i == INGRESS_DISCARD |=> !fifo_head_valid);
  a_push_accepted :
  assert property (fifo_push |-> accept);
  a_full_blocks :
  assert property (fifo_full |-> !ls_replica_tready_o ||
      recovery_ingress_mode_i == INGRESS_DISCARD);

  // HEAD
  a_pop_valid_head :
  assert property (vote_ingress_pop_i |-> ingress_vote_head_o.valid);
  a_head_stays :
  assert property (ingress_vote_head_o.valid && !fifo_pop &&
      recovery_ingress_mode_i inside {INGRESS_RUN, INGRESS_HOLD} &&
      $past(
      recovery_ingress_mode_i
  ) == recovery_ingress_mode_i |=> $stable(
      ingress_vote_head_o
  ));
  a_seek_shows_no_head :
  assert property (recovery_ingress_mode_i == INGRESS_ALIGN && !aligned_q
      |-> !ingress_vote_head_o.valid);
  a_align_keeps_marker :
  assert property (recovery_ingress_mode_i == INGRESS_ALIGN && !aligned_q &&
      !fifo_head_valid && fifo_push |-> in_beat.marker);

  // FRAMING
  a_marker_needs_last :
  assert property (fifo_push && in_beat.marker && !in_beat.last |-> framing_error);

endmodule

bind uk_ls_ingress uk_ls_ingress_chk u_ls_ingress_chk (.*);
