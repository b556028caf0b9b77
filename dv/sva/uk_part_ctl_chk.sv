// Assertions for partition control, reconfiguration and the multicast token.
module uk_part_ctl_chk
  import uk_pkg::*;
#(
    localparam int unsigned LogPorts = $clog2(NumPorts),
    localparam int unsigned NumBoxes = NumPorts / 2
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [  NumPorts-1:0][AddrWidth-1:0] csr_part_free_mask_i,
    input logic                                 csr_part_command_valid_i,
    input logic [TimerWidth-1:0]                csr_part_timeout_i,
    input logic                                 csr_part_abort_i,
    input logic [  NumPorts-1:0][AddrWidth-1:0] part_all_free_mask_o,
    input logic [    LogPorts:0][ NumBoxes-1:0] part_fabric_forced_o,
    input logic                                 part_csr_done_o,
    input logic                                 part_csr_error_o,
    input logic [           1:0]                part_csr_error_code_o,
    input logic                                 part_csr_busy_o,
    input logic [  NumPorts-1:0]                part_tx_hold_o,
    input logic [  NumPorts-1:0]                tx_part_idle_i,
    input logic [  NumPorts-1:0]                rx_part_idle_i,
    input logic [ AddrWidth-1:0]                part_fabric_region_base_o,
    input logic [ AddrWidth-1:0]                part_fabric_region_mask_o,
    input logic                                 part_fault_region_valid_o,
    input logic                                 part_fault_switch_o,
    input logic                                 fabric_part_drained_i,
    input logic                                 fault_part_abort_i,
    input logic                                 fault_part_abort_next_i,
    input logic                                 fault_part_published_i,
    input logic [  NumPorts-1:0]                tx_part_token_request_i,
    input logic [  NumPorts-1:0]                part_tx_token_grant_o
);

  localparam int unsigned QuietNeeded = 5;  // idle cycles that cover the drain bit's lag
  localparam int unsigned RunWidth = 4;
  // The fault manager publishes after a switch within twice its switch bound of
  // 2^14 - 1 cycles and a few cycles of sequence (fault manager note, partition commands).
  localparam int unsigned PublishBound = 2 * ((1 << 14) - 1) + 16;
  localparam int unsigned BoundWidth = 16;

  // Start-up values before the first reset are no state of the design, so the checks
  // start at the first clock edge seen in reset.
  // The checker's own start-up value is the point of this flag, so it is initialized.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  // Assertions are off while the asynchronous reset is asserted.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // Pairwise, independent of the butterfly in the design.
  function automatic logic same_partition(input logic [AddrWidth-1:0] port,
                                          input logic [AddrWidth-1:0] other,
                                          input logic [AddrWidth-1:0] free_mask);
    return ((port ^ other) & ~free_mask) == '0;
  endfunction

  // REGION AND BOXES
  logic [NumPorts-1:0] member;
  logic [LogPorts:0][NumBoxes-1:0] box_outside;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      member[port] = same_partition(
        AddrWidth'(port),
        part_fabric_region_base_o,
        part_fabric_region_mask_o | ~AddrWidth'(NumPorts - 1)
      );
    end
    box_outside = '0;
    for (int stage = 1; stage < LogPorts; stage++) begin
      for (int box = 0; box < NumBoxes; box++) begin
        // Links of the box: bit `stage` of the box number opened up to both values.
        int upper;
        upper = ((box >> stage) << (stage + 1)) | (box % (1 << stage));
        box_outside[stage][box] = !member[upper] || !member[upper+(1<<stage)];
      end
    end
  end

  // COMMAND TRACKING
  logic                  switched_q;  // this command has switched
  logic [BoundWidth-1:0] publish_wait_q;  // cycles since the switch
  logic                  held_q;  // this command has held its region
  logic [TimerWidth-1:0] wait_q;  // cycles of the current drain wait
  logic [  RunWidth-1:0] quiet_run_q;  // consecutive cycles of a held, idle region
  logic                  region_idle;

  assign region_idle = (part_tx_hold_o != '0) &&
      ((part_tx_hold_o & ~(tx_part_idle_i & rx_part_idle_i)) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switched_q     <= 1'b0;
      held_q         <= 1'b0;
      wait_q         <= '0;
      quiet_run_q    <= '0;
      publish_wait_q <= '0;
    end else begin
      if (part_fault_switch_o || !switched_q) begin
        publish_wait_q <= '0;
      end else if (publish_wait_q != '1) begin
        publish_wait_q <= publish_wait_q + 1'b1;
      end
      if (csr_part_command_valid_i) begin
        switched_q <= 1'b0;
        held_q     <= 1'b0;
      end else begin
        if (part_fault_switch_o) switched_q <= 1'b1;
        if (part_tx_hold_o != '0) held_q <= 1'b1;
      end
      wait_q <= part_fault_region_valid_o ? wait_q + 1'b1 : '0;
      if (!region_idle) begin
        quiet_run_q <= '0;
      end else if (quiet_run_q != '1) begin
        quiet_run_q <= quiet_run_q + 1'b1;
      end
    end
  end

  // COMMAND HANDSHAKE
  a_command_when_idle :
  assert property (csr_part_command_valid_i |-> !part_csr_busy_o);
  a_shadow_stable_while_busy :
  assert property (part_csr_busy_o |-> $stable(csr_part_free_mask_i));
  a_region_stable_while_busy :
  assert property (part_csr_busy_o && $past(
      part_csr_busy_o
  ) |-> $stable(
      part_fabric_region_base_o
  ) && $stable(
      part_fabric_region_mask_o
  ));
  a_done_or_error :
  assert property (!(part_csr_done_o && part_csr_error_o));
  a_result_ends_busy :
  assert property (part_csr_done_o || part_csr_error_o |-> !part_csr_busy_o && (part_tx_hold_o == '0));
  a_result_one_cycle :
  assert property (part_csr_done_o || part_csr_error_o |=> !part_csr_done_o && !part_csr_error_o);
  a_done_code_zero :
  assert property (part_csr_done_o |-> (part_csr_error_code_o == 2'd0) && switched_q);
  a_error_code_nonzero :
  assert property (part_csr_error_o |-> (part_csr_error_code_o != 2'd0) && !switched_q);
  a_reject_holds_nothing :
  assert property (part_csr_error_o && (part_csr_error_code_o == 2'd1) |-> !held_q);

  // HOLD
  a_hold_inside_region :
  assert property ((part_tx_hold_o & ~member) == '0);
  a_hold_whole_region :
  assert property ((part_tx_hold_o != '0) |-> (part_tx_hold_o == member) && part_csr_busy_o);
  a_region_valid_held :
  assert property (part_fault_region_valid_o |-> (part_tx_hold_o == member) && part_csr_busy_o);

  // SWITCH
  a_masks_change_on_switch :
  assert property ($changed(part_all_free_mask_o) |-> part_fault_switch_o);
  a_forced_change_on_switch :
  assert property ($changed(part_fabric_forced_o) |-> part_fault_switch_o);
  a_switch_one_cycle :
  assert property (part_fault_switch_o |=> !part_fault_switch_o);
  a_switch_held :
  assert property (part_fault_switch_o |-> (part_tx_hold_o == member) && $past(
      part_fault_region_valid_o
  ));
  a_switch_after_drain :
  assert property (part_fault_switch_o |-> $past(
      (quiet_run_q >= RunWidth'(QuietNeeded - 1)) && region_idle && fabric_part_drained_i
  ));
  a_switch_not_aborted :
  assert property (part_fault_switch_o |-> !$past(fault_part_abort_i) && !$past(csr_part_abort_i));
  a_switch_not_before_abort :
  assert property (part_fault_switch_o |-> !$past(fault_part_abort_next_i));
  a_switch_before_timeout :
  assert property (part_fault_switch_o |-> $past(
      (csr_part_timeout_i == '0) || (wait_q < csr_part_timeout_i)
  ));

  // PUBLICATION
  // The region is held from the switch until the fault manager's pulse. A pulse in the
  // switch cycle cannot belong to the update that follows the switch.
  a_published_after_switch :
  assert property (part_fault_switch_o |-> !fault_part_published_i);
  a_hold_until_published :
  assert property ((part_tx_hold_o != '0) && (part_fault_switch_o || switched_q) &&
      !(switched_q && fault_part_published_i) |=> (part_tx_hold_o == $past(
      part_tx_hold_o
  )) && part_csr_busy_o);
  a_release_on_published :
  assert property ((part_tx_hold_o != '0) && switched_q && fault_part_published_i |=>
      (part_tx_hold_o == '0) && part_csr_done_o);
  a_publish_wait_bounded :
  assert property (switched_q && part_csr_busy_o |-> publish_wait_q < BoundWidth'(PublishBound));
  a_done_after_published :
  assert property (part_csr_done_o |-> $past(fault_part_published_i));

  for (genvar port = 0; port < NumPorts; port++) begin : g_outside_port
    a_outside_mask_stable :
    assert property ($changed(part_all_free_mask_o[port]) |-> member[port]);
  end
  a_outside_forced_stable :
  assert property (((part_fabric_forced_o ^ $past(part_fabric_forced_o)) & box_outside) == '0);

  // ABORT AND TIMEOUT
  a_abort_result :
  assert property (part_fault_region_valid_o && fault_part_abort_i |=>
      part_csr_error_o && (part_csr_error_code_o == 2'd3));
  a_user_abort_result :
  assert property (part_csr_busy_o && !switched_q && !part_fault_switch_o && csr_part_abort_i |=>
      part_csr_error_o && (part_csr_error_code_o == 2'd3));
  a_user_abort_masks_kept :
  assert property (part_csr_busy_o && !switched_q && !part_fault_switch_o && csr_part_abort_i |=>
      $stable(
      part_all_free_mask_o
  ) && $stable(
      part_fabric_forced_o
  ) && (part_tx_hold_o == '0));
  a_abort_after_switch_ignored :
  assert property ((switched_q || part_fault_switch_o) && csr_part_abort_i |=> !part_csr_error_o);
  a_timeout_result :
  assert property (part_fault_region_valid_o && !fault_part_abort_i && !csr_part_abort_i &&
      (csr_part_timeout_i != '0) && (wait_q >= csr_part_timeout_i) |=>
      part_csr_error_o && (part_csr_error_code_o == 2'd2));
  a_timeout_cause :
  assert property (part_csr_error_o && (part_csr_error_code_o == 2'd2) |-> $past(
      part_fault_region_valid_o && (csr_part_timeout_i != '0) && (wait_q >= csr_part_timeout_i)
  ));

  // TOKEN
  logic grant_clash;
  logic masks_split;

  always_comb begin
    grant_clash = 1'b0;
    masks_split = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int other = 0; other < NumPorts; other++) begin
        if (same_partition(AddrWidth'(port), AddrWidth'(other), part_all_free_mask_o[port])) begin
          if (part_all_free_mask_o[other] != part_all_free_mask_o[port]) begin
            masks_split = 1'b1;
          end
          if ((other != port) && part_tx_token_grant_o[port] && part_tx_token_grant_o[other]) begin
            grant_clash = 1'b1;
          end
        end
      end
    end
  end

  a_one_token_per_partition :
  assert property (!grant_clash);
  a_no_token_at_switch :
  assert property (part_fault_switch_o |-> ((part_tx_token_grant_o & member) == '0) && (($past(
      part_tx_token_grant_o
  ) & member) == '0));
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    a_grant_to_requester :
    assert property ($rose(
        part_tx_token_grant_o[port]
    ) |-> $past(
        tx_part_token_request_i[port], 2
    ));
    a_no_grant_to_idle_held :
    assert property ($rose(
        part_tx_token_grant_o[port]
    ) |-> !$past(
        part_tx_hold_o[port] && tx_part_idle_i[port]
    ));
  end

  // PARTITION MAP
  a_masks_whole :
  assert property (!masks_split);
  for (genvar port = 0; port < NumPorts; port++) begin : g_bit0
    a_bit0_free :
    assert property (part_all_free_mask_o[port][0]);
  end

  a_no_forced_outer :
  assert property ((part_fabric_forced_o[0] == '0) && (part_fabric_forced_o[LogPorts] == '0));
  for (genvar stage = 1; stage < LogPorts; stage++) begin : g_stage
    for (genvar box = 0; box < NumBoxes; box++) begin : g_box
      localparam int unsigned Upper = ((box >> stage) << (stage + 1)) | (box % (1 << stage));
      a_forced_from_mask :
      assert property (part_fabric_forced_o[stage][box] == !part_all_free_mask_o[Upper][stage]);
    end
  end

endmodule

bind uk_part_ctl uk_part_ctl_chk u_part_ctl_chk (.*);
