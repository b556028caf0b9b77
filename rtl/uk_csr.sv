// APB4 register block with shadowed configuration, status and interrupt.
module uk_csr
  import uk_pkg::*;
  import uk_csr_pkg::*;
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
    // Only PPROT[0] is checked, the secure and instruction bits are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    apb_pready_o,
    output logic [   DataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    output logic irq_o,

    // CONFIGURATION
    output uk_cfg_t csr_all_cfg_o,

    // PARTITIONS
    output logic [  NumPorts-1:0][AddrWidth-1:0] csr_part_free_mask_o,
    output logic                                 csr_part_command_valid_o,
    output logic [ AddrWidth-1:0]                csr_part_region_base_o,
    output logic [ AddrWidth-1:0]                csr_part_region_mask_o,
    output logic [TimerWidth-1:0]                csr_part_timeout_o,
    output logic                                 csr_part_abort_o,
    input  logic                                 part_csr_busy_i,
    input  logic                                 part_csr_done_i,
    input  logic                                 part_csr_error_i,
    input  logic [           1:0]                part_csr_error_code_i,
    input  logic [  NumPorts-1:0][AddrWidth-1:0] part_csr_free_mask_i,

    // FAULTS
    output logic                                         csr_fault_commit_o,
    output uk_label_t [NumLabels-1:0]                    csr_fault_labels_o,
    output logic      [ NumBoxes-1:0]                    csr_fault_stagem_box_fault_o,
    output logic      [ NumBoxes-1:0]                    csr_fault_stage0_box_fault_o,
    output logic                                         csr_fault_stagem_force_o,
    input  uk_label_t [NumLabels-1:0]                    fault_csr_labels_i,
    input  logic      [ NumBoxes-1:0]                    fault_csr_stagem_enable_i,
    input  logic      [ NumBoxes-1:0]                    fault_csr_stage0_bypass_i,
    input  logic      [ NumBoxes-1:0]                    fabric_csr_stagem_active_i,
    input  logic      [ NumBoxes-1:0]                    fabric_csr_stage0_active_i,
    input  logic      [ NumPairs-1:0]                    fault_csr_criterion_fail_i,
    input  logic                                         fault_csr_cube0_lost_i,
    input  logic                                         fault_csr_overflow_i,
    input  logic                                         fault_csr_label_event_i,
    input  logic      [ NumPorts-1:0][         1:0]      fault_csr_port_fault_i,
    input  logic      [   LogPorts:0][NumBoxes-1:0][1:0] fabric_csr_firewall_i,
    input  logic      [   LogPorts:0][NumBoxes-1:0][1:0] fabric_csr_overflow_i,

    // INGRESS STATUS
    input logic [NumPorts-1:0]                      tx_csr_status_valid_i,
    input logic [NumPorts-1:0][StatusCodeWidth-1:0] tx_csr_status_code_i,

    // INJECTION AND EJECTION LINK EVENTS
    input uk_link_event_t [NumPorts-1:0] tx_csr_event_i,
    input uk_link_event_t [NumPorts-1:0] rx_csr_event_i
);

  localparam int unsigned NumIrqs = 9;

  typedef enum logic [3:0] {
    IRQ_FIREWALL,
    IRQ_LABEL,
    IRQ_OVERFLOW,
    IRQ_PART_DONE,
    IRQ_PART_ERROR,
    IRQ_STATUS_EVENT,
    IRQ_LINK_EVENT,
    IRQ_FIFO_OVERFLOW,
    IRQ_PORT_FAULT
  } uk_irq_e;

  // ADDRESS DECODE
  uk_csr_reg_e                       access_reg_q;
  logic        [     IndexWidth-1:0] access_index_q;
  logic                              access_write_q;
  logic                              access_privileged_q;
  logic        [       LogPorts-1:0] port_index;
  logic        [LabelIndexWidth-1:0] label_index;

  uk_csr_decode u_decode (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .apb_psel_i         (apb_psel_i),
      .apb_pwrite_i       (apb_pwrite_i),
      .apb_paddr_i        (apb_paddr_i),
      .apb_privileged_i   (apb_pprot_i[0]),
      .access_reg_o       (access_reg_q),
      .access_index_o     (access_index_q),
      .access_write_o     (access_write_q),
      .access_privileged_o(access_privileged_q)
  );

  assign port_index  = access_index_q[LogPorts-1:0];
  assign label_index = access_index_q[LabelIndexWidth-1:0];

  // ACCESS PHASE
  // Every access has one wait state. The first access cycle decides the transfer: a read
  // samples and clears there, and the refusal of a write is taken there. PRDATA, PSLVERR
  // and PREADY come from flops in the second cycle, in whose closing edge a write acts.
  logic access;  // first access cycle, ports open
  logic access_complete;  // second access cycle, PREADY high
  logic access_error;
  logic write_ok;
  logic read_ok;
  logic command_busy;
  logic ready_q;
  logic error_q;
  logic busy_sample_q;  // command busy in the first access cycle
  logic [DataWidth-1:0] read_data;
  logic [DataWidth-1:0] read_data_q;
  logic [DataWidth-1:0] strobe_mask;
  logic [DataWidth-1:0] write_bits;  // written bits, strobes applied
  logic cfg_commit_request;
  logic fault_commit_request;
  logic watchdog_off_refused;  // CFG_COMMIT would turn the watchdog off with faults in use
  logic fault_on_refused;  // FAULT_COMMIT would use faults with the watchdog off

  assign access = apb_psel_i && apb_penable_i && accept_enable_i && !ready_q;
  assign access_complete = apb_psel_i && apb_penable_i && ready_q;
  // Busy covers the cycle in which the result pulse is on its way to PART_STATUS.
  assign command_busy = part_csr_busy_i || csr_part_command_valid_o || part_csr_done_i ||
      part_csr_error_i;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{apb_pstrb_i[byte_index]}};
    end
  end

  assign write_bits = apb_pwdata_i & strobe_mask;

  // Partition masks, timeout and commands are refused while a command is busy, because
  // the command reads them until it completes. A command write that aborts is taken.
  logic part_abort_request;

  assign part_abort_request = (access_reg_q == REG_PART_CMD) && write_bits[30];

  always_comb begin
    access_error = 1'b0;
    if (access_reg_q == REG_NONE) begin
      access_error = 1'b1;
    end else if (access_write_q) begin
      if (!access_privileged_q || is_read_only(access_reg_q)) begin
        access_error = 1'b1;
      end else if (command_busy && !part_abort_request &&
                   ((access_reg_q == REG_PART_MASK) || (access_reg_q == REG_PART_CMD) ||
                    (access_reg_q == REG_PART_TIMEOUT))) begin
        access_error = 1'b1;
      end else if (cfg_commit_request && watchdog_off_refused) begin
        access_error = 1'b1;
      end else if (fault_commit_request && fault_on_refused) begin
        access_error = 1'b1;
      end
    end
  end

  assign apb_pready_o  = ready_q;
  assign apb_prdata_o  = read_data_q;
  assign apb_pslverr_o = error_q;
  assign write_ok      = access_complete && access_write_q && !error_q;
  assign read_ok       = access && !access_write_q && !access_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      error_q       <= 1'b0;
      busy_sample_q <= 1'b0;
    end else begin
      ready_q       <= access;
      error_q       <= access && access_error;
      busy_sample_q <= access && command_busy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (access) begin
      read_data_q <= read_data;
    end
  end

  function automatic logic is_read_only(input uk_csr_reg_e register);
    case (register)
      REG_ID, REG_PARAM, REG_VERSION, REG_PART_STATUS, REG_STAGEM_ENABLE, REG_STAGE0_BYPASS,
      REG_STAGEM_ACTIVE, REG_STAGE0_ACTIVE, REG_CRITERION_FAIL, REG_FAULT_STATUS,
      REG_OVERFLOW_EVENT, REG_FIREWALL_EVENT, REG_LABEL, REG_LINK_EVENT_PORTS_LOW,
      REG_LINK_EVENT_PORTS_HIGH, REG_PORT_FAULT_LOW, REG_PORT_FAULT_HIGH,
      REG_WATCHDOG_LIMIT_ACTIVE, REG_RETRANS_TIMEOUT_ACTIVE,
      REG_RETRY_LIMIT_ACTIVE, REG_FAULT_THRESHOLD_ACTIVE, REG_LEAK_PERIOD_ACTIVE,
      REG_PART_MASK_ACTIVE, REG_STATUS_COUNT:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [DataWidth-1:0] merge(input logic [DataWidth-1:0] old_value);
    return (old_value & ~strobe_mask) | write_bits;
  endfunction

  function automatic logic [NumBoxes-1:0] merge_boxes(input logic [NumBoxes-1:0] old_value);
    logic [DataWidth-1:0] word;
    word = '0;
    word[NumBoxes-1:0] = old_value;
    word = merge(word);
    return word[NumBoxes-1:0];
  endfunction

  logic write_reg_watchdog;
  logic write_reg_retrans;
  logic write_reg_retry;
  logic write_reg_threshold;
  logic write_reg_leak;

  assign write_reg_watchdog  = write_ok && (access_reg_q == REG_WATCHDOG_LIMIT);
  assign write_reg_retrans   = write_ok && (access_reg_q == REG_RETRANS_TIMEOUT);
  assign write_reg_retry     = write_ok && (access_reg_q == REG_RETRY_LIMIT);
  assign write_reg_threshold = write_ok && (access_reg_q == REG_FAULT_THRESHOLD);
  assign write_reg_leak      = write_ok && (access_reg_q == REG_LEAK_PERIOD);

  // CONFIGURATION SHADOW AND ACTIVE

  uk_cfg_t cfg_shadow_q;
  logic    cfg_commit;

  assign cfg_commit = write_ok && cfg_commit_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_shadow_q <= CfgReset;
    end else begin
      if (write_reg_watchdog) begin
        cfg_shadow_q.watchdog_limit <= TimerWidth'(merge(32'(cfg_shadow_q.watchdog_limit)));
      end
      if (write_reg_retrans) begin
        cfg_shadow_q.retrans_timeout <= TimerWidth'(merge(32'(cfg_shadow_q.retrans_timeout)));
      end
      if (write_reg_retry) begin
        cfg_shadow_q.retry_limit <= RetryWidth'(merge(32'(cfg_shadow_q.retry_limit)));
      end
      if (write_reg_threshold) begin
        cfg_shadow_q.fault_threshold <= ThresholdWidth'(merge(32'(cfg_shadow_q.fault_threshold)));
      end
      if (write_reg_leak) begin
        cfg_shadow_q.leak_period <= TimerWidth'(merge(32'(cfg_shadow_q.leak_period)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_all_cfg_o <= CfgReset;
    end else if (cfg_commit) begin
      csr_all_cfg_o <= cfg_shadow_q;
    end
  end

  // PARTITION REGISTERS
  logic part_go;
  logic part_abort;

  // Busy is taken from the first access cycle, so a write seen as an abort starts no
  // command even when the command ends before the write completes.
  assign part_go = write_ok && (access_reg_q == REG_PART_CMD) && write_bits[31] && !busy_sample_q;
  assign part_abort = write_ok && part_abort_request && command_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_part_free_mask_o <= '{default: '1};
    end else if (write_ok && (access_reg_q == REG_PART_MASK)) begin
      // Bit 0 is always free (partitions never split even from odd ports).
      csr_part_free_mask_o[port_index] <= AddrWidth'(merge(
          32'(csr_part_free_mask_o[port_index])
      )) | AddrWidth'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_part_command_valid_o <= 1'b0;
      csr_part_abort_o         <= 1'b0;
      csr_part_region_base_o   <= '0;
      csr_part_region_mask_o   <= '0;
    end else begin
      csr_part_command_valid_o <= part_go;
      csr_part_abort_o         <= part_abort;
      if (part_go) begin
        csr_part_region_base_o <= apb_pwdata_i[AddrWidth-1:0];
        csr_part_region_mask_o <= apb_pwdata_i[8+:AddrWidth];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_part_timeout_o <= '0;
    end else if (write_ok && (access_reg_q == REG_PART_TIMEOUT)) begin
      csr_part_timeout_o <= TimerWidth'(merge(32'(csr_part_timeout_o)));
    end
  end

  // Done and error stay set until the next go.
  logic       part_done_q;
  logic       part_error_q;
  logic [1:0] part_error_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_done_q       <= 1'b0;
      part_error_q      <= 1'b0;
      part_error_code_q <= '0;
    end else if (part_go) begin
      part_done_q       <= 1'b0;
      part_error_q      <= 1'b0;
      part_error_code_q <= '0;
    end else begin
      if (part_csr_done_i) begin
        part_done_q <= 1'b1;
      end
      if (part_csr_error_i) begin
        part_error_q      <= 1'b1;
        part_error_code_q <= part_csr_error_code_i;
      end
    end
  end

  // FAULT REGISTERS
  logic fault_commit;

  assign fault_commit = write_ok && fault_commit_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_fault_commit_o <= 1'b0;
    end else begin
      csr_fault_commit_o <= fault_commit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_fault_stagem_force_o     <= 1'b0;
      csr_fault_stagem_box_fault_o <= '0;
      csr_fault_stage0_box_fault_o <= '0;
    end else if (write_ok) begin
      if (access_reg_q == REG_STAGEM_FORCE) begin
        csr_fault_stagem_force_o <= write_bits[0] | (csr_fault_stagem_force_o & !apb_pstrb_i[0]);
      end
      if (access_reg_q == REG_STAGEM_BOX_FAULT) begin
        csr_fault_stagem_box_fault_o <= merge_boxes(csr_fault_stagem_box_fault_o);
      end
      if (access_reg_q == REG_STAGE0_BOX_FAULT) begin
        csr_fault_stage0_box_fault_o <= merge_boxes(csr_fault_stage0_box_fault_o);
      end
    end
  end

  // Reserved bits of the label word are not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DataWidth-1:0] label_write;
  /* verilator lint_on UNUSEDSIGNAL */

  assign label_write = merge(label_to_word(csr_fault_labels_o[label_index]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_fault_labels_o <= '0;
    end else if (write_ok && (access_reg_q == REG_SW_LABEL)) begin
      csr_fault_labels_o[label_index] <=
          word_to_label(label_write[31:30], label_write[8+:StageWidth], label_write[AddrWidth-1:0]);
    end
  end

  // WATCHDOG AND FAULT RULE
  // A stage-m switch waits for worm boundaries, and only the credit watchdog ends a worm
  // whose tail was lost on an injection link. The watchdog therefore cannot be turned
  // off while faults are in use, and faults cannot be committed while it is off.
  logic fault_shadow_active;  // the fault shadow would activate a label, bypass or force
  logic fault_committed_q;  // the last accepted fault commit did
  logic fault_in_use;

  assign cfg_commit_request = access_write_q && (access_reg_q == REG_CFG_COMMIT) && write_bits[0];
  assign fault_commit_request = access_write_q && (access_reg_q == REG_FAULT_COMMIT) &&
      write_bits[0];

  always_comb begin
    fault_shadow_active = csr_fault_stagem_force_o || (csr_fault_stagem_box_fault_o != '0) ||
        (csr_fault_stage0_box_fault_o != '0);
    for (int unsigned label = 0; label < NumLabels; label++) begin
      fault_shadow_active |=
          label_held(csr_fault_labels_o[label].valid, csr_fault_labels_o[label].stage);
    end
    fault_in_use = fault_committed_q || (fault_csr_stagem_enable_i != '0) ||
        (fault_csr_stage0_bypass_i != '0);
    for (int unsigned label = 0; label < NumLabels; label++) begin
      fault_in_use |= fault_csr_labels_i[label].valid;
    end
  end

  assign watchdog_off_refused = (cfg_shadow_q.watchdog_limit == '0) && fault_in_use;
  assign fault_on_refused = (csr_all_cfg_o.watchdog_limit == '0) && fault_shadow_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_committed_q <= 1'b0;
    end else if (fault_commit) begin
      fault_committed_q <= fault_shadow_active;
    end
  end

  // FIREWALL EVENT
  logic [DataWidth-1:0] firewall_record;

  uk_csr_event_record u_firewall (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .event_i     (fabric_csr_firewall_i),
      .read_clear_i(read_ok && (access_reg_q == REG_FIREWALL_EVENT)),
      .record_o    (firewall_record)
  );

  // BOX FIFO OVERFLOW EVENT
  logic [DataWidth-1:0] overflow_record;

  uk_csr_event_record u_overflow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .event_i     (fabric_csr_overflow_i),
      .read_clear_i(read_ok && (access_reg_q == REG_OVERFLOW_EVENT)),
      .record_o    (overflow_record)
  );

  // PORT STATUS
  logic [DataWidth-1:0] port_count_word;
  logic [DataWidth-1:0] port_event_word;
  logic [ NumPorts-1:0] port_event_any;
  logic                 link_event_any;
  logic                 link_event_write;

  assign link_event_write = write_ok && (access_reg_q == REG_LINK_EVENT);

  uk_csr_port_status u_port_status (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_status_valid_i (tx_csr_status_valid_i),
      .tx_status_code_i  (tx_csr_status_code_i),
      .tx_event_i        (tx_csr_event_i),
      .rx_event_i        (rx_csr_event_i),
      .port_index_i      (port_index),
      .count_clear_i     (read_ok && (access_reg_q == REG_STATUS_COUNT)),
      .event_clear_i     (link_event_write),
      .event_clear_bits_i({write_bits[11:8], write_bits[3:0]}),
      .count_word_o      (port_count_word),
      .event_word_o      (port_event_word),
      .event_ports_o     (port_event_any),
      .event_any_o       (link_event_any)
  );

  logic [2*DataWidth-1:0] port_event_summary;

  assign port_event_summary = (2 * DataWidth)'(port_event_any);

  // PORT LINK FAULTS
  // A port reads 1 while its injection or ejection link is counted at the error threshold.
  logic [NumPorts-1:0] port_fault;
  logic [NumPorts-1:0] port_fault_q;
  logic [NumPorts-1:0] port_fault_rise;
  logic [2*DataWidth-1:0] port_fault_summary;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_fault[port] = |fault_csr_port_fault_i[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_fault_q <= '0;
    end else if (port_fault != port_fault_q) begin
      port_fault_q <= port_fault;
    end
  end

  assign port_fault_rise = port_fault & ~port_fault_q;
  assign port_fault_summary = (2 * DataWidth)'(port_fault_q);

  // INTERRUPTS
  // A hardware event in the cycle of a write-one-to-clear keeps its bit set.
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumIrqs-1:0] irq_status_next;
  logic [NumIrqs-1:0] irq_enable_next;
  logic [NumIrqs-1:0] irq_event;
  logic [NumIrqs-1:0] irq_clear;
  logic               irq_enable_write;
  logic               irq_q;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FIREWALL] = |fabric_csr_firewall_i;
    irq_event[IRQ_LABEL] = fault_csr_label_event_i;
    irq_event[IRQ_OVERFLOW] = fault_csr_overflow_i;
    irq_event[IRQ_PART_DONE] = part_csr_done_i;
    irq_event[IRQ_PART_ERROR] = part_csr_error_i;
    irq_event[IRQ_STATUS_EVENT] = |tx_csr_status_valid_i;
    irq_event[IRQ_LINK_EVENT] = link_event_any;
    irq_event[IRQ_FIFO_OVERFLOW] = |fabric_csr_overflow_i;
    irq_event[IRQ_PORT_FAULT] = |port_fault_rise;
    irq_clear = (write_ok && (access_reg_q == REG_IRQ_STATUS)) ? write_bits[NumIrqs-1:0] : '0;
  end

  assign irq_enable_write = write_ok && (access_reg_q == REG_IRQ_ENABLE);
  assign irq_status_next  = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_next  = irq_enable_write ? NumIrqs'(merge(32'(irq_enable_q))) : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (|irq_event || |irq_clear) begin
      irq_status_q <= irq_status_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= irq_enable_next;
    end
  end

  // The interrupt flop takes the next status and enables, so irq_o follows them in the
  // same cycle as before it was registered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq_o = irq_q;

  // Overflow stays set until IRQ_STATUS bit 2 is cleared.
  logic overflow_sticky_q;
  logic overflow_clear;

  assign overflow_clear = irq_clear[IRQ_OVERFLOW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_sticky_q <= 1'b0;
    end else if (fault_csr_overflow_i || overflow_clear) begin
      overflow_sticky_q <= fault_csr_overflow_i;
    end
  end

  // READ DATA
  // Sampled into read_data_q in the first access cycle.
  always_comb begin
    read_data = '0;
    if (!access_write_q) begin
      case (access_reg_q)
        REG_ID:                     read_data = IdValue;
        REG_PARAM: begin
          read_data[7:0]   = 8'(NumPorts);
          read_data[11:8]  = 4'(NumLabels);
          read_data[15:12] = 4'(LogPorts);
        end
        REG_VERSION: begin
          read_data[15:8] = VersionMajor;
          read_data[7:0]  = VersionMinor;
        end
        REG_WATCHDOG_LIMIT:         read_data = 32'(cfg_shadow_q.watchdog_limit);
        REG_RETRANS_TIMEOUT:        read_data = 32'(cfg_shadow_q.retrans_timeout);
        REG_RETRY_LIMIT:            read_data = 32'(cfg_shadow_q.retry_limit);
        REG_FAULT_THRESHOLD:        read_data = 32'(cfg_shadow_q.fault_threshold);
        REG_LEAK_PERIOD:            read_data = 32'(cfg_shadow_q.leak_period);
        REG_PART_STATUS: begin
          read_data[0]   = command_busy;
          read_data[1]   = part_done_q;
          read_data[2]   = part_error_q;
          read_data[9:8] = part_error_code_q;
        end
        REG_PART_TIMEOUT:           read_data = 32'(csr_part_timeout_o);
        REG_STAGEM_FORCE:           read_data = 32'(csr_fault_stagem_force_o);
        REG_STAGEM_BOX_FAULT:       read_data[NumBoxes-1:0] = csr_fault_stagem_box_fault_o;
        REG_STAGE0_BOX_FAULT:       read_data[NumBoxes-1:0] = csr_fault_stage0_box_fault_o;
        REG_STAGEM_ENABLE:          read_data[NumBoxes-1:0] = fault_csr_stagem_enable_i;
        REG_STAGE0_BYPASS:          read_data[NumBoxes-1:0] = fault_csr_stage0_bypass_i;
        REG_STAGEM_ACTIVE:          read_data[NumBoxes-1:0] = fabric_csr_stagem_active_i;
        REG_STAGE0_ACTIVE:          read_data[NumBoxes-1:0] = fabric_csr_stage0_active_i;
        REG_CRITERION_FAIL:         read_data = 32'(fault_csr_criterion_fail_i);
        REG_FAULT_STATUS: begin
          read_data[0] = fault_csr_cube0_lost_i;
          read_data[1] = overflow_sticky_q;
        end
        REG_OVERFLOW_EVENT:         read_data = overflow_record;
        REG_IRQ_STATUS:             read_data = 32'(irq_status_q);
        REG_IRQ_ENABLE:             read_data = 32'(irq_enable_q);
        REG_FIREWALL_EVENT:         read_data = firewall_record;
        REG_SW_LABEL:               read_data = label_to_word(csr_fault_labels_o[label_index]);
        REG_LABEL:                  read_data = label_to_word(fault_csr_labels_i[label_index]);
        REG_LINK_EVENT_PORTS_LOW:   read_data = port_event_summary[DataWidth-1:0];
        REG_LINK_EVENT_PORTS_HIGH:  read_data = port_event_summary[2*DataWidth-1:DataWidth];
        REG_PORT_FAULT_LOW:         read_data = port_fault_summary[DataWidth-1:0];
        REG_PORT_FAULT_HIGH:        read_data = port_fault_summary[2*DataWidth-1:DataWidth];
        REG_WATCHDOG_LIMIT_ACTIVE:  read_data = 32'(csr_all_cfg_o.watchdog_limit);
        REG_RETRANS_TIMEOUT_ACTIVE: read_data = 32'(csr_all_cfg_o.retrans_timeout);
        REG_RETRY_LIMIT_ACTIVE:     read_data = 32'(csr_all_cfg_o.retry_limit);
        REG_FAULT_THRESHOLD_ACTIVE: read_data = 32'(csr_all_cfg_o.fault_threshold);
        REG_LEAK_PERIOD_ACTIVE:     read_data = 32'(csr_all_cfg_o.leak_period);
        REG_PART_MASK:              read_data = 32'(csr_part_free_mask_o[port_index]);
        REG_PART_MASK_ACTIVE:       read_data = 32'(part_csr_free_mask_i[port_index]);
        REG_STATUS_COUNT:           read_data = port_count_word;
        REG_LINK_EVENT:             read_data = port_event_word;
        default:                    read_data = '0;
      endcase
    end
  end

  // FUNCTIONS
  // The fault manager holds a label only when it is valid and names stage 1 to m.
  function automatic logic label_held(input logic valid, input logic [StageWidth-1:0] stage);
    return valid && (stage != '0) && (32'(stage) <= LogPorts);
  endfunction

  function automatic logic [DataWidth-1:0] label_to_word(input uk_label_t label);
    logic [DataWidth-1:0] word;
    word = '0;
    word[31] = label.valid;
    word[30] = label.box;
    word[8+:StageWidth] = label.stage;
    word[AddrWidth-1:0] = label.link;
    return word;
  endfunction

  function automatic uk_label_t word_to_label(input logic [1:0] flags,
                                              input logic [StageWidth-1:0] stage,
                                              input logic [AddrWidth-1:0] link);
    uk_label_t label;
    label.valid = flags[1];
    label.box   = flags[0];
    label.stage = stage;
    label.link  = link;
    return label;
  endfunction

endmodule
