// APB4 registers of the lockstep controller: configuration, commands, status and events.
module uk_ls_csr
  import uk_ls_pkg::*;
(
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

    // CONFIGURATION AND COMMANDS
    output uk_ls_cfg_t     csr_all_cfg_o,
    output uk_ls_command_t csr_recovery_command_o,

    // EVENTS AND STATUS
    // Some fields of the unit events serve the recovery unit only.
    /* verilator lint_off UNUSEDSIGNAL */
    input uk_ls_vote_event_t                        vote_all_event_i,
    input logic                   [NumReplicas-1:0] vote_all_sync_i,
    input uk_ls_epoch_event_t                       epoch_all_event_i,
    input uk_ls_epoch_status_t                      epoch_csr_status_i,
    input uk_ls_memory_event_t                      egress_csr_memory_i,
    input uk_ls_recovery_status_t                   recovery_csr_status_i,
    input uk_ls_recovery_event_t                    recovery_csr_event_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SumWidth = CountWidth + 2;  // a count plus up to three events

  // SETUP SAMPLE
  // Decode, read data and error are registered in every selected cycle, so the access
  // phase drives PRDATA and PSLVERR straight from flops.
  uk_ls_reg_e                 decode_reg;
  logic                       decode_error;
  logic       [DataWidth-1:0] read_data;
  uk_ls_reg_e                 access_reg_q;
  logic                       access_write_q;
  logic                       access_error_q;
  logic       [DataWidth-1:0] read_data_q;

  always_comb begin
    logic [ApbAddrWidth-1:0] word_addr;
    word_addr  = {apb_paddr_i[ApbAddrWidth-1:2], 2'b00};
    decode_reg = REG_NONE;
    case (word_addr)
      AddrId:                    decode_reg = REG_ID;
      AddrParam:                 decode_reg = REG_PARAM;
      AddrVersion:               decode_reg = REG_VERSION;
      AddrSkewLimit:             decode_reg = REG_SKEW_LIMIT;
      AddrRestartTimeout:        decode_reg = REG_RESTART_TIMEOUT;
      AddrAckTimeout:            decode_reg = REG_ACK_TIMEOUT;
      AddrRetireThreshold:       decode_reg = REG_RETIRE_THRESHOLD;
      AddrRollbackLimit:         decode_reg = REG_ROLLBACK_LIMIT;
      AddrEpochLimit:            decode_reg = REG_EPOCH_LIMIT;
      AddrSingleEnable:          decode_reg = REG_SINGLE_ENABLE;
      AddrCfgCommit:             decode_reg = REG_CFG_COMMIT;
      AddrSkewLimitActive:       decode_reg = REG_SKEW_LIMIT_ACTIVE;
      AddrRestartTimeoutActive:  decode_reg = REG_RESTART_TIMEOUT_ACTIVE;
      AddrAckTimeoutActive:      decode_reg = REG_ACK_TIMEOUT_ACTIVE;
      AddrRetireThresholdActive: decode_reg = REG_RETIRE_THRESHOLD_ACTIVE;
      AddrRollbackLimitActive:   decode_reg = REG_ROLLBACK_LIMIT_ACTIVE;
      AddrEpochLimitActive:      decode_reg = REG_EPOCH_LIMIT_ACTIVE;
      AddrSingleEnableActive:    decode_reg = REG_SINGLE_ENABLE_ACTIVE;
      AddrCommand:               decode_reg = REG_COMMAND;
      AddrStatus:                decode_reg = REG_STATUS;
      AddrEpoch:                 decode_reg = REG_EPOCH;
      AddrScore:                 decode_reg = REG_SCORE;
      AddrDissentRecord:         decode_reg = REG_DISSENT_RECORD;
      AddrSplitRecord:           decode_reg = REG_SPLIT_RECORD;
      AddrMismatchRecord:        decode_reg = REG_MISMATCH_RECORD;
      AddrCorrectedRecord:       decode_reg = REG_CORRECTED_RECORD;
      AddrUncorrectedRecord:     decode_reg = REG_UNCORRECTED_RECORD;
      AddrDissentCount:          decode_reg = REG_DISSENT_COUNT0;
      AddrDissentCount + 12'h4:  decode_reg = REG_DISSENT_COUNT1;
      AddrDissentCount + 12'h8:  decode_reg = REG_DISSENT_COUNT2;
      AddrRollbackCount:         decode_reg = REG_ROLLBACK_COUNT;
      AddrResyncCount:           decode_reg = REG_RESYNC_COUNT;
      AddrRetireCount:           decode_reg = REG_RETIRE_COUNT;
      AddrCorrectedCount:        decode_reg = REG_CORRECTED_COUNT;
      AddrUncorrectedCount:      decode_reg = REG_UNCORRECTED_COUNT;
      AddrIrqStatus:             decode_reg = REG_IRQ_STATUS;
      AddrIrqEnable:             decode_reg = REG_IRQ_ENABLE;
      default:                   decode_reg = REG_NONE;
    endcase
    if (apb_paddr_i[1:0] != 2'b00) begin
      decode_reg = REG_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_reg_q   <= REG_NONE;
      access_write_q <= 1'b0;
      access_error_q <= 1'b0;
      read_data_q    <= '0;
    end else if (apb_psel_i) begin
      access_reg_q   <= decode_reg;
      access_write_q <= apb_pwrite_i;
      access_error_q <= decode_error;
      read_data_q    <= apb_pwrite_i ? '0 : read_data;
    end
  end

  // ACCESS PHASE
  logic                 access;
  logic                 write_ok;
  logic                 read_ok;
  logic [DataWidth-1:0] strobe_mask;
  logic [DataWidth-1:0] write_bits;  // written bits, strobes applied

  assign apb_pready_o = accept_enable_i;
  assign apb_prdata_o = read_data_q;
  assign apb_pslverr_o = access_error_q;

  assign access = apb_psel_i && apb_penable_i && accept_enable_i;
  assign write_ok = access && access_write_q && !access_error_q;
  assign read_ok = access && !access_write_q && !access_error_q;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{apb_pstrb_i[byte_index]}};
    end
  end

  assign write_bits = apb_pwdata_i & strobe_mask;

  function automatic logic [DataWidth-1:0] merge(input logic [DataWidth-1:0] old_value);
    return (old_value & ~strobe_mask) | write_bits;
  endfunction

  function automatic logic is_read_only(input uk_ls_reg_e register);
    case (register)
      REG_SKEW_LIMIT, REG_RESTART_TIMEOUT, REG_ACK_TIMEOUT, REG_RETIRE_THRESHOLD,
      REG_ROLLBACK_LIMIT, REG_EPOCH_LIMIT, REG_SINGLE_ENABLE, REG_CFG_COMMIT, REG_COMMAND,
      REG_IRQ_STATUS, REG_IRQ_ENABLE:
      return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // ERRORS
  // The refusals are decided on the setup sample. The shadow cannot change before the
  // access phase, and the controller leaves the stopped state only by a restart.
  uk_ls_cfg_t cfg_shadow_q;
  logic       commit_refused;
  logic       restart_refused;
  logic       controller_stopped;

  assign controller_stopped = recovery_csr_status_i.state == STATE_STOP;
  assign commit_refused = (decode_reg == REG_CFG_COMMIT) && apb_pwdata_i[0] && apb_pstrb_i[0] &&
      ((cfg_shadow_q.epoch_limit == '0) || (32'(cfg_shadow_q.epoch_limit) > MaxEpochBeats));
  assign restart_refused = (decode_reg == REG_COMMAND) && apb_pwdata_i[8] && apb_pstrb_i[1] &&
      !controller_stopped;

  always_comb begin
    decode_error = 1'b0;
    if (decode_reg == REG_NONE) begin
      decode_error = 1'b1;
    end else if (apb_pwrite_i) begin
      decode_error = !apb_pprot_i[0] || is_read_only(decode_reg) || commit_refused ||
          restart_refused;
    end
  end

  // CONFIGURATION SHADOW AND ACTIVE
  logic cfg_commit;

  assign cfg_commit = write_ok && (access_reg_q == REG_CFG_COMMIT) && write_bits[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_shadow_q <= CfgReset;
    end else if (write_ok) begin
      case (access_reg_q)
        REG_SKEW_LIMIT: begin
          cfg_shadow_q.skew_limit <= SkewWidth'(merge(32'(cfg_shadow_q.skew_limit)));
        end
        REG_RESTART_TIMEOUT: begin
          cfg_shadow_q.restart_timeout <= TimeoutWidth'(merge(32'(cfg_shadow_q.restart_timeout)));
        end
        REG_ACK_TIMEOUT: begin
          cfg_shadow_q.ack_timeout <= TimeoutWidth'(merge(32'(cfg_shadow_q.ack_timeout)));
        end
        REG_RETIRE_THRESHOLD: begin
          cfg_shadow_q.retire_threshold <= ScoreWidth'(merge(32'(cfg_shadow_q.retire_threshold)));
        end
        REG_ROLLBACK_LIMIT: begin
          cfg_shadow_q.rollback_limit <= RollbackWidth'(merge(32'(cfg_shadow_q.rollback_limit)));
        end
        REG_EPOCH_LIMIT: begin
          cfg_shadow_q.epoch_limit <= OffsetWidth'(merge(32'(cfg_shadow_q.epoch_limit)));
        end
        REG_SINGLE_ENABLE: begin
          cfg_shadow_q.single_enable <= merge(32'(cfg_shadow_q.single_enable)) [0];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_all_cfg_o <= CfgReset;
    end else if (cfg_commit) begin
      csr_all_cfg_o <= cfg_shadow_q;
    end
  end

  // COMMANDS
  logic command_write;

  assign command_write = write_ok && (access_reg_q == REG_COMMAND);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_recovery_command_o <= '0;
    end else begin
      csr_recovery_command_o.readmit <= command_write ? write_bits[NumReplicas-1:0] : '0;
      csr_recovery_command_o.restart <= command_write && write_bits[8];
    end
  end

  // EVENT RECORDS
  logic voted_marker;
  logic [EpochWidth-1:0] marker_number_q;  // last agreed marker, the epoch of vote records
  logic dissent;
  logic [ReplicaWidth-1:0] dissent_replica;
  uk_ls_record_t dissent_record_q;
  uk_ls_record_t split_record_q;
  uk_ls_record_t mismatch_record_q;
  uk_ls_record_t corrected_record_q;
  uk_ls_record_t uncorrected_record_q;

  assign voted_marker = vote_all_event_i.valid && vote_all_event_i.marker &&
      ((vote_all_event_i.outcome == OUTCOME_AGREED) ||
       (vote_all_event_i.outcome == OUTCOME_AGREED_DISSENT) ||
       (vote_all_event_i.outcome == OUTCOME_SINGLE));
  assign dissent = vote_all_event_i.valid && (vote_all_event_i.leave != '0);

  always_comb begin
    dissent_replica = '0;
    for (int replica = NumReplicas - 1; replica >= 0; replica--) begin
      if (vote_all_event_i.leave[replica]) begin
        dissent_replica = ReplicaWidth'(replica);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_number_q <= '0;
    end else if (voted_marker) begin
      marker_number_q <= vote_all_event_i.number;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dissent_record_q <= '0;
    end else if (dissent) begin
      dissent_record_q <= '{
          valid: 1'b1,
          code: 3'(vote_all_event_i.reason[dissent_replica]),
          replica: dissent_replica,
          offset: vote_all_event_i.offset,
          epoch: marker_number_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_record_q <= '0;
    end else if (vote_all_event_i.valid && (vote_all_event_i.outcome == OUTCOME_SPLIT)) begin
      split_record_q <= '{
          valid: 1'b1,
          code: 3'(vote_all_event_i.split),
          replica: '0,
          offset: vote_all_event_i.offset,
          epoch: marker_number_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_record_q <= '0;
    end else if (epoch_all_event_i.mismatch) begin
      mismatch_record_q <= '{
          valid: 1'b1,
          code: '0,
          replica: '0,
          offset: epoch_all_event_i.offset,
          epoch: recovery_csr_status_i.epoch
      };
    end
  end

  // A replay read and an egress read may both report in one cycle. The record keeps the
  // replay read's and the counter takes both.
  uk_ls_memory_event_t replay_memory;

  assign replay_memory = epoch_all_event_i.memory;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_record_q <= '0;
    end else if (replay_memory.corrected || egress_csr_memory_i.corrected) begin
      corrected_record_q <= '{
          valid: 1'b1,
          code: 3'(replay_memory.corrected),
          replica: '0,
          offset: replay_memory.corrected ? replay_memory.slot : egress_csr_memory_i.slot,
          epoch: recovery_csr_status_i.epoch
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorrected_record_q <= '0;
    end else if (replay_memory.uncorrected || egress_csr_memory_i.uncorrected) begin
      uncorrected_record_q <= '{
          valid: 1'b1,
          code: 3'(replay_memory.uncorrected),
          replica: '0,
          offset: replay_memory.uncorrected ? replay_memory.slot : egress_csr_memory_i.slot,
          epoch: recovery_csr_status_i.epoch
      };
    end
  end

  // COUNTERS
  // A clearing read subtracts the value it returned, so events after its sample are kept.
  logic [NumCounters-1:0][CountWidth-1:0] count_q;
  logic [NumCounters-1:0][           1:0] count_increment;
  logic [NumCounters-1:0]                 count_read;

  always_comb begin
    for (int replica = 0; replica < NumReplicas; replica++) begin
      count_increment[int'(COUNT_DISSENT0)+replica] =
          2'(dissent && vote_all_event_i.leave[replica]);
    end
    count_increment[COUNT_ROLLBACK] =
        2'(recovery_csr_event_i.rollback || recovery_csr_event_i.realign);
    count_increment[COUNT_RESYNC] = 2'($countones(recovery_csr_event_i.resync));
    count_increment[COUNT_RETIRE] = 2'($countones(recovery_csr_event_i.retire));
    count_increment[COUNT_CORRECTED] =
        2'(replay_memory.corrected) + 2'(egress_csr_memory_i.corrected);
    count_increment[COUNT_UNCORRECTED] =
        2'(replay_memory.uncorrected) + 2'(egress_csr_memory_i.uncorrected);

    count_read = '0;
    if (read_ok) begin
      case (access_reg_q)
        REG_DISSENT_COUNT0:    count_read[COUNT_DISSENT0] = 1'b1;
        REG_DISSENT_COUNT1:    count_read[COUNT_DISSENT1] = 1'b1;
        REG_DISSENT_COUNT2:    count_read[COUNT_DISSENT2] = 1'b1;
        REG_ROLLBACK_COUNT:    count_read[COUNT_ROLLBACK] = 1'b1;
        REG_RESYNC_COUNT:      count_read[COUNT_RESYNC] = 1'b1;
        REG_RETIRE_COUNT:      count_read[COUNT_RETIRE] = 1'b1;
        REG_CORRECTED_COUNT:   count_read[COUNT_CORRECTED] = 1'b1;
        REG_UNCORRECTED_COUNT: count_read[COUNT_UNCORRECTED] = 1'b1;
        default:               ;
      endcase
    end
  end

  for (genvar counter = 0; counter < NumCounters; counter++) begin : g_count
    logic [SumWidth-1:0] sum;

    assign sum = SumWidth'(count_q[counter]) + SumWidth'(count_increment[counter]) -
        (count_read[counter] ? SumWidth'(read_data_q[CountWidth-1:0]) : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[counter] <= '0;
      end else if ((count_increment[counter] != '0) || count_read[counter]) begin
        count_q[counter] <= (sum > SumWidth'({CountWidth{1'b1}})) ? '1 : CountWidth'(sum);
      end
    end
  end

  // INTERRUPTS
  // A hardware event in the cycle of a write-one-to-clear keeps its bit set.
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumIrqs-1:0] irq_event;
  logic [NumIrqs-1:0] irq_clear;
  logic [NumIrqs-1:0] irq_status_next;
  logic [NumIrqs-1:0] irq_enable_next;
  logic               committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
    end else if (committed_q != recovery_csr_status_i.committed) begin
      committed_q <= recovery_csr_status_i.committed;
    end
  end

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_STOP] = recovery_csr_event_i.stop;
    irq_event[IRQ_DISSENT] = dissent;
    irq_event[IRQ_ROLLBACK] = recovery_csr_event_i.rollback || recovery_csr_event_i.realign;
    irq_event[IRQ_RESYNC] = recovery_csr_event_i.resync != '0;
    irq_event[IRQ_RETIRE] = recovery_csr_event_i.retire != '0;
    irq_event[IRQ_MISMATCH] = epoch_all_event_i.mismatch;
    irq_event[IRQ_CORRECTED] = replay_memory.corrected || egress_csr_memory_i.corrected;
    irq_event[IRQ_UNCORRECTED] = replay_memory.uncorrected || egress_csr_memory_i.uncorrected;
    irq_event[IRQ_COMMIT] = recovery_csr_status_i.committed && !committed_q;

    irq_clear = (write_ok && (access_reg_q == REG_IRQ_STATUS)) ? write_bits[NumIrqs-1:0] : '0;
    irq_status_next = (irq_status_q & ~irq_clear) | irq_event;
    irq_enable_next = (write_ok && (access_reg_q == REG_IRQ_ENABLE)) ?
        NumIrqs'(merge(32'(irq_enable_q))) : irq_enable_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= IrqEnableReset;
      irq_o        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_o        <= |(irq_status_next & irq_enable_next);
    end
  end

  // READ DATA
  always_comb begin
    read_data = '0;
    case (decode_reg)
      REG_ID: read_data = IdValue;
      REG_PARAM: begin
        read_data[7:0]   = 8'(FifoDepth);
        read_data[15:8]  = 8'(PrefetchDepth);
        read_data[19:16] = 4'(NumReplicas);
        read_data[23:20] = 4'(BufferAddrWidth);
      end
      REG_VERSION: read_data = {16'h0000, VersionMajor, VersionMinor};
      REG_SKEW_LIMIT: read_data = 32'(cfg_shadow_q.skew_limit);
      REG_RESTART_TIMEOUT: read_data = 32'(cfg_shadow_q.restart_timeout);
      REG_ACK_TIMEOUT: read_data = 32'(cfg_shadow_q.ack_timeout);
      REG_RETIRE_THRESHOLD: read_data = 32'(cfg_shadow_q.retire_threshold);
      REG_ROLLBACK_LIMIT: read_data = 32'(cfg_shadow_q.rollback_limit);
      REG_EPOCH_LIMIT: read_data = 32'(cfg_shadow_q.epoch_limit);
      REG_SINGLE_ENABLE: read_data = 32'(cfg_shadow_q.single_enable);
      REG_SKEW_LIMIT_ACTIVE: read_data = 32'(csr_all_cfg_o.skew_limit);
      REG_RESTART_TIMEOUT_ACTIVE: read_data = 32'(csr_all_cfg_o.restart_timeout);
      REG_ACK_TIMEOUT_ACTIVE: read_data = 32'(csr_all_cfg_o.ack_timeout);
      REG_RETIRE_THRESHOLD_ACTIVE: read_data = 32'(csr_all_cfg_o.retire_threshold);
      REG_ROLLBACK_LIMIT_ACTIVE: read_data = 32'(csr_all_cfg_o.rollback_limit);
      REG_EPOCH_LIMIT_ACTIVE: read_data = 32'(csr_all_cfg_o.epoch_limit);
      REG_SINGLE_ENABLE_ACTIVE: read_data = 32'(csr_all_cfg_o.single_enable);
      REG_STATUS: begin
        read_data[2:0]   = recovery_csr_status_i.live;
        read_data[6:4]   = vote_all_sync_i;
        read_data[10:8]  = recovery_csr_status_i.pending;
        read_data[14:12] = recovery_csr_status_i.state;
        read_data[17:16] = recovery_csr_status_i.stop;
        read_data[20]    = recovery_csr_status_i.committed;
        read_data[21]    = epoch_csr_status_i.replaying;
        read_data[22]    = epoch_csr_status_i.halted;
      end
      REG_EPOCH: begin
        read_data[15:0]  = recovery_csr_status_i.epoch;
        read_data[25:16] = epoch_csr_status_i.release_count;
      end
      REG_SCORE: begin
        for (int replica = 0; replica < NumReplicas; replica++) begin
          read_data[8*replica+:8] = 8'(recovery_csr_status_i.score[replica]);
        end
      end
      REG_DISSENT_RECORD: read_data = dissent_record_q;
      REG_SPLIT_RECORD: read_data = split_record_q;
      REG_MISMATCH_RECORD: read_data = mismatch_record_q;
      REG_CORRECTED_RECORD: read_data = corrected_record_q;
      REG_UNCORRECTED_RECORD: read_data = uncorrected_record_q;
      REG_DISSENT_COUNT0: read_data = 32'(count_q[COUNT_DISSENT0]);
      REG_DISSENT_COUNT1: read_data = 32'(count_q[COUNT_DISSENT1]);
      REG_DISSENT_COUNT2: read_data = 32'(count_q[COUNT_DISSENT2]);
      REG_ROLLBACK_COUNT: read_data = 32'(count_q[COUNT_ROLLBACK]);
      REG_RESYNC_COUNT: read_data = 32'(count_q[COUNT_RESYNC]);
      REG_RETIRE_COUNT: read_data = 32'(count_q[COUNT_RETIRE]);
      REG_CORRECTED_COUNT: read_data = 32'(count_q[COUNT_CORRECTED]);
      REG_UNCORRECTED_COUNT: read_data = 32'(count_q[COUNT_UNCORRECTED]);
      REG_IRQ_STATUS: read_data = 32'(irq_status_q);
      REG_IRQ_ENABLE: read_data = 32'(irq_enable_q);
      default: read_data = '0;
    endcase
  end

endmodule
