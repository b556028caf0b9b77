// Three boxes at stage m, a middle stage and stage 0 for the box unit testbench.
module uk_box_tb
  import uk_pkg::*;
#(
    parameter int unsigned MiddleStage = 3,
    parameter int unsigned BoxIndex = 21,
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumConfigs = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  uk_flit_t     [NumConfigs-1:0][1:0]             in_flit_i,
    output uk_link_rsp_t [NumConfigs-1:0][1:0]             in_rsp_o,
    output uk_flit_t     [NumConfigs-1:0][1:0]             out_flit_o,
    input  uk_link_rsp_t [NumConfigs-1:0][1:0]             out_rsp_i,
    input  logic         [NumConfigs-1:0]                  forced_i,
    input  logic         [NumConfigs-1:0][1:0]             in_dead_i,
    input  logic         [NumConfigs-1:0][1:0]             out_dead_i,
    input  logic         [NumConfigs-1:0][1:0][NumVcs-1:0] out_hold_i,
    input  logic         [NumConfigs-1:0][1:0]             out_resync_i,
    input  logic         [TimerWidth-1:0]                  watchdog_limit_i,
    output logic         [NumConfigs-1:0][1:0]             in_parity_error_o,
    output logic         [NumConfigs-1:0][1:0]             in_misroute_o,
    output logic         [NumConfigs-1:0][1:0]             in_overflow_o,
    output logic         [NumConfigs-1:0][1:0]             in_firewall_drop_o,
    output logic         [NumConfigs-1:0][1:0]             out_watchdog_o,
    output logic         [NumConfigs-1:0][1:0][NumVcs-1:0] out_worm_open_o,
    output logic         [NumConfigs-1:0][1:0][NumVcs-1:0] out_credits_home_o,
    output logic         [NumConfigs-1:0][1:0]             in_mcast_present_o
);

  // BOXES
  for (genvar config_index = 0; config_index < NumConfigs; config_index++) begin : g_config
    localparam int unsigned BoxStage = (config_index == 0) ? LogPorts :
        (config_index == 1) ? MiddleStage : 0;

    uk_box u_box (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .stage_i           (StageWidth'(BoxStage)),
        .box_index_i       (AddrWidth'(BoxIndex)),
        .in_flit_i         (in_flit_i[config_index]),
        .in_rsp_o          (in_rsp_o[config_index]),
        .out_flit_o        (out_flit_o[config_index]),
        .out_rsp_i         (out_rsp_i[config_index]),
        .forced_i          (forced_i[config_index]),
        .in_dead_i         (in_dead_i[config_index]),
        .out_dead_i        (out_dead_i[config_index]),
        .out_hold_i        (out_hold_i[config_index]),
        .out_resync_i      (out_resync_i[config_index]),
        .watchdog_limit_i  (watchdog_limit_i),
        .in_parity_error_o (in_parity_error_o[config_index]),
        .in_misroute_o     (in_misroute_o[config_index]),
        .in_overflow_o     (in_overflow_o[config_index]),
        .in_firewall_drop_o(in_firewall_drop_o[config_index]),
        .out_watchdog_o    (out_watchdog_o[config_index]),
        .out_worm_open_o   (out_worm_open_o[config_index]),
        .out_credits_home_o(out_credits_home_o[config_index]),
        .in_mcast_present_o(in_mcast_present_o[config_index])
    );
  end

endmodule
