// Assertions for the APB4 register block.
module uk_csr_chk
  import uk_pkg::*;
#(
    parameter  int unsigned NumIrqs  = 9,
    localparam int unsigned LogPorts = $clog2(NumPorts)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       accept_enable_i,
    input logic                       apb_psel_i,
    input logic                       apb_penable_i,
    input logic                       apb_pwrite_i,
    input logic    [ApbAddrWidth-1:0] apb_paddr_i,
    input logic                       apb_pready_o,
    input logic    [   DataWidth-1:0] apb_prdata_o,
    input logic                       apb_pslverr_o,
    input logic                       access,
    input logic                       access_complete,
    input logic                       read_ok,
    input logic                       write_ok,
    input logic    [   DataWidth-1:0] read_data,
    input logic                       cfg_commit,
    input uk_cfg_t                    csr_all_cfg_o,
    input logic                       csr_fault_commit_o,
    input logic                       csr_part_command_valid_o,
    input logic                       csr_part_abort_o,
    input logic                       command_busy,
    input logic                       part_csr_busy_i,
    input logic    [     NumIrqs-1:0] irq_status_q,
    input logic    [     NumIrqs-1:0] irq_enable_q,
    input logic    [     NumIrqs-1:0] irq_clear,
    input logic                       irq_o,

    // WATCHDOG AND FAULT RULE
    input logic    cfg_commit_request,
    input logic    fault_commit_request,
    input logic    watchdog_off_refused,
    input logic    fault_on_refused,
    input logic    fault_shadow_active,
    input logic    fault_in_use,
    input uk_cfg_t cfg_shadow_q,

    // PORT STATUS
    input uk_link_event_t [NumPorts-1:0] tx_csr_event_i,
    input uk_link_event_t [NumPorts-1:0] rx_csr_event_i,
    input logic           [NumPorts-1:0] port_event_any,
    input logic                          link_event_write,
    input logic           [LogPorts-1:0] port_index,

    // PORT LINK FAULTS
    input logic [NumPorts-1:0] port_fault,
    input logic [NumPorts-1:0] port_fault_q
);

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

  // APB HANDSHAKE
  a_no_ready_before_open :
  assert property (!accept_enable_i |-> !apb_pready_o);
  a_setup_never_ready :
  assert property (apb_psel_i && !apb_penable_i |=> !apb_pready_o);
  a_one_wait_state :
  assert property (accept_enable_i && apb_psel_i && apb_penable_i && !apb_pready_o |=>
      apb_pready_o);
  a_ready_after_wait_state :
  assert property (apb_pready_o |-> $past(
      accept_enable_i && apb_psel_i && apb_penable_i && !apb_pready_o
  ));
  a_error_only_with_ready :
  assert property (apb_pslverr_o |-> apb_pready_o);
  a_enable_needs_select :
  assert property (apb_penable_i |-> apb_psel_i);
  a_setup_then_access :
  assert property (apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ));
  a_access_held :
  assert property (
      apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i && apb_penable_i &&
      $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ));
  // Read data is taken in the wait state and held until the next one.
  a_read_data_sampled :
  assert property (access |=> apb_prdata_o == $past(read_data));
  a_read_data_held :
  assert property (!access |=> $stable(apb_prdata_o));
  a_read_data_known :
  assert property (apb_psel_i && apb_penable_i && apb_pready_o && !apb_pwrite_i |-> !$isunknown(
      apb_prdata_o
  ) && !$isunknown(
      apb_pslverr_o
  ));

  // COMMITS AND COMMANDS
  a_cfg_only_on_commit :
  assert property ($changed(csr_all_cfg_o) |-> $past(cfg_commit));
  a_fault_commit_pulse :
  assert property (csr_fault_commit_o |=> !csr_fault_commit_o);
  a_command_pulse :
  assert property (csr_part_command_valid_o |=> !csr_part_command_valid_o);
  a_command_not_busy :
  assert property (csr_part_command_valid_o |-> !part_csr_busy_i);
  a_abort_pulse :
  assert property (csr_part_abort_o |=> !csr_part_abort_o);
  a_abort_only_busy :
  assert property (csr_part_abort_o |-> $past(command_busy) && !csr_part_command_valid_o);

  // A clearing read acts only in a wait state that the completion follows, and a write
  // only in the completing cycle.
  a_read_clear_completes :
  assert property (read_ok |-> access ##1 access_complete && apb_pready_o);
  a_write_on_completion :
  assert property (write_ok |-> access_complete && apb_pready_o && !apb_pslverr_o);

  // A refused access changes no register, commit or command.
  a_error_changes_nothing :
  assert property (apb_psel_i && apb_penable_i && apb_pslverr_o |=> $stable(
      csr_all_cfg_o
  ) && $stable(
      cfg_shadow_q
  ) && !csr_fault_commit_o && !csr_part_command_valid_o && !csr_part_abort_o);

  // WATCHDOG AND FAULT RULE
  a_refuse_watchdog_off :
  assert property (access && cfg_commit_request && watchdog_off_refused |=> apb_pslverr_o);
  a_refuse_fault_on :
  assert property (access && fault_commit_request && fault_on_refused |=> apb_pslverr_o);
  // The rule is applied in the wait state of the commit.
  a_watchdog_off_only_without_faults :
  assert property (cfg_commit && cfg_shadow_q.watchdog_limit == '0 |-> $past(!fault_in_use));
  a_faults_only_with_watchdog :
  assert property (csr_fault_commit_o |-> $past(
      csr_all_cfg_o.watchdog_limit != '0 || !fault_shadow_active
  ));

  // INTERRUPTS
  for (genvar irq = 0; irq < NumIrqs; irq++) begin : g_irq
    a_clear_by_write :
    assert property ($fell(irq_status_q[irq]) |-> $past(write_ok && irq_clear[irq]));
  end

  a_port_fault_irq :
  assert property ((port_fault & ~port_fault_q) != '0 |=> irq_status_q[NumIrqs-1]);
  a_port_fault_follows :
  assert property (port_fault_q == $past(port_fault));

  a_irq_level :
  assert property (irq_o == |(irq_status_q & irq_enable_q));

  // LINK EVENT BITS
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    a_event_sets_bit :
    assert property ((tx_csr_event_i[port] != '0) || (rx_csr_event_i[port] != '0) |=>
        port_event_any[port]);
    a_bit_cleared_by_write :
    assert property ($fell(
        port_event_any[port]
    ) |-> $past(
        link_event_write && 32'(port_index) == port
    ));
  end

endmodule

bind uk_csr uk_csr_chk #(.NumIrqs(NumIrqs)) u_csr_chk (.*);
