// Abstract interchange box for the fabric proofs: free outputs bound by the box contract.
module uk_box
  import uk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [StageWidth-1:0] stage_i,
    input logic [AddrWidth-1:0] box_index_i,
    input uk_flit_t [1:0] in_flit_i,
    output uk_link_rsp_t [1:0] in_rsp_o,
    output uk_flit_t [1:0] out_flit_o,
    input uk_link_rsp_t [1:0] out_rsp_i,
    input logic forced_i,
    input logic [1:0] in_dead_i,
    input logic [1:0] out_dead_i,
    input logic [1:0][NumVcs-1:0] out_hold_i,
    input logic [1:0] out_resync_i,
    input logic [TimerWidth-1:0] watchdog_limit_i,
    input logic [1:0][GenWidth-1:0] in_gen_i,
    output logic [1:0] in_parity_error_o,
    output logic [1:0] in_misroute_o,
    output logic [1:0] in_overflow_o,
    output logic [1:0] in_firewall_drop_o,
    output logic [1:0] out_watchdog_o,
    output logic [1:0][NumVcs-1:0] out_worm_open_o,
    output logic [1:0][NumVcs-1:0] out_credits_home_o,
    output logic [1:0] in_mcast_present_o,
    output logic [1:0] in_stale_o,
    output logic [1:0][NumVcs-1:0][$clog2(DataFifoDepth+1)-1:0] in_fifo_count_o,
    output logic [1:0][NumVcs-1:0][CreditWidth-1:0] out_credit_count_o
);

  // FREE OUTPUTS
  // Each group of outputs comes from a black box, which the proof script replaces by a
  // value free in every cycle (cutpoint -blackbox).
  uk_free #(.Width($bits(in_rsp_o))) u_in_rsp (.value_o(in_rsp_o));
  uk_free #(.Width($bits(out_flit_o))) u_out_flit (.value_o(out_flit_o));
  uk_free #(.Width($bits(in_parity_error_o))) u_in_parity_error (.value_o(in_parity_error_o));
  uk_free #(.Width($bits(in_misroute_o))) u_in_misroute (.value_o(in_misroute_o));
  uk_free #(.Width($bits(in_overflow_o))) u_in_overflow (.value_o(in_overflow_o));
  uk_free #(.Width($bits(in_firewall_drop_o))) u_in_firewall_drop (.value_o(in_firewall_drop_o));
  uk_free #(.Width($bits(out_watchdog_o))) u_out_watchdog (.value_o(out_watchdog_o));
  uk_free #(.Width($bits(out_worm_open_o))) u_out_worm_open (.value_o(out_worm_open_o));
  uk_free #(.Width($bits(out_credits_home_o))) u_out_credits_home (.value_o(out_credits_home_o));
  uk_free #(.Width($bits(in_mcast_present_o))) u_in_mcast_present (.value_o(in_mcast_present_o));
  uk_free #(.Width($bits(in_stale_o))) u_in_stale (.value_o(in_stale_o));
  uk_free #(.Width($bits(in_fifo_count_o))) u_in_fifo_count (.value_o(in_fifo_count_o));
  uk_free #(.Width($bits(out_credit_count_o))) u_out_credit_count (.value_o(out_credit_count_o));

  // WATCHED HEADS
  // Only the watched-head tasks define UK_WATCH_HEADS, so the others stay as small as before.
`ifdef UK_WATCH_HEADS
  // Free here, the harness holds them equal to its own watched headers.
  logic [1:0][DataWidth-1:0] watch_header;
  logic [1:0][1:0][1:0][$clog2(DataFifoDepth+1):0] watch_held;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] watch_out;
  logic [1:0] watch_rule;
  logic [1:0][1:0] watch_flush;
  logic [1:0][1:0][1:0][1:0] watch_route;
  logic [1:0][1:0][1:0][DataFifoDepth:0] watch_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  uk_free #(.Width($bits(watch_header))) u_watch_header (.value_o(watch_header));

  uk_box_watch_contract #(
      .Assume(1'b1)
  ) u_watch_contract (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stage_i        (stage_i),
      .box_index_i    (box_index_i),
      .in_flit_i      (in_flit_i),
      .out_flit_o     (out_flit_o),
      .in_dead_i      (in_dead_i),
      .in_fifo_count_o(in_fifo_count_o),
      .watch_header_i (watch_header),
      .watch_held_o   (watch_held),
      .watch_route_o  (watch_route),
      .watch_slot_o   (watch_slot),
      .watch_out_o    (watch_out),
      .rule_o         (watch_rule),
      .flush_o        (watch_flush)
  );
`endif

  // CONTRACT
  uk_box_contract #(
      .Assume(1'b1)
  ) u_contract (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stage_i           (stage_i),
      .in_flit_i         (in_flit_i),
      .in_rsp_o          (in_rsp_o),
      .out_flit_o        (out_flit_o),
      .out_rsp_i         (out_rsp_i),
      .forced_i          (forced_i),
      .in_dead_i         (in_dead_i),
      .out_resync_i      (out_resync_i),
      .out_worm_open_o   (out_worm_open_o),
      .out_credits_home_o(out_credits_home_o),
      .in_fifo_count_o   (in_fifo_count_o),
      .out_credit_count_o(out_credit_count_o)
  );

endmodule
