// Interchange box with its stage fixed by a parameter, for synthesis one stage at a time.
module uk_box_fixed_stage
  import uk_pkg::*;
#(
    parameter int unsigned Stage = 0
) (
    input logic clk_i,
    input logic rst_ni,
    // The port is kept so that this netlist takes the place of a box in the fabric.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [StageWidth-1:0] stage_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  uk_box u_box (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stage_i           (StageWidth'(Stage)),
      .box_index_i       (box_index_i),
      .in_flit_i         (in_flit_i),
      .in_rsp_o          (in_rsp_o),
      .out_flit_o        (out_flit_o),
      .out_rsp_i         (out_rsp_i),
      .forced_i          (forced_i),
      .in_dead_i         (in_dead_i),
      .out_dead_i        (out_dead_i),
      .out_hold_i        (out_hold_i),
      .out_resync_i      (out_resync_i),
      .watchdog_limit_i  (watchdog_limit_i),
      .in_gen_i          (in_gen_i),
      .in_parity_error_o (in_parity_error_o),
      .in_misroute_o     (in_misroute_o),
      .in_overflow_o     (in_overflow_o),
      .in_firewall_drop_o(in_firewall_drop_o),
      .out_watchdog_o    (out_watchdog_o),
      .out_worm_open_o   (out_worm_open_o),
      .out_credits_home_o(out_credits_home_o),
      .in_mcast_present_o(in_mcast_present_o),
      .in_stale_o        (in_stale_o),
      .in_fifo_count_o   (in_fifo_count_o),
      .out_credit_count_o(out_credit_count_o)
  );

endmodule
