// Register block, fault manager and partition control wired as in the top, for unit tests.
module uk_ctrl_smoke_top
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2,
    localparam int unsigned NumPairs = NumLabels * (NumLabels - 1) / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_enable_i,

    // APB4
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [   DataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [   DataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o,

    // PUBLISHED STATE
    output uk_cfg_t                                  csr_all_cfg_o,
    output uk_label_t [NumLabels-1:0]                fault_all_labels_o,
    output logic      [ NumBoxes-1:0]                fault_all_stagem_enable_o,
    output logic      [ NumBoxes-1:0]                fault_all_stagem_active_o,
    output logic      [ NumBoxes-1:0]                fault_fabric_stagem_enable_o,
    output logic      [ NumBoxes-1:0]                fault_all_stage0_bypass_o,
    output logic      [ NumPorts-1:0][ GenWidth-1:0] fault_all_gen_o,
    output logic      [   LogPorts:0][ NumPorts-1:0] fault_fabric_dead_o,
    output logic      [ NumPorts-1:0][AddrWidth-1:0] part_all_free_mask_o,
    output logic      [   LogPorts:0][ NumBoxes-1:0] part_fabric_forced_o,
    output logic      [ NumPorts-1:0]                part_tx_hold_o,

    // UNIT INPUTS DRIVEN BY THE TESTBENCH
    input  logic           [NumBoxes-1:0]                           fabric_all_stagem_active_i,
    input  logic           [NumBoxes-1:0]                           fabric_all_stage0_active_i,
    input  logic           [  LogPorts:0][       NumBoxes-1:0][1:0] fabric_csr_firewall_i,
    input  logic           [  LogPorts:0][       NumBoxes-1:0][1:0] fabric_csr_overflow_i,
    input  logic           [NumPorts-1:0]                           tx_status_valid_i,
    input  logic           [NumPorts-1:0][StatusCodeWidth-1:0]      tx_status_code_i,
    input  uk_link_event_t [NumPorts-1:0]                           tx_event_i,
    input  uk_link_event_t [NumPorts-1:0]                           rx_event_i,
    input  logic                                                    fabric_fault_switch_done_i,
    input  logic           [NumPorts-1:0]                           fabric_fault_stale_i,
    input  logic           [NumPorts-1:0]                           tx_fault_stale_i,
    input  logic           [NumPorts-1:0]                           rx_fault_stale_i,
    input  logic           [NumPorts-1:0]                           tx_part_idle_i,
    input  logic           [NumPorts-1:0]                           tx_part_token_request_i,
    input  logic           [NumPorts-1:0]                           tx_part_token_release_i,
    output logic           [NumPorts-1:0]                           part_tx_token_grant_o,
    input  logic           [NumPorts-1:0]                           fabric_part_mcast_present_i,
    input  logic           [NumPorts-1:0]                           rx_part_mcast_present_i
);

  logic      [  NumPorts-1:0][AddrWidth-1:0] csr_part_free_mask;
  logic                                      csr_part_command_valid;
  logic      [ AddrWidth-1:0]                csr_part_region_base;
  logic      [ AddrWidth-1:0]                csr_part_region_mask;
  logic      [TimerWidth-1:0]                csr_part_timeout;
  logic                                      csr_part_abort;
  logic                                      part_csr_busy;
  logic                                      part_csr_done;
  logic                                      part_csr_error;
  logic      [           1:0]                part_csr_error_code;
  logic      [ AddrWidth-1:0]                part_fabric_region_base;
  logic      [ AddrWidth-1:0]                part_fabric_region_mask;
  logic                                      part_fault_region_valid;
  logic                                      fault_part_abort;
  logic                                      fault_part_abort_next;
  logic                                      part_fault_switch;
  logic                                      fault_part_published;
  // The fabric and the transmitters are not in this testbench, so the stage-m cut and the
  // purged links have no receiver.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  NumBoxes-1:0]                fault_fabric_stagem_fault;
  logic      [    LogPorts:0][ NumPorts-1:0] fault_all_purged;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                      csr_fault_commit;
  uk_label_t [ NumLabels-1:0]                csr_fault_labels;
  logic      [  NumBoxes-1:0]                csr_fault_stagem_box_fault;
  logic      [  NumBoxes-1:0]                csr_fault_stage0_box_fault;
  logic                                      csr_fault_stagem_force;
  logic      [  NumPairs-1:0]                fault_csr_criterion_fail;
  logic                                      fault_csr_cube0_lost;
  logic                                      fault_csr_overflow;
  logic                                      fault_csr_label_event;
  logic      [  NumPorts-1:0][          1:0] fault_csr_port_fault;

  uk_fault_mgr u_fault_mgr (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .csr_fault_cfg_i             (csr_all_cfg_o),
      .csr_fault_commit_i          (csr_fault_commit),
      .csr_fault_labels_i          (csr_fault_labels),
      .csr_fault_stagem_box_fault_i(csr_fault_stagem_box_fault),
      .csr_fault_stage0_box_fault_i(csr_fault_stage0_box_fault),
      .csr_fault_stagem_force_i    (csr_fault_stagem_force),
      .part_fault_free_mask_i      (part_all_free_mask_o),
      .part_fault_region_valid_i   (part_fault_region_valid),
      .part_fault_region_base_i    (part_fabric_region_base),
      .part_fault_region_mask_i    (part_fabric_region_mask),
      .part_fault_switch_i         (part_fault_switch),
      .fault_part_abort_o          (fault_part_abort),
      .fault_part_abort_next_o     (fault_part_abort_next),
      .fault_part_published_o      (fault_part_published),
      .fabric_fault_event_i        ('0),
      .rx_fault_event_i            (rx_event_i),
      .tx_fault_event_i            (tx_event_i),
      .fabric_fault_switch_done_i  (fabric_fault_switch_done_i),
      .fabric_fault_stagem_active_i(fabric_all_stagem_active_i),
      .fabric_fault_stale_i        (fabric_fault_stale_i),
      .tx_fault_stale_i            (tx_fault_stale_i),
      .rx_fault_stale_i            (rx_fault_stale_i),
      .fault_all_labels_o          (fault_all_labels_o),
      .fault_all_stagem_enable_o   (fault_all_stagem_enable_o),
      .fault_all_stagem_active_o   (fault_all_stagem_active_o),
      .fault_all_stage0_bypass_o   (fault_all_stage0_bypass_o),
      .fault_all_gen_o             (fault_all_gen_o),
      .fault_all_purged_o          (fault_all_purged),
      .fault_fabric_dead_o         (fault_fabric_dead_o),
      .fault_fabric_stagem_enable_o(fault_fabric_stagem_enable_o),
      .fault_fabric_stagem_fault_o (fault_fabric_stagem_fault),
      .fault_csr_criterion_fail_o  (fault_csr_criterion_fail),
      .fault_csr_cube0_lost_o      (fault_csr_cube0_lost),
      .fault_csr_overflow_o        (fault_csr_overflow),
      .fault_csr_label_event_o     (fault_csr_label_event),
      .fault_csr_port_fault_o      (fault_csr_port_fault)
  );

  uk_part_ctl u_part_ctl (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .csr_part_free_mask_i       (csr_part_free_mask),
      .csr_part_command_valid_i   (csr_part_command_valid),
      .csr_part_region_base_i     (csr_part_region_base),
      .csr_part_region_mask_i     (csr_part_region_mask),
      .csr_part_timeout_i         (csr_part_timeout),
      .csr_part_abort_i           (csr_part_abort),
      .part_csr_busy_o            (part_csr_busy),
      .part_csr_done_o            (part_csr_done),
      .part_csr_error_o           (part_csr_error),
      .part_csr_error_code_o      (part_csr_error_code),
      .part_all_free_mask_o       (part_all_free_mask_o),
      .part_fabric_forced_o       (part_fabric_forced_o),
      .part_tx_hold_o             (part_tx_hold_o),
      .tx_part_idle_i             (tx_part_idle_i),
      .rx_part_idle_i             ('1),
      .part_fabric_region_base_o  (part_fabric_region_base),
      .part_fabric_region_mask_o  (part_fabric_region_mask),
      .part_fault_region_valid_o  (part_fault_region_valid),
      .part_fault_switch_o        (part_fault_switch),
      .fabric_part_drained_i      (1'b1),
      .fault_part_abort_i         (fault_part_abort),
      .fault_part_abort_next_i    (fault_part_abort_next),
      .fault_part_published_i     (fault_part_published),
      .tx_part_token_request_i    (tx_part_token_request_i),
      .tx_part_token_release_i    (tx_part_token_release_i),
      .part_tx_token_grant_o      (part_tx_token_grant_o),
      .fabric_part_mcast_present_i(fabric_part_mcast_present_i),
      .rx_part_mcast_present_i    (rx_part_mcast_present_i)
  );

  uk_csr u_csr (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .accept_enable_i             (accept_enable_i),
      .apb_psel_i                  (apb_psel_i),
      .apb_penable_i               (apb_penable_i),
      .apb_pwrite_i                (apb_pwrite_i),
      .apb_paddr_i                 (apb_paddr_i),
      .apb_pwdata_i                (apb_pwdata_i),
      .apb_pstrb_i                 (apb_pstrb_i),
      .apb_pprot_i                 (apb_pprot_i),
      .apb_pready_o                (apb_pready_o),
      .apb_prdata_o                (apb_prdata_o),
      .apb_pslverr_o               (apb_pslverr_o),
      .irq_o                       (irq_o),
      .csr_all_cfg_o               (csr_all_cfg_o),
      .csr_part_free_mask_o        (csr_part_free_mask),
      .csr_part_command_valid_o    (csr_part_command_valid),
      .csr_part_region_base_o      (csr_part_region_base),
      .csr_part_region_mask_o      (csr_part_region_mask),
      .csr_part_timeout_o          (csr_part_timeout),
      .csr_part_abort_o            (csr_part_abort),
      .part_csr_busy_i             (part_csr_busy),
      .part_csr_done_i             (part_csr_done),
      .part_csr_error_i            (part_csr_error),
      .part_csr_error_code_i       (part_csr_error_code),
      .part_csr_free_mask_i        (part_all_free_mask_o),
      .csr_fault_commit_o          (csr_fault_commit),
      .csr_fault_labels_o          (csr_fault_labels),
      .csr_fault_stagem_box_fault_o(csr_fault_stagem_box_fault),
      .csr_fault_stage0_box_fault_o(csr_fault_stage0_box_fault),
      .csr_fault_stagem_force_o    (csr_fault_stagem_force),
      .fault_csr_labels_i          (fault_all_labels_o),
      .fault_csr_stagem_enable_i   (fault_all_stagem_enable_o),
      .fault_csr_stage0_bypass_i   (fault_all_stage0_bypass_o),
      .fabric_csr_stagem_active_i  (fabric_all_stagem_active_i),
      .fabric_csr_stage0_active_i  (fabric_all_stage0_active_i),
      .fault_csr_criterion_fail_i  (fault_csr_criterion_fail),
      .fault_csr_cube0_lost_i      (fault_csr_cube0_lost),
      .fault_csr_overflow_i        (fault_csr_overflow),
      .fault_csr_label_event_i     (fault_csr_label_event),
      .fault_csr_port_fault_i      (fault_csr_port_fault),
      .fabric_csr_firewall_i       (fabric_csr_firewall_i),
      .fabric_csr_overflow_i       (fabric_csr_overflow_i),
      .tx_csr_status_valid_i       (tx_status_valid_i),
      .tx_csr_status_code_i        (tx_status_code_i),
      .tx_csr_event_i              (tx_event_i),
      .rx_csr_event_i              (rx_event_i)
  );

endmodule
