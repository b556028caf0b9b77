// Widths, beat, command, configuration and unit interface types of the lockstep controller.
package uk_ls_pkg;

  // Each unit uses only some of the package items.
  /* verilator lint_off UNUSEDPARAM */

  // SIZES
  localparam int unsigned NumReplicas = 3;
  localparam int unsigned ReplicaWidth = 2;  // replica number 0..2
  localparam int unsigned DataWidth = 32;
  localparam int unsigned DestWidth = 6;
  localparam int unsigned UserWidth = 7;  // port width, bit 6 the marker
  localparam int unsigned MarkerBit = 6;
  localparam int unsigned PassUserWidth = 6;  // tuser[5:0], passed through
  localparam int unsigned BeatWidth = 46;  // data, last, dest, tuser[5:0], marker
  localparam int unsigned StoredWidth = 45;  // a beat without its marker bit
  localparam int unsigned CheckWidth = 7;  // SECDED over the stored beat
  localparam int unsigned CodeWidth = StoredWidth + CheckWidth;
  localparam int unsigned EpochWidth = 16;  // checkpoint number, marker tdata[15:0]
  localparam int unsigned BufferDepth = 1024;
  localparam int unsigned BufferAddrWidth = 10;
  localparam int unsigned BufferPtrWidth = BufferAddrWidth + 1;  // with the wrap bit
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned MaxEpochBeats = BufferDepth - PrefetchDepth;  // 1,020
  localparam int unsigned OffsetWidth = 10;  // 0..MaxEpochBeats
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoCountWidth = 6;  // 0..FifoDepth
  localparam int unsigned MaxPacketBeats = 256;
  localparam int unsigned PacketCountWidth = 9;  // 0..MaxPacketBeats
  localparam int unsigned SkewWidth = 16;
  localparam int unsigned TimeoutWidth = 20;  // restart and acknowledge timeouts
  localparam int unsigned ScoreWidth = 8;  // dissent score and retire threshold
  localparam int unsigned RollbackWidth = 8;  // consecutive rollbacks and their limit
  localparam int unsigned CountWidth = 16;  // saturating event counters
  localparam int unsigned ApbAddrWidth = 12;

  // RAM WORD
  // The 45 stored bits and 7 check bits fill bits 51:0 of the three macros (32 + 16 + 16
  // bits). Two more copies of last sit in the third macro outside the code, so the end of
  // a packet is still known after a double error.
  localparam int unsigned RamWidth = 64;
  localparam int unsigned RamLastCopyLow = 56;
  localparam int unsigned RamLastCopyHigh = 60;

  // BEAT
  typedef struct packed {
    logic                     marker;  // tuser[6]
    logic [PassUserWidth-1:0] user;    // tuser[5:0]
    logic [DestWidth-1:0]     dest;
    logic                     last;
    logic [DataWidth-1:0]     data;
  } uk_ls_beat_t;

  typedef struct packed {
    logic [PassUserWidth-1:0] user;
    logic [DestWidth-1:0]     dest;
    logic                     last;
    logic [DataWidth-1:0]     data;
  } uk_ls_stored_beat_t;

  // FIFO head of one ingress, from flops
  typedef struct packed {
    logic        valid;
    logic        framing;  // framing error at this beat, never equal to any head
    uk_ls_beat_t beat;
  } uk_ls_head_t;

  // ENUMS
  typedef enum logic [2:0] {
    OUTCOME_NONE           = 3'd0,
    OUTCOME_AGREED         = 3'd1,  // every in-sync head equal
    OUTCOME_AGREED_DISSENT = 3'd2,  // a pair agreed, the others left sync
    OUTCOME_SPLIT          = 3'd3,  // no agreement, or an epoch overflow
    OUTCOME_DISCARD        = 3'd4,  // a lone head of three in sync, dropped
    OUTCOME_SINGLE         = 3'd5   // forwarded alone in single-replica operation
  } uk_ls_outcome_e;

  typedef enum logic [1:0] {
    SPLIT_DIFFER   = 2'd0,  // the present heads disagree
    SPLIT_TIMEOUT  = 2'd1,  // too few heads before the skew or restart limit
    SPLIT_OVERFLOW = 2'd2   // beat past the epoch limit
  } uk_ls_split_e;

  typedef enum logic [1:0] {
    LEAVE_DIFFER  = 2'd0,  // head differed from the agreed pair
    LEAVE_TIMEOUT = 2'd1,  // no head within the skew or restart limit
    LEAVE_FRAMING = 2'd2,  // framing error at the ingress
    LEAVE_LONE    = 2'd3   // lone head whose two peers timed out
  } uk_ls_leave_e;

  typedef enum logic {
    COMMAND_ROLLBACK = 1'b0,
    COMMAND_RESYNC   = 1'b1
  } uk_ls_command_e;

  typedef enum logic [2:0] {
    STATE_ALIGN    = 3'd0,  // no commit yet, waiting for agreeing first markers
    STATE_RUN      = 3'd1,
    STATE_ROLLBACK = 3'd2,  // rollback handshakes, with the resyncs of a restart
    STATE_RESYNC   = 3'd3,  // resync handshakes after a commit
    STATE_STOP     = 3'd4
  } uk_ls_state_e;

  typedef enum logic [1:0] {
    STOP_NONE      = 2'd0,
    STOP_MISMATCH  = 2'd1,  // replay mismatch
    STOP_ROLLBACKS = 2'd2,  // rollback limit reached
    STOP_TOO_FEW   = 2'd3   // fewer than two live, single-replica operation off
  } uk_ls_stop_e;

  typedef enum logic [1:0] {
    INGRESS_RUN     = 2'd0,  // beats into the FIFO, framing checked
    INGRESS_ALIGN   = 2'd1,  // drop beats up to the first marker, which is kept
    INGRESS_DISCARD = 2'd2,  // FIFO flushed, tready high, every beat dropped
    INGRESS_HOLD    = 2'd3   // tready low, FIFO kept
  } uk_ls_ingress_mode_e;

  typedef enum logic [1:0] {
    HANDSHAKE_IDLE    = 2'd0,
    HANDSHAKE_REQUEST = 2'd1,  // request high, waiting for acknowledge high
    HANDSHAKE_RELEASE = 2'd2,  // request low, waiting for acknowledge low
    HANDSHAKE_WAIT    = 2'd3   // acknowledge still high from before, request held low
  } uk_ls_handshake_e;

  // CONFIGURATION
  typedef struct packed {
    logic [SkewWidth-1:0]     skew_limit;
    logic [TimeoutWidth-1:0]  restart_timeout;
    logic [TimeoutWidth-1:0]  ack_timeout;
    logic [ScoreWidth-1:0]    retire_threshold;  // 0 never retires on the score
    logic [RollbackWidth-1:0] rollback_limit;
    logic [OffsetWidth-1:0]   epoch_limit;       // beats, 1..MaxEpochBeats
    logic                     single_enable;
  } uk_ls_cfg_t;

  localparam uk_ls_cfg_t CfgReset = '{
      skew_limit: SkewWidth'(1024),
      restart_timeout: TimeoutWidth'(65536),
      ack_timeout: TimeoutWidth'(65536),
      retire_threshold: ScoreWidth'(4),
      rollback_limit: RollbackWidth'(4),
      epoch_limit: OffsetWidth'(MaxEpochBeats),
      single_enable: 1'b0
  };

  // VOTE TO EPOCH
  // An agreed beat to write or replay, or an agreed marker that commits.
  typedef struct packed {
    logic               valid;
    logic               marker;
    uk_ls_stored_beat_t beat;
  } uk_ls_vote_beat_t;

  // VOTE EVENT, ONE PER CLASSIFIED SET OF HEADS
  typedef struct packed {
    logic                           valid;
    uk_ls_outcome_e                 outcome;
    uk_ls_split_e                   split;    // with OUTCOME_SPLIT
    logic                           marker;   // the voted heads were markers
    logic [NumReplicas-1:0]         targets;  // members out of sync after a commit, to resync
    logic [NumReplicas-1:0]         present;  // in-sync heads that were voted
    logic [NumReplicas-1:0]         leave;    // replicas that left sync
    uk_ls_leave_e [NumReplicas-1:0] reason;   // per replica in leave
    logic [OffsetWidth-1:0]         offset;   // beat offset in the epoch
    logic [EpochWidth-1:0]          number;   // checkpoint of an agreed marker
  } uk_ls_vote_event_t;

  // RECOVERY TO VOTE
  typedef struct packed {
    logic                   enable;   // the vote may classify heads and run its timers
    logic                   single;   // one member, single-replica operation allowed
    logic [NumReplicas-1:0] member;   // live and readmitted replicas
    logic                   resume;   // pulse: leave the wait, load sync
    logic [NumReplicas-1:0] sync;     // in-sync set taken with resume
    logic [NumReplicas-1:0] restart;  // taken with resume: first beat under restart timeout
  } uk_ls_vote_control_t;

  // RECOVERY TO EPOCH
  typedef struct packed {
    logic rollback;  // pulse: write pointer to commit pointer, keep release count, clear halt
    logic realign;   // pulse: as rollback, with the release count cleared
  } uk_ls_epoch_command_t;

  // MEMORY ERRORS AND EPOCH EVENTS
  typedef struct packed {
    logic                       corrected;
    logic                       uncorrected;
    logic [BufferAddrWidth-1:0] slot;
  } uk_ls_memory_event_t;

  // A commit and a mismatch are never reported in one cycle: a mismatch found in the cycle
  // of a commit suppresses the commit.
  typedef struct packed {
    logic                   commit;    // the commit pointer moved
    logic [EpochWidth-1:0]  number;    // checkpoint number of the commit
    logic                   mismatch;  // replay mismatch, the epoch unit halted
    logic [OffsetWidth-1:0] offset;    // of the mismatching beat
    uk_ls_memory_event_t    memory;    // found by the replay read
  } uk_ls_epoch_event_t;

  typedef struct packed {
    logic                   replaying;      // beats compared, not released
    logic                   halted;         // after a mismatch, until rollback
    logic [OffsetWidth-1:0] release_count;  // beats of the epoch released
  } uk_ls_epoch_status_t;

  // RAM PORTS
  typedef struct packed {
    logic                       enable;
    logic                       write;
    logic [BufferAddrWidth-1:0] addr;
    logic [RamWidth-1:0]        data;
  } uk_ls_ram_request_t;

  typedef struct packed {
    logic                       enable;
    logic [BufferAddrWidth-1:0] addr;
  } uk_ls_ram_read_t;

  // CSR TO RECOVERY
  typedef struct packed {
    logic [NumReplicas-1:0] readmit;  // pulse per replica
    logic                   restart;  // pulse, taken only while stopped
  } uk_ls_command_t;

  // RECOVERY TO CSR
  typedef struct packed {
    uk_ls_state_e                           state;
    uk_ls_stop_e                            stop;
    logic                                   committed;  // a commit since alignment
    logic [NumReplicas-1:0]                 live;
    logic [NumReplicas-1:0]                 pending;    // readmitted, not yet resynced
    logic [EpochWidth-1:0]                  epoch;      // last committed checkpoint
    logic [NumReplicas-1:0][ScoreWidth-1:0] score;
  } uk_ls_recovery_status_t;

  typedef struct packed {
    logic                   rollback;  // rollback started
    logic                   realign;   // alignment started again
    logic [NumReplicas-1:0] resync;    // resync request raised, retries included
    logic [NumReplicas-1:0] retire;
    logic [NumReplicas-1:0] timeout;   // acknowledge timeout
    logic                   stop;      // stopped state entered
  } uk_ls_recovery_event_t;

  // EVENT RECORD, AS READ FROM A RECORD REGISTER
  typedef struct packed {
    logic                    valid;
    logic [2:0]              code;
    logic [ReplicaWidth-1:0] replica;
    logic [OffsetWidth-1:0]  offset;   // or the slot of a memory error
    logic [EpochWidth-1:0]   epoch;
  } uk_ls_record_t;

  // REGISTER MAP
  localparam logic [DataWidth-1:0] IdValue = 32'h554B_4C31;  // "UKL1"
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrParam = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrVersion = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrSkewLimit = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrRestartTimeout = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrAckTimeout = 12'h018;
  localparam logic [ApbAddrWidth-1:0] AddrRetireThreshold = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] AddrRollbackLimit = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrEpochLimit = 12'h024;
  localparam logic [ApbAddrWidth-1:0] AddrSingleEnable = 12'h028;
  localparam logic [ApbAddrWidth-1:0] AddrCfgCommit = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] AddrSkewLimitActive = 12'h030;
  localparam logic [ApbAddrWidth-1:0] AddrRestartTimeoutActive = 12'h034;
  localparam logic [ApbAddrWidth-1:0] AddrAckTimeoutActive = 12'h038;
  localparam logic [ApbAddrWidth-1:0] AddrRetireThresholdActive = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] AddrRollbackLimitActive = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrEpochLimitActive = 12'h044;
  localparam logic [ApbAddrWidth-1:0] AddrSingleEnableActive = 12'h048;
  localparam logic [ApbAddrWidth-1:0] AddrCommand = 12'h050;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h054;
  localparam logic [ApbAddrWidth-1:0] AddrEpoch = 12'h058;
  localparam logic [ApbAddrWidth-1:0] AddrScore = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] AddrDissentRecord = 12'h060;
  localparam logic [ApbAddrWidth-1:0] AddrSplitRecord = 12'h064;
  localparam logic [ApbAddrWidth-1:0] AddrMismatchRecord = 12'h068;
  localparam logic [ApbAddrWidth-1:0] AddrCorrectedRecord = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] AddrUncorrectedRecord = 12'h070;
  localparam logic [ApbAddrWidth-1:0] AddrDissentCount = 12'h080;  // one word per replica
  localparam logic [ApbAddrWidth-1:0] AddrRollbackCount = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] AddrResyncCount = 12'h090;
  localparam logic [ApbAddrWidth-1:0] AddrRetireCount = 12'h094;
  localparam logic [ApbAddrWidth-1:0] AddrCorrectedCount = 12'h098;
  localparam logic [ApbAddrWidth-1:0] AddrUncorrectedCount = 12'h09C;
  localparam logic [ApbAddrWidth-1:0] AddrIrqStatus = 12'h0A0;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 12'h0A4;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_PARAM,
    REG_VERSION,
    REG_SKEW_LIMIT,
    REG_RESTART_TIMEOUT,
    REG_ACK_TIMEOUT,
    REG_RETIRE_THRESHOLD,
    REG_ROLLBACK_LIMIT,
    REG_EPOCH_LIMIT,
    REG_SINGLE_ENABLE,
    REG_CFG_COMMIT,
    REG_SKEW_LIMIT_ACTIVE,
    REG_RESTART_TIMEOUT_ACTIVE,
    REG_ACK_TIMEOUT_ACTIVE,
    REG_RETIRE_THRESHOLD_ACTIVE,
    REG_ROLLBACK_LIMIT_ACTIVE,
    REG_EPOCH_LIMIT_ACTIVE,
    REG_SINGLE_ENABLE_ACTIVE,
    REG_COMMAND,
    REG_STATUS,
    REG_EPOCH,
    REG_SCORE,
    REG_DISSENT_RECORD,
    REG_SPLIT_RECORD,
    REG_MISMATCH_RECORD,
    REG_CORRECTED_RECORD,
    REG_UNCORRECTED_RECORD,
    REG_DISSENT_COUNT0,
    REG_DISSENT_COUNT1,
    REG_DISSENT_COUNT2,
    REG_ROLLBACK_COUNT,
    REG_RESYNC_COUNT,
    REG_RETIRE_COUNT,
    REG_CORRECTED_COUNT,
    REG_UNCORRECTED_COUNT,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE
  } uk_ls_reg_e;

  // Counters in the order of their registers
  localparam int unsigned NumCounters = 8;
  typedef enum logic [2:0] {
    COUNT_DISSENT0,
    COUNT_DISSENT1,
    COUNT_DISSENT2,
    COUNT_ROLLBACK,
    COUNT_RESYNC,
    COUNT_RETIRE,
    COUNT_CORRECTED,
    COUNT_UNCORRECTED
  } uk_ls_count_e;

  localparam int unsigned NumIrqs = 9;
  typedef enum logic [3:0] {
    IRQ_STOP,
    IRQ_DISSENT,
    IRQ_ROLLBACK,
    IRQ_RESYNC,
    IRQ_RETIRE,
    IRQ_MISMATCH,
    IRQ_CORRECTED,
    IRQ_UNCORRECTED,
    IRQ_COMMIT
  } uk_ls_irq_e;

  localparam logic [NumIrqs-1:0] IrqEnableReset = NumIrqs'(1);  // stop

  // SECDED OVER THE STORED BEAT
  // Extended Hamming code: data bits take the positions 1..51 that are not powers of two
  // in order, check bit k covers the positions with bit k set, check bit 6 is the parity
  // of the whole word.
  localparam int unsigned HammingChecks = CheckWidth - 1;

  function automatic logic [StoredWidth-1:0] check_mask(input int unsigned check_bit);
    logic [StoredWidth-1:0] mask;
    int unsigned data_index;
    mask = '0;
    data_index = 0;
    for (int unsigned position = 1; position <= CodeWidth - 1; position++) begin
      if ((position & (position - 1)) != 0) begin
        mask[data_index] = ((position >> check_bit) & 1) != 0;
        data_index++;
      end
    end
    return mask;
  endfunction

  function automatic logic [HammingChecks-1:0] data_position(input int unsigned index);
    logic [HammingChecks-1:0] found;
    int unsigned data_index;
    data_index = 0;
    found = '0;
    for (int unsigned position = 1; position <= CodeWidth - 1; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data_index == index) found = HammingChecks'(position);
        data_index++;
      end
    end
    return found;
  endfunction

  function automatic logic [CheckWidth-1:0] secded_encode(input uk_ls_stored_beat_t beat);
    logic [CheckWidth-1:0] check;
    for (int unsigned check_bit = 0; check_bit < HammingChecks; check_bit++) begin
      check[check_bit] = ^(StoredWidth'(beat) & check_mask(check_bit));
    end
    check[HammingChecks] = ^{beat, check[HammingChecks-1:0]};
    return check;
  endfunction

  typedef struct packed {
    logic               corrected;
    logic               uncorrected;
    uk_ls_stored_beat_t beat;
  } uk_ls_decoded_t;

  function automatic uk_ls_decoded_t secded_decode(input uk_ls_stored_beat_t beat,
                                                   input logic [CheckWidth-1:0] check);
    uk_ls_decoded_t result;
    logic [HammingChecks-1:0] syndrome;
    logic parity_odd;
    for (int unsigned check_bit = 0; check_bit < HammingChecks; check_bit++) begin
      syndrome[check_bit] = check[check_bit] ^ (^(StoredWidth'(beat) & check_mask(check_bit)));
    end
    parity_odd = ^{beat, check};
    result.beat = beat;
    result.corrected = parity_odd && (32'(syndrome) < CodeWidth);
    result.uncorrected = (!parity_odd && (syndrome != '0)) ||
        (parity_odd && (32'(syndrome) >= CodeWidth));
    for (int unsigned index = 0; index < StoredWidth; index++) begin
      if (parity_odd && (syndrome == data_position(index))) begin
        result.beat[index] = !beat[index];
      end
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
