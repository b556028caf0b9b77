// Uckfield-MIN top: 64-port partitionable Extra Stage Cube interconnect.
module uk_min
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned GroupPorts = 4,  // ports behind one fault state register
    localparam int unsigned NumGroups = NumPorts / GroupPorts,
    localparam int unsigned LimitBoxes = (NumBoxes < 16) ? NumBoxes : 16,  // boxes per limit copy
    localparam int unsigned LimitCopies = NumBoxes / LimitBoxes  // watchdog limit copies per stage
) (
    input logic clk_i,
    input logic rst_ni,

    // TILE INGRESS, AXI4-STREAM
    input  logic [NumPorts-1:0]                tile_tx_tvalid_i,
    output logic [NumPorts-1:0]                tx_tile_tready_o,
    input  logic [NumPorts-1:0][DataWidth-1:0] tile_tx_tdata_i,
    input  logic [NumPorts-1:0]                tile_tx_tlast_i,
    input  logic [NumPorts-1:0][AddrWidth-1:0] tile_tx_tdest_i,
    input  logic [NumPorts-1:0][AddrWidth-1:0] tile_tx_tuser_i,   // broadcast mask

    // INGRESS STATUS
    output logic [NumPorts-1:0]                      tx_tile_status_valid_o,
    output logic [NumPorts-1:0][StatusCodeWidth-1:0] tx_tile_status_code_o,
    output logic [NumPorts-1:0][AddrWidth-1:0]       tx_tile_status_dest_o,

    // TILE EGRESS, AXI4-STREAM
    output logic [NumPorts-1:0]                rx_tile_tvalid_o,
    input  logic [NumPorts-1:0]                tile_rx_tready_i,
    output logic [NumPorts-1:0][DataWidth-1:0] rx_tile_tdata_o,
    output logic [NumPorts-1:0]                rx_tile_tlast_o,
    output logic [NumPorts-1:0][AddrWidth-1:0] rx_tile_tid_o,     // source port
    output logic [NumPorts-1:0][1:0]           rx_tile_tuser_o,   // {multicast, error}

    // APB4
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [DataWidth-1:0]    apb_pwdata_i,
    input  logic [3:0]              apb_pstrb_i,
    input  logic [2:0]              apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [DataWidth-1:0]    apb_prdata_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  // RESET AND PORT OPENING
  logic rst_sync_n;
  // Ports accept transfers from the second cycle after reset release. There is one copy per
  // group of ports and one for the register block, so no copy drives more than 64 loads.
  logic [NumGroups:0] ports_open_q;

  uk_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ports_open_q <= '0;
    end else begin
      ports_open_q <= '1;
    end
  end

  // LINKS
  uk_flit_t     [NumPorts-1:0] tx_fabric_flit;
  uk_link_rsp_t [NumPorts-1:0] fabric_tx_rsp;
  logic         [NumPorts-1:0][NumVcs-1:0] fabric_tx_hold;
  logic         [NumPorts-1:0] fabric_tx_resync;
  uk_flit_t     [NumPorts-1:0] fabric_rx_flit;
  uk_link_rsp_t [NumPorts-1:0] rx_fabric_rsp;

  // NI PAIRS
  logic        [NumPorts-1:0] rx_tx_ack_rcv_valid;
  uk_ack_rcv_t [NumPorts-1:0] rx_tx_ack_rcv;
  logic        [NumPorts-1:0] rx_tx_ack_req_valid;
  uk_ack_req_t [NumPorts-1:0] rx_tx_ack_req;
  logic        [NumPorts-1:0] tx_rx_ack_req_ready;

  // CONFIGURATION AND STATUS
  uk_cfg_t csr_all_cfg;

  logic [NumPorts-1:0][AddrWidth-1:0] csr_part_free_mask;
  logic                               csr_part_command_valid;
  logic [AddrWidth-1:0]               csr_part_region_base;
  logic [AddrWidth-1:0]               csr_part_region_mask;
  logic [TimerWidth-1:0]              csr_part_timeout;
  logic [NumPorts-1:0][AddrWidth-1:0] part_all_free_mask;
  logic [LogPorts:0][NumBoxes-1:0]    part_fabric_forced;
  logic [NumPorts-1:0]                part_tx_hold;
  logic [NumPorts-1:0]                tx_part_idle;
  logic [NumPorts-1:0]                rx_part_idle;
  logic [AddrWidth-1:0]               part_fabric_region_base;
  logic [AddrWidth-1:0]               part_fabric_region_mask;
  logic                               fabric_part_drained;
  logic [NumPorts-1:0]                tx_part_token_request;
  logic [NumPorts-1:0]                tx_part_token_release;
  logic [NumPorts-1:0]                part_tx_token_grant;
  logic [NumPorts-1:0]                fabric_part_mcast_present;
  logic [NumPorts-1:0]                rx_part_mcast_present;
  logic                               part_csr_busy;
  logic                               part_csr_done;
  logic                               part_csr_error;
  logic [1:0]                         part_csr_error_code;
  logic                               part_fault_region_valid;
  logic                               fault_part_abort;
  logic                               fault_part_abort_next;
  logic                               part_fault_switch;
  logic                               csr_part_abort;
  logic                               fault_part_published;

  logic                                 csr_fault_commit;
  uk_label_t [NumLabels-1:0]            csr_fault_labels;
  logic [NumBoxes-1:0]                  csr_fault_stagem_box_fault;
  logic [NumBoxes-1:0]                  csr_fault_stage0_box_fault;
  logic                                 csr_fault_stagem_force;
  uk_label_t [NumLabels-1:0]            fault_all_labels;
  logic [NumBoxes-1:0]                  fault_all_stagem_enable;
  logic [NumBoxes-1:0]                  fault_all_stagem_active;
  logic [NumBoxes-1:0]                  fault_all_stage0_bypass;
  logic [NumPorts-1:0][GenWidth-1:0]    fault_all_gen;
  logic [LogPorts:0][NumPorts-1:0]      fault_all_purged;
  logic [LogPorts:0][NumPorts-1:0]      fault_fabric_dead;
  logic [NumBoxes-1:0]                  fault_fabric_stagem_enable;
  logic [NumBoxes-1:0]                  fault_fabric_stagem_fault;
  logic [NumLabels*(NumLabels-1)/2-1:0] fault_csr_criterion_fail;
  logic                                 fault_csr_cube0_lost;
  logic                                 fault_csr_overflow;
  logic                                 fault_csr_label_event;
  logic [NumPorts-1:0][1:0]             fault_csr_port_fault;
  logic [NumBoxes-1:0]                  fabric_all_stagem_active;
  logic [NumBoxes-1:0]                  fabric_all_stage0_active;
  logic                                 fabric_fault_switch_done;

  uk_link_event_t [LogPorts:0][NumPorts-1:0] fabric_fault_event;
  uk_link_event_t [NumPorts-1:0]             rx_fault_event;
  uk_link_event_t [NumPorts-1:0]             tx_fault_event;
  logic [NumPorts-1:0]                       fabric_fault_stale;
  logic [NumPorts-1:0]                       tx_fault_stale;
  logic [NumPorts-1:0]                       rx_fault_stale;
  logic [NumPorts-1:0]                       tx_fabric_exchange;
  logic [LogPorts:0][NumBoxes-1:0][1:0]      fabric_csr_firewall;
  logic [LogPorts:0][NumBoxes-1:0][1:0]      fabric_csr_overflow;

  // FAULT STATE REGISTERS
  // The published fault state and the configuration reach every interface and box one
  // cycle late, through one register per group of four ports, a copy of the labels per
  // port and one register for the fabric, whose watchdog limit has a copy per half
  // stage. The fault manager counts this cycle in its waits. The registers read the
  // outputs of the fault manager and the register block, and the group registers also
  // carry the fabric's stage-m activity flags as the fault manager passes them on. The
  // copies keep every register below 64 loads in the units it feeds.
  typedef struct packed {
    logic      [NumBoxes-1:0]                  stagem_enable;
    logic      [NumBoxes-1:0]                  stagem_active;
    logic      [NumBoxes-1:0]                  stage0_bypass;
    logic      [LogPorts:0][NumPorts-1:0]      purged;
    logic      [GroupPorts-1:0][GenWidth-1:0]  gen;
    uk_cfg_t                                   cfg;
  } uk_group_state_t;

  typedef struct packed {uk_label_t [NumLabels-1:0] labels;} uk_port_state_t;

  typedef struct packed {
    logic [NumBoxes-1:0]               stagem_enable;
    logic [NumBoxes-1:0]               stage0_bypass;
    logic [LogPorts:0][NumPorts-1:0]   dead;
    logic [NumBoxes-1:0]               stagem_fault;
    logic [NumPorts-1:0][GenWidth-1:0] gen;
  } uk_fabric_state_t;

  // Each stage resets to what it carries: the register block's configuration reset values,
  // the fault manager's output reset values (no labels, enables, bypasses, purged or dead
  // links, and generation 0) and the fabric's flags (every stage-m box out).
  localparam uk_group_state_t GroupStateReset = '{
      stagem_enable: '0,
      stagem_active: '0,
      stage0_bypass: '0,
      purged: '0,
      gen: '0,
      cfg: CfgReset
  };
  localparam uk_fabric_state_t FabricStateReset = '{
      stagem_enable: '0,
      stage0_bypass: '0,
      dead: '0,
      stagem_fault: '0,
      gen: '0
  };

  uk_group_state_t [NumGroups-1:0] group_state;
  uk_group_state_t [NumGroups-1:0] group_state_q;
  uk_port_state_t [NumPorts-1:0] port_state;
  uk_port_state_t [NumPorts-1:0] port_state_q;
  uk_fabric_state_t                fabric_state;
  uk_fabric_state_t                fabric_state_q;
  logic [LogPorts:0][LimitCopies-1:0][TimerWidth-1:0] fabric_watchdog_limit_q;

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    assign group_state[group].stagem_enable = fault_all_stagem_enable;
    assign group_state[group].stagem_active = fault_all_stagem_active;
    assign group_state[group].stage0_bypass = fault_all_stage0_bypass;
    assign group_state[group].purged        = fault_all_purged;
    assign group_state[group].gen           = fault_all_gen[group*GroupPorts+:GroupPorts];
    assign group_state[group].cfg           = csr_all_cfg;

    uk_fault_pipe #(
        .Width     ($bits(uk_group_state_t)),
        .ResetValue(GroupStateReset)
    ) u_fault_pipe (
        .clk_i  (clk_i),
        .rst_ni (rst_sync_n),
        .state_i(group_state[group]),
        .state_o(group_state_q[group])
    );
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_state
    assign port_state[port].labels = fault_all_labels;

    uk_fault_pipe #(
        .Width($bits(uk_port_state_t))
    ) u_label_pipe (
        .clk_i  (clk_i),
        .rst_ni (rst_sync_n),
        .state_i(port_state[port]),
        .state_o(port_state_q[port])
    );
  end

  assign fabric_state.stagem_enable  = fault_fabric_stagem_enable;
  assign fabric_state.stage0_bypass  = fault_all_stage0_bypass;
  assign fabric_state.dead           = fault_fabric_dead;
  assign fabric_state.stagem_fault   = fault_fabric_stagem_fault;
  assign fabric_state.gen            = fault_all_gen;

  uk_fault_pipe #(
      .Width     ($bits(uk_fabric_state_t)),
      .ResetValue(FabricStateReset)
  ) u_fabric_fault_pipe (
      .clk_i  (clk_i),
      .rst_ni (rst_sync_n),
      .state_i(fabric_state),
      .state_o(fabric_state_q)
  );

  // The limit reaches the watchdog compares of every box output, so one register would
  // drive about 500 loads. Each copy serves half a stage at 64 ports.
  for (genvar stage = 0; stage <= LogPorts; stage++) begin : g_limit_stage
    for (genvar copy = 0; copy < LimitCopies; copy++) begin : g_limit_copy
      uk_fault_pipe #(
          .Width     (TimerWidth),
          .ResetValue(CfgReset.watchdog_limit)
      ) u_limit_pipe (
          .clk_i  (clk_i),
          .rst_ni (rst_sync_n),
          .state_i(csr_all_cfg.watchdog_limit),
          .state_o(fabric_watchdog_limit_q[stage][copy])
      );
    end
  end

  // NETWORK INTERFACES
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    localparam int unsigned Group = port / GroupPorts;
    localparam int unsigned Member = port % GroupPorts;

    uk_ni_tx u_ni_tx (
        .clk_i                (clk_i),
        .rst_ni               (rst_sync_n),
        .port_index_i         (AddrWidth'(port)),
        .accept_enable_i      (ports_open_q[Group]),
        .tile_tx_tvalid_i     (tile_tx_tvalid_i[port]),
        .tx_tile_tready_o     (tx_tile_tready_o[port]),
        .tile_tx_tdata_i      (tile_tx_tdata_i[port]),
        .tile_tx_tlast_i      (tile_tx_tlast_i[port]),
        .tile_tx_tdest_i      (tile_tx_tdest_i[port]),
        .tile_tx_tuser_i      (tile_tx_tuser_i[port]),
        .tx_tile_status_valid_o(tx_tile_status_valid_o[port]),
        .tx_tile_status_code_o(tx_tile_status_code_o[port]),
        .tx_tile_status_dest_o(tx_tile_status_dest_o[port]),
        .tx_fabric_flit_o     (tx_fabric_flit[port]),
        .tx_fabric_exchange_o (tx_fabric_exchange[port]),
        .fabric_tx_rsp_i      (fabric_tx_rsp[port]),
        .fabric_tx_hold_i     (fabric_tx_hold[port]),
        .fabric_tx_resync_i   (fabric_tx_resync[port]),
        .rx_tx_ack_rcv_valid_i(rx_tx_ack_rcv_valid[port]),
        .rx_tx_ack_rcv_i      (rx_tx_ack_rcv[port]),
        .rx_tx_ack_req_valid_i(rx_tx_ack_req_valid[port]),
        .rx_tx_ack_req_i      (rx_tx_ack_req[port]),
        .tx_rx_ack_req_ready_o(tx_rx_ack_req_ready[port]),
        .part_tx_free_mask_i  (part_all_free_mask[port]),
        .part_tx_hold_i       (part_tx_hold[port]),
        .tx_part_idle_o       (tx_part_idle[port]),
        .tx_part_token_request_o(tx_part_token_request[port]),
        .tx_part_token_release_o(tx_part_token_release[port]),
        .part_tx_token_grant_i(part_tx_token_grant[port]),
        .fault_tx_labels_i    (port_state_q[port].labels),
        .fault_tx_stagem_enable_i(group_state_q[Group].stagem_enable),
        .fault_tx_stage0_bypass_i(group_state_q[Group].stage0_bypass),
        .fault_tx_purged_i    (group_state_q[Group].purged),
        .fabric_tx_stagem_active_i(group_state_q[Group].stagem_active),
        .fault_tx_gen_i       (group_state_q[Group].gen[Member]),
        .tx_fault_event_o     (tx_fault_event[port]),
        .tx_fault_stale_o     (tx_fault_stale[port]),
        .csr_tx_cfg_i         (group_state_q[Group].cfg)
    );

    uk_ni_rx u_ni_rx (
        .clk_i                (clk_i),
        .rst_ni               (rst_sync_n),
        .port_index_i         (AddrWidth'(port)),
        .fabric_rx_flit_i     (fabric_rx_flit[port]),
        .rx_fabric_rsp_o      (rx_fabric_rsp[port]),
        .rx_tile_tvalid_o     (rx_tile_tvalid_o[port]),
        .tile_rx_tready_i     (tile_rx_tready_i[port]),
        .rx_tile_tdata_o      (rx_tile_tdata_o[port]),
        .rx_tile_tlast_o      (rx_tile_tlast_o[port]),
        .rx_tile_tid_o        (rx_tile_tid_o[port]),
        .rx_tile_tuser_o      (rx_tile_tuser_o[port]),
        .rx_tx_ack_rcv_valid_o(rx_tx_ack_rcv_valid[port]),
        .rx_tx_ack_rcv_o      (rx_tx_ack_rcv[port]),
        .rx_tx_ack_req_valid_o(rx_tx_ack_req_valid[port]),
        .rx_tx_ack_req_o      (rx_tx_ack_req[port]),
        .tx_rx_ack_req_ready_i(tx_rx_ack_req_ready[port]),
        .rx_part_idle_o       (rx_part_idle[port]),
        .rx_part_mcast_present_o(rx_part_mcast_present[port]),
        .fault_rx_gen_i       (group_state_q[Group].gen[Member]),
        .rx_fault_event_o     (rx_fault_event[port]),
        .rx_fault_stale_o     (rx_fault_stale[port])
    );
  end

  // FABRIC
  uk_link_event_t [NumPorts-1:0] fabric_fault_inject_event;
  uk_link_event_t [NumPorts-1:0] fabric_fault_eject_event;

  uk_fabric u_fabric (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .tx_fabric_flit_i          (tx_fabric_flit),
      .tx_fabric_exchange_i      (tx_fabric_exchange),
      .fabric_tx_rsp_o           (fabric_tx_rsp),
      .fabric_tx_hold_o          (fabric_tx_hold),
      .fabric_tx_resync_o        (fabric_tx_resync),
      .fabric_rx_flit_o          (fabric_rx_flit),
      .rx_fabric_rsp_i           (rx_fabric_rsp),
      .part_fabric_forced_i      (part_fabric_forced),
      .fault_fabric_stagem_enable_i(fabric_state_q.stagem_enable),
      .fault_fabric_stage0_bypass_i(fabric_state_q.stage0_bypass),
      .fault_fabric_dead_i       (fabric_state_q.dead),
      .fault_fabric_stagem_fault_i(fabric_state_q.stagem_fault),
      .fault_fabric_gen_i        (fabric_state_q.gen),
      .fabric_fault_stale_o      (fabric_fault_stale),
      .fabric_all_stagem_active_o(fabric_all_stagem_active),
      .fabric_all_stage0_active_o(fabric_all_stage0_active),
      .fabric_fault_switch_done_o(fabric_fault_switch_done),
      .csr_fabric_watchdog_limit_i(fabric_watchdog_limit_q),
      .fabric_fault_event_o      (fabric_fault_event),
      .fabric_fault_inject_event_o(fabric_fault_inject_event),
      .fabric_fault_eject_event_o(fabric_fault_eject_event),
      .fabric_csr_firewall_o     (fabric_csr_firewall),
      .fabric_csr_overflow_o     (fabric_csr_overflow),
      .part_fabric_region_base_i (part_fabric_region_base),
      .part_fabric_region_mask_i (part_fabric_region_mask),
      .fabric_part_drained_o     (fabric_part_drained),
      .fabric_part_mcast_present_o(fabric_part_mcast_present)
  );

  // PORT LINK EVENTS
  // The fabric reports the injection link's receiver and the ejection link's sender.
  uk_link_event_t [NumPorts-1:0] inject_event;
  uk_link_event_t [NumPorts-1:0] eject_event;

  assign inject_event = tx_fault_event | fabric_fault_inject_event;
  assign eject_event  = rx_fault_event | fabric_fault_eject_event;

  // FAULT MANAGER
  uk_fault_mgr u_fault_mgr (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .csr_fault_cfg_i           (csr_all_cfg),
      .csr_fault_commit_i        (csr_fault_commit),
      .csr_fault_labels_i        (csr_fault_labels),
      .csr_fault_stagem_box_fault_i(csr_fault_stagem_box_fault),
      .csr_fault_stage0_box_fault_i(csr_fault_stage0_box_fault),
      .csr_fault_stagem_force_i  (csr_fault_stagem_force),
      .part_fault_free_mask_i    (part_all_free_mask),
      .part_fault_region_valid_i (part_fault_region_valid),
      .part_fault_region_base_i  (part_fabric_region_base),
      .part_fault_region_mask_i  (part_fabric_region_mask),
      .part_fault_switch_i       (part_fault_switch),
      .fault_part_abort_o        (fault_part_abort),
      .fault_part_abort_next_o   (fault_part_abort_next),
      .fault_part_published_o    (fault_part_published),
      .fabric_fault_event_i      (fabric_fault_event),
      .rx_fault_event_i          (eject_event),
      .tx_fault_event_i          (inject_event),
      .fabric_fault_stale_i      (fabric_fault_stale),
      .tx_fault_stale_i          (tx_fault_stale),
      .rx_fault_stale_i          (rx_fault_stale),
      .fabric_fault_switch_done_i(fabric_fault_switch_done),
      .fabric_fault_stagem_active_i(fabric_all_stagem_active),
      .fault_all_labels_o        (fault_all_labels),
      .fault_all_stagem_enable_o (fault_all_stagem_enable),
      .fault_all_stagem_active_o (fault_all_stagem_active),
      .fault_all_stage0_bypass_o (fault_all_stage0_bypass),
      .fault_all_gen_o           (fault_all_gen),
      .fault_all_purged_o        (fault_all_purged),
      .fault_fabric_dead_o       (fault_fabric_dead),
      .fault_fabric_stagem_enable_o(fault_fabric_stagem_enable),
      .fault_fabric_stagem_fault_o(fault_fabric_stagem_fault),
      .fault_csr_criterion_fail_o(fault_csr_criterion_fail),
      .fault_csr_cube0_lost_o    (fault_csr_cube0_lost),
      .fault_csr_overflow_o      (fault_csr_overflow),
      .fault_csr_label_event_o   (fault_csr_label_event),
      .fault_csr_port_fault_o    (fault_csr_port_fault)
  );

  // PARTITION CONTROL
  uk_part_ctl u_part_ctl (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .csr_part_free_mask_i     (csr_part_free_mask),
      .csr_part_command_valid_i (csr_part_command_valid),
      .csr_part_region_base_i   (csr_part_region_base),
      .csr_part_region_mask_i   (csr_part_region_mask),
      .csr_part_timeout_i       (csr_part_timeout),
      .csr_part_abort_i         (csr_part_abort),
      .part_csr_busy_o          (part_csr_busy),
      .part_csr_done_o          (part_csr_done),
      .part_csr_error_o         (part_csr_error),
      .part_csr_error_code_o    (part_csr_error_code),
      .part_all_free_mask_o     (part_all_free_mask),
      .part_fabric_forced_o     (part_fabric_forced),
      .part_tx_hold_o           (part_tx_hold),
      .tx_part_idle_i           (tx_part_idle),
      .rx_part_idle_i           (rx_part_idle),
      .part_fabric_region_base_o(part_fabric_region_base),
      .part_fabric_region_mask_o(part_fabric_region_mask),
      .part_fault_region_valid_o(part_fault_region_valid),
      .part_fault_switch_o      (part_fault_switch),
      .fabric_part_drained_i    (fabric_part_drained),
      .fault_part_abort_i       (fault_part_abort),
      .fault_part_abort_next_i  (fault_part_abort_next),
      .fault_part_published_i   (fault_part_published),
      .tx_part_token_request_i  (tx_part_token_request),
      .tx_part_token_release_i  (tx_part_token_release),
      .part_tx_token_grant_o    (part_tx_token_grant),
      .fabric_part_mcast_present_i(fabric_part_mcast_present),
      .rx_part_mcast_present_i  (rx_part_mcast_present)
  );

  // REGISTERS
  uk_csr u_csr (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .accept_enable_i           (ports_open_q[NumGroups]),
      .apb_psel_i                (apb_psel_i),
      .apb_penable_i             (apb_penable_i),
      .apb_pwrite_i              (apb_pwrite_i),
      .apb_paddr_i               (apb_paddr_i),
      .apb_pwdata_i              (apb_pwdata_i),
      .apb_pstrb_i               (apb_pstrb_i),
      .apb_pprot_i               (apb_pprot_i),
      .apb_pready_o              (apb_pready_o),
      .apb_prdata_o              (apb_prdata_o),
      .apb_pslverr_o             (apb_pslverr_o),
      .irq_o                     (irq_o),
      .csr_all_cfg_o             (csr_all_cfg),
      .csr_part_free_mask_o      (csr_part_free_mask),
      .csr_part_command_valid_o  (csr_part_command_valid),
      .csr_part_region_base_o    (csr_part_region_base),
      .csr_part_region_mask_o    (csr_part_region_mask),
      .csr_part_timeout_o        (csr_part_timeout),
      .csr_part_abort_o          (csr_part_abort),
      .part_csr_busy_i           (part_csr_busy),
      .part_csr_done_i           (part_csr_done),
      .part_csr_error_i          (part_csr_error),
      .part_csr_error_code_i     (part_csr_error_code),
      .part_csr_free_mask_i      (part_all_free_mask),
      .csr_fault_commit_o        (csr_fault_commit),
      .csr_fault_labels_o        (csr_fault_labels),
      .csr_fault_stagem_box_fault_o(csr_fault_stagem_box_fault),
      .csr_fault_stage0_box_fault_o(csr_fault_stage0_box_fault),
      .csr_fault_stagem_force_o  (csr_fault_stagem_force),
      .fault_csr_labels_i        (fault_all_labels),
      .fault_csr_stagem_enable_i (fault_all_stagem_enable),
      .fault_csr_stage0_bypass_i (fault_all_stage0_bypass),
      .fabric_csr_stagem_active_i(fabric_all_stagem_active),
      .fabric_csr_stage0_active_i(fabric_all_stage0_active),
      .fault_csr_criterion_fail_i(fault_csr_criterion_fail),
      .fault_csr_cube0_lost_i    (fault_csr_cube0_lost),
      .fault_csr_overflow_i      (fault_csr_overflow),
      .fault_csr_label_event_i   (fault_csr_label_event),
      .fault_csr_port_fault_i    (fault_csr_port_fault),
      .fabric_csr_firewall_i     (fabric_csr_firewall),
      .fabric_csr_overflow_i     (fabric_csr_overflow),
      .tx_csr_status_valid_i     (tx_tile_status_valid_o),
      .tx_csr_status_code_i      (tx_tile_status_code_o),
      .tx_csr_event_i            (inject_event),
      .rx_csr_event_i            (eject_event)
  );

endmodule
