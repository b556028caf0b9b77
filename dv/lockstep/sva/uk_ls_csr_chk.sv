// Assertions for the lockstep register block.
module uk_ls_csr_chk
  import uk_ls_pkg::*;
// A checker reads only the bits and fields that it checks.
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    accept_enable_i,
    input logic                    apb_psel_i,
    input logic                    apb_penable_i,
    input logic                    apb_pwrite_i,
    input logic [ApbAddrWidth-1:0] apb_paddr_i,
    input logic [   DataWidth-1:0] apb_pwdata_i,
    input logic [             3:0] apb_pstrb_i,
    input logic [             2:0] apb_pprot_i,
    input logic                    apb_pready_o,
    input logic [   DataWidth-1:0] apb_prdata_o,
    input logic                    apb_pslverr_o,
    input logic                    irq_o,

    // ACCESS
    input uk_ls_reg_e access_reg_q,
    input logic       access_write_q,
    input logic       write_ok,

    // CONFIGURATION AND COMMANDS
    input uk_ls_cfg_t             csr_all_cfg_o,
    input uk_ls_cfg_t             cfg_shadow_q,
    input logic                   cfg_commit,
    input uk_ls_command_t         csr_recovery_command_o,
    input logic                   command_write,
    input uk_ls_recovery_status_t recovery_csr_status_i,

    // RECORDS AND COUNTERS
    input uk_ls_record_t                                   dissent_record_q,
    input uk_ls_record_t                                   split_record_q,
    input uk_ls_record_t                                   mismatch_record_q,
    input uk_ls_record_t                                   corrected_record_q,
    input uk_ls_record_t                                   uncorrected_record_q,
    input logic          [NumCounters-1:0][CountWidth-1:0] count_q,
    input logic          [NumCounters-1:0][           1:0] count_increment,
    input logic          [NumCounters-1:0]                 count_read,

    // INTERRUPTS
    input logic [NumIrqs-1:0] irq_status_q,
    input logic [NumIrqs-1:0] irq_enable_q,
    input logic [NumIrqs-1:0] irq_event,
    input logic [NumIrqs-1:0] irq_clear
);
  /* verilator lint_on UNUSEDSIGNAL */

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

  localparam logic [CountWidth-1:0] CountMax = '1;

  // APB HANDSHAKE
  a_no_ready_before_open :
  assert property (!accept_enable_i |-> !apb_pready_o);
  a_zero_wait :
  assert property (accept_enable_i && apb_psel_i && apb_penable_i |-> apb_pready_o);
  a_enable_needs_select :
  assert property (apb_penable_i |-> apb_psel_i);
  a_setup_then_access :
  assert property (apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ) && $stable(
      apb_pstrb_i
  ));
  a_access_held :
  assert property (apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i &&
      apb_penable_i && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ));
  a_response_known :
  assert property (apb_psel_i && apb_penable_i && apb_pready_o |-> !$isunknown(
      apb_prdata_o
  ) && !$isunknown(
      apb_pslverr_o
  ));

  // The access phase answers from the sample of its own address. A setup phase that
  // began in reset is sampled only once the block leaves it, so these wait for pready.
  a_access_sampled :
  assert property (apb_psel_i && apb_penable_i && apb_pready_o |-> access_write_q == apb_pwrite_i);
  a_write_reads_zero :
  assert property (apb_psel_i && apb_penable_i && apb_pwrite_i |-> apb_prdata_o == '0);
  a_unmapped_refused :
  assert property (apb_psel_i && apb_penable_i && apb_pready_o && access_reg_q == REG_NONE |->
      apb_pslverr_o);
  a_unprivileged_write_refused :
  assert property (apb_psel_i && !apb_penable_i && apb_pwrite_i && !apb_pprot_i[0] |=>
      apb_pslverr_o);

  // CONFIGURATION
  a_cfg_only_on_commit :
  assert property ($changed(csr_all_cfg_o) |-> $past(cfg_commit));
  a_cfg_takes_shadow :
  assert property (cfg_commit |=> csr_all_cfg_o == $past(cfg_shadow_q));
  a_epoch_limit_in_range :
  assert property (csr_all_cfg_o.epoch_limit != '0 &&
      32'(csr_all_cfg_o.epoch_limit) <= MaxEpochBeats);
  a_shadow_only_on_write :
  assert property ($changed(cfg_shadow_q) |-> $past(write_ok));

  // COMMANDS
  a_command_after_write :
  assert property (csr_recovery_command_o != '0 |-> $past(command_write));
  a_command_pulse :
  assert property (csr_recovery_command_o != '0 |=> csr_recovery_command_o == '0);
  a_restart_only_stopped :
  assert property (csr_recovery_command_o.restart |-> $past(
      recovery_csr_status_i.state == STATE_STOP
  ));

  // A refused access changes no register and sends no command.
  a_error_changes_nothing :
  assert property (apb_psel_i && apb_penable_i && apb_pslverr_o |=> $stable(
      csr_all_cfg_o
  ) && $stable(
      cfg_shadow_q
  ) && $stable(
      irq_enable_q
  ) && csr_recovery_command_o == '0);

  // RECORDS
  a_records_stay_valid :
  assert property ($past(
      dissent_record_q.valid
  ) && $past(
      split_record_q.valid
  ) |-> dissent_record_q.valid && split_record_q.valid);
  a_memory_records_stay_valid :
  assert property ($past(
      mismatch_record_q.valid
  ) && $past(
      corrected_record_q.valid
  ) && $past(
      uncorrected_record_q.valid
  ) |-> mismatch_record_q.valid && corrected_record_q.valid && uncorrected_record_q.valid);

  // COUNTERS
  for (genvar counter = 0; counter < NumCounters; counter++) begin : g_count
    a_fall_only_on_read :
    assert property (count_q[counter] < $past(count_q[counter]) |-> $past(count_read[counter]));
    a_saturate :
    assert property (count_q[counter] == CountMax && !count_read[counter] |=>
        count_q[counter] == CountMax);
    a_count_events :
    assert property (!count_read[counter] && count_q[counter] < CountMax - 3 |=>
        count_q[counter] == $past(
        count_q[counter]
    ) + CountWidth'($past(
        count_increment[counter]
    )));
    a_read_keeps_events :
    assert property (count_read[counter] && count_q[counter] < CountMax - 3 |=>
        count_q[counter] == $past(
        count_q[counter]
    ) - $past(
        apb_prdata_o[CountWidth-1:0]
    ) + CountWidth'($past(
        count_increment[counter]
    )));
  end

  // INTERRUPTS
  a_irq_level :
  assert property (irq_o == |(irq_status_q & irq_enable_q));
  for (genvar irq = 0; irq < NumIrqs; irq++) begin : g_irq
    a_set_by_event :
    assert property (irq_event[irq] |=> irq_status_q[irq]);
    a_clear_by_write :
    assert property ($fell(irq_status_q[irq]) |-> $past(write_ok && irq_clear[irq]));
    a_rise_by_event :
    assert property ($rose(irq_status_q[irq]) |-> $past(irq_event[irq]));
  end

endmodule

bind uk_ls_csr uk_ls_csr_chk u_ls_csr_chk (.*);
