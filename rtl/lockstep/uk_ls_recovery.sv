// Lockstep recovery: live set, commit, rollback, resync, retire, readmit, stop and handshakes.
module uk_ls_recovery
  import uk_ls_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONFIGURATION AND COMMANDS
    // The vote's limits, the offsets and the memory results are read by other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input uk_ls_cfg_t     csr_all_cfg_i,
    input uk_ls_command_t csr_recovery_command_i,

    // VOTE AND EPOCH
    input  uk_ls_vote_event_t    vote_all_event_i,
    input  logic [NumReplicas-1:0] vote_all_sync_i,
    input  uk_ls_epoch_event_t   epoch_all_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output uk_ls_ingress_mode_e  [NumReplicas-1:0] recovery_ingress_mode_o,
    output uk_ls_vote_control_t  recovery_vote_control_o,
    output uk_ls_epoch_command_t recovery_epoch_command_o,

    // STATUS
    output uk_ls_recovery_status_t recovery_csr_status_o,
    output uk_ls_recovery_event_t  recovery_csr_event_o,

    // REPLICA CONTROL
    output logic [NumReplicas-1:0]                   ls_replica_request_o,
    output logic [NumReplicas-1:0]                   ls_replica_command_o,
    output logic [NumReplicas-1:0][  EpochWidth-1:0] ls_replica_epoch_o,
    output logic [NumReplicas-1:0][ReplicaWidth-1:0] ls_replica_source_o,
    input  logic [NumReplicas-1:0]                   replica_ls_acknowledge_i
);

  // A replica may raise acknowledge from a request it saw high in the cycle before, so a
  // dropped request can still be answered after it fell. Such a handshake waits this many
  // cycles with acknowledge low before it is idle.
  localparam int unsigned GuardCycles = 2;
  localparam int unsigned GuardWidth = $clog2(GuardCycles + 1);
  localparam int unsigned SetCountWidth = $clog2(NumReplicas + 1);

  // STATE
  uk_ls_state_e state_q;
  uk_ls_state_e state_d;
  uk_ls_stop_e stop_q;
  uk_ls_stop_e stop_d;
  logic committed_q;
  logic committed_d;
  logic [EpochWidth-1:0] epoch_q;
  logic [EpochWidth-1:0] epoch_d;
  logic [RollbackWidth-1:0] rollbacks_q;
  logic [RollbackWidth-1:0] rollbacks_d;
  logic [NumReplicas-1:0] live_q;
  logic [NumReplicas-1:0] live_d;
  logic [NumReplicas-1:0] pending_q;  // readmitted
  logic [NumReplicas-1:0] pending_d;
  logic [NumReplicas-1:0] left_q;  // out of sync
  logic [NumReplicas-1:0] left_d;
  logic [NumReplicas-1:0] targets_q;  // from the marker's vote
  logic [NumReplicas-1:0] targets_d;
  logic [NumReplicas-1:0] done_q;  // completed this sequence
  logic [NumReplicas-1:0] done_d;
  logic [NumReplicas-1:0][ScoreWidth-1:0] score_q;
  logic [NumReplicas-1:0][ScoreWidth-1:0] score_d;
  logic restart_held_q;  // written while a handshake still ends
  logic restart_held_d;
  logic realign;

  // HANDSHAKES
  uk_ls_handshake_e [NumReplicas-1:0] handshake_q;
  uk_ls_handshake_e [NumReplicas-1:0] handshake_d;
  uk_ls_command_e [NumReplicas-1:0] command_q;
  uk_ls_command_e [NumReplicas-1:0] command_d;
  logic [NumReplicas-1:0][ReplicaWidth-1:0] source_q;
  logic [NumReplicas-1:0][ReplicaWidth-1:0] source_d;
  logic [NumReplicas-1:0] retried_q;
  logic [NumReplicas-1:0] retried_d;
  logic [NumReplicas-1:0] again_q;  // re-request after the wait
  logic [NumReplicas-1:0] again_d;
  logic [NumReplicas-1:0][TimeoutWidth-1:0] timer_q;
  logic [NumReplicas-1:0][TimeoutWidth-1:0] timer_d;
  logic [NumReplicas-1:0][GuardWidth-1:0] guard_q;
  logic [NumReplicas-1:0][GuardWidth-1:0] guard_d;

  // OUTPUT FLOPS
  uk_ls_ingress_mode_e [NumReplicas-1:0] mode_q;
  uk_ls_ingress_mode_e [NumReplicas-1:0] mode_d;
  uk_ls_vote_control_t control_q;
  uk_ls_vote_control_t control_d;
  uk_ls_epoch_command_t epoch_command_q;
  uk_ls_epoch_command_t epoch_command_d;
  uk_ls_recovery_event_t event_q;
  uk_ls_recovery_event_t event_d;

  // HELPERS
  function automatic logic [SetCountWidth-1:0] count_ones(input logic [NumReplicas-1:0] set);
    logic [SetCountWidth-1:0] count;
    count = '0;
    for (int unsigned r = 0; r < NumReplicas; r++) count += SetCountWidth'(set[r]);
    return count;
  endfunction

  function automatic logic [ReplicaWidth-1:0] lowest(input logic [NumReplicas-1:0] set);
    logic [ReplicaWidth-1:0] found;
    found = '0;
    for (int r = NumReplicas - 1; r >= 0; r--) begin
      if (set[r]) found = ReplicaWidth'(r);
    end
    return found;
  endfunction

  function automatic logic too_few(input logic [NumReplicas-1:0] live, input logic single);
    return count_ones(live) < SetCountWidth'(2) &&
        !(single && count_ones(live) == SetCountWidth'(1));
  endfunction

  function automatic logic [NumReplicas-1:0] one_hot(input logic [ReplicaWidth-1:0] index);
    logic [NumReplicas-1:0] set;
    set = '0;
    for (int unsigned r = 0; r < NumReplicas; r++) set[r] = index == ReplicaWidth'(r);
    return set;
  endfunction

  logic [TimeoutWidth-1:0] ack_limit;
  logic                    handshakes_idle;
  logic                    single_allowed;
  logic                    restart_asked;
  logic                    restart_taken;

  assign ack_limit = (csr_all_cfg_i.ack_timeout == '0) ? TimeoutWidth'(1'b1) :
      csr_all_cfg_i.ack_timeout;
  assign single_allowed = csr_all_cfg_i.single_enable;

  always_comb begin
    handshakes_idle = 1'b1;
    for (int unsigned r = 0; r < NumReplicas; r++) begin
      if (handshake_q[r] != HANDSHAKE_IDLE) handshakes_idle = 1'b0;
    end
  end

  // A late acknowledge can still be in its release after a stop. A restart written then is
  // held until every handshake has ended, because the write was accepted without error.
  assign restart_asked = (csr_recovery_command_i.restart || restart_held_q) &&
      state_q == STATE_STOP;
  assign restart_taken = restart_asked && handshakes_idle;
  assign restart_held_d = restart_asked && !handshakes_idle;

  // NEXT STATE
  always_comb begin
    logic        [NumReplicas-1:0] request_start;
    logic        [NumReplicas-1:0] request_resync;
    logic        [NumReplicas-1:0] retire;
    logic        [NumReplicas-1:0] completed;
    logic        [NumReplicas-1:0] in_sync;
    logic                          do_rollback;
    logic                          do_realign;
    logic                          do_stop;
    logic                          do_resume;
    logic                          do_resync;
    logic                          restop;
    uk_ls_stop_e                   stop_reason;
    logic        [NumReplicas-1:0] others;

    state_d = state_q;
    stop_d = stop_q;
    committed_d = committed_q;
    epoch_d = epoch_q;
    rollbacks_d = rollbacks_q;
    live_d = live_q;
    pending_d = pending_q;
    left_d = left_q;
    targets_d = targets_q;
    done_d = done_q;
    score_d = score_q;
    realign = 1'b0;
    handshake_d = handshake_q;
    command_d = command_q;
    source_d = source_q;
    retried_d = retried_q;
    again_d = again_q;
    timer_d = timer_q;
    guard_d = guard_q;
    epoch_command_d = '0;
    event_d = '0;

    request_start = '0;
    request_resync = '0;
    retire = '0;
    completed = '0;
    do_rollback = 1'b0;
    do_realign = 1'b0;
    do_stop = 1'b0;
    do_resume = 1'b0;
    do_resync = 1'b0;
    restop = 1'b0;
    stop_reason = STOP_NONE;
    in_sync = '0;
    others = '0;

    // Readmit
    for (int unsigned r = 0; r < NumReplicas; r++) begin
      if (csr_recovery_command_i.readmit[r] && !live_q[r] && !pending_q[r]) begin
        pending_d[r] = 1'b1;
        score_d[r]   = '0;
      end
    end

    // Vote events
    if (vote_all_event_i.valid) begin
      for (int unsigned r = 0; r < NumReplicas; r++) begin
        if (vote_all_event_i.leave[r] && live_q[r]) begin
          left_d[r] = 1'b1;
          if (score_q[r] != '1) score_d[r] = score_q[r] + ScoreWidth'(1'b1);
          if (csr_all_cfg_i.retire_threshold != '0 &&
              score_q[r] + ScoreWidth'(1'b1) >= csr_all_cfg_i.retire_threshold) begin
            retire[r] = 1'b1;
          end
        end
      end
      if (vote_all_event_i.marker && vote_all_event_i.outcome != OUTCOME_SPLIT) begin
        targets_d = vote_all_event_i.targets;
      end
    end

    // Commit
    if (epoch_all_event_i.commit && state_q != STATE_STOP) begin
      committed_d = 1'b1;
      epoch_d = epoch_all_event_i.number;
      rollbacks_d = '0;
      for (int unsigned r = 0; r < NumReplicas; r++) begin
        if (live_q[r] && vote_all_sync_i[r] && score_q[r] != '0 && !retire[r]) begin
          score_d[r] = score_q[r] - ScoreWidth'(1'b1);
        end
      end
      // Only the members that the vote saw out of sync at the marker are resynced, because
      // the vote waits for exactly these. A readmit that arrived later waits for the next
      // commit, and a target retired since then leaves a resync with nobody to request.
      request_resync = targets_q & (live_q | pending_q) & ~retire;
      do_resync = targets_q != '0;
      if (state_q == STATE_ALIGN) state_d = STATE_RUN;
    end

    // Split
    // A commit reported with the split belongs to an earlier marker, so the split rolls
    // back to that commit and is the first rollback counted from it.
    if (vote_all_event_i.valid && vote_all_event_i.outcome == OUTCOME_SPLIT &&
        state_q != STATE_STOP) begin
      if (rollbacks_d >= csr_all_cfg_i.rollback_limit) begin
        do_stop = 1'b1;
        stop_reason = STOP_ROLLBACKS;
      end else if (!committed_d) begin
        do_realign  = 1'b1;
        rollbacks_d = rollbacks_d + RollbackWidth'(1'b1);
      end else begin
        do_rollback = 1'b1;
        rollbacks_d = rollbacks_d + RollbackWidth'(1'b1);
      end
    end

    if (epoch_all_event_i.mismatch && state_q != STATE_STOP) begin
      do_stop = 1'b1;
      stop_reason = STOP_MISMATCH;
    end

    // Restart
    // With no live replica there is nothing to roll back and no source for a resync, so the
    // readmitted replicas align again, and too few of them stop the controller once more.
    if (restart_taken) begin
      rollbacks_d = '0;
      if (committed_q && live_q != '0) begin
        do_rollback = 1'b1;
      end else begin
        do_realign = 1'b1;
        live_d = live_q | pending_d;
        pending_d = '0;
        restop = too_few(live_d, single_allowed);
      end
    end

    // Handshakes
    for (int unsigned r = 0; r < NumReplicas; r++) begin
      others = live_q & ~left_q & ~one_hot(ReplicaWidth'(r)) & ~one_hot(source_q[r]);
      unique case (handshake_q[r])
        HANDSHAKE_REQUEST: begin
          // The acknowledge wins over a timeout or a stop in the same cycle
          if (replica_ls_acknowledge_i[r]) begin
            handshake_d[r] = HANDSHAKE_RELEASE;
            timer_d[r] = '0;
          end else if (timer_q[r] + TimeoutWidth'(1'b1) >= ack_limit) begin
            handshake_d[r] = HANDSHAKE_WAIT;
            guard_d[r] = '0;
            event_d.timeout[r] = 1'b1;
            if (command_q[r] == COMMAND_RESYNC && !retried_q[r] && others != '0) begin
              source_d[r]  = lowest(others);
              retried_d[r] = 1'b1;
              again_d[r]   = 1'b1;
              timer_d[r]   = '0;
            end else begin
              retire[r] = 1'b1;
            end
          end else begin
            timer_d[r] = timer_q[r] + TimeoutWidth'(1'b1);
          end
        end
        HANDSHAKE_RELEASE: begin
          if (!replica_ls_acknowledge_i[r]) begin
            handshake_d[r] = HANDSHAKE_IDLE;
            completed[r]   = 1'b1;
          end else if (timer_q[r] + TimeoutWidth'(1'b1) >= ack_limit) begin
            handshake_d[r] = HANDSHAKE_WAIT;
            guard_d[r] = '0;
            event_d.timeout[r] = 1'b1;
            retire[r] = 1'b1;
          end else begin
            timer_d[r] = timer_q[r] + TimeoutWidth'(1'b1);
          end
        end
        HANDSHAKE_WAIT: begin
          if (again_q[r]) timer_d[r] = timer_q[r] + TimeoutWidth'(1'b1);
          if (replica_ls_acknowledge_i[r]) begin
            guard_d[r] = '0;
            if (again_q[r] && timer_q[r] + TimeoutWidth'(1'b1) >= ack_limit) begin
              again_d[r] = 1'b0;
              event_d.timeout[r] = 1'b1;
              retire[r] = 1'b1;
            end
          end else if (guard_q[r] < GuardWidth'(GuardCycles)) begin
            guard_d[r] = guard_q[r] + GuardWidth'(1'b1);
          end else if (again_q[r] && state_q != STATE_STOP && (live_q[r] || pending_q[r])) begin
            handshake_d[r] = HANDSHAKE_REQUEST;
            again_d[r] = 1'b0;
            timer_d[r] = '0;
            event_d.resync[r] = command_q[r] == COMMAND_RESYNC;
          end else begin
            handshake_d[r] = HANDSHAKE_IDLE;
            again_d[r] = 1'b0;
          end
        end
        default: ;
      endcase
    end

    // Retire
    for (int unsigned r = 0; r < NumReplicas; r++) begin
      if (retire[r] && (live_q[r] || pending_q[r])) begin
        live_d[r] = 1'b0;
        pending_d[r] = 1'b0;
        left_d[r] = 1'b0;
        event_d.retire[r] = 1'b1;
        request_resync[r] = 1'b0;
      end
    end
    if (retire != '0 && state_q != STATE_STOP && !do_stop && too_few(live_d, single_allowed)) begin
      do_stop = 1'b1;
      stop_reason = STOP_TOO_FEW;
    end

    // Completion of a sequence
    done_d = done_q | completed;
    for (int unsigned r = 0; r < NumReplicas; r++) begin
      if (completed[r]) begin
        left_d[r] = 1'b0;
        if (command_q[r] == COMMAND_RESYNC && !retire[r]) begin
          live_d[r] = 1'b1;
          pending_d[r] = 1'b0;
        end
      end
    end

    if ((state_q == STATE_ROLLBACK || state_q == STATE_RESYNC) && !do_stop) begin
      logic all_idle;
      all_idle = 1'b1;
      // A retired replica can hold acknowledge high for good, so its handshake is left
      // out and does not hold back the others.
      for (int unsigned r = 0; r < NumReplicas; r++) begin
        if (handshake_d[r] != HANDSHAKE_IDLE && (live_d[r] || pending_d[r])) all_idle = 1'b0;
      end
      if (all_idle) begin
        if (state_q == STATE_ROLLBACK && pending_d != '0 && live_d != '0) begin
          // Readmitted replicas follow the rollback, from a restored source
          request_resync = pending_d;
          do_resync = 1'b1;
        end else begin
          do_resume = 1'b1;
          state_d   = STATE_RUN;
          if (too_few(live_d, single_allowed)) begin
            do_stop = 1'b1;
            stop_reason = STOP_TOO_FEW;
          end
        end
      end
    end

    // Start of a rollback
    if (do_rollback && !do_stop) begin
      state_d = STATE_ROLLBACK;
      epoch_command_d.rollback = 1'b1;
      event_d.rollback = 1'b1;
      done_d = '0;
      for (int unsigned r = 0; r < NumReplicas; r++) begin
        if (live_d[r]) request_start[r] = 1'b1;
      end
    end

    // Alignment again
    if (do_realign && !do_stop) begin
      state_d = STATE_ALIGN;
      committed_d = 1'b0;
      epoch_command_d.realign = 1'b1;
      event_d.realign = 1'b1;
      realign = 1'b1;
      left_d = '0;
      do_resume = 1'b1;
    end
    if (restop) begin
      do_stop = 1'b1;
      stop_reason = STOP_TOO_FEW;
    end

    // Start of resyncs
    if (do_resync && !do_stop && !do_rollback) begin
      in_sync = live_d & ~left_d & ~request_resync;
      if (state_q != STATE_ROLLBACK) done_d = '0;
      state_d   = STATE_RESYNC;
      do_resume = 1'b0;
      for (int unsigned r = 0; r < NumReplicas; r++) begin
        if (request_resync[r] && handshake_d[r] == HANDSHAKE_IDLE && in_sync != '0) begin
          handshake_d[r] = HANDSHAKE_REQUEST;
          if (replica_ls_acknowledge_i[r]) begin
            handshake_d[r] = HANDSHAKE_WAIT;
            again_d[r] = 1'b1;
            guard_d[r] = '0;
            timer_d[r] = '0;
          end
          command_d[r] = COMMAND_RESYNC;
          source_d[r] = lowest(in_sync);
          retried_d[r] = 1'b0;
          timer_d[r] = '0;
          event_d.resync[r] = 1'b1;
        end
      end
    end

    for (int unsigned r = 0; r < NumReplicas; r++) begin
      if (request_start[r] && handshake_d[r] == HANDSHAKE_IDLE) begin
        // An acknowledge still high from before is awaited low first
        handshake_d[r] = HANDSHAKE_REQUEST;
        if (replica_ls_acknowledge_i[r]) begin
          handshake_d[r] = HANDSHAKE_WAIT;
          again_d[r] = 1'b1;
          guard_d[r] = '0;
        end
        command_d[r] = COMMAND_ROLLBACK;
        source_d[r] = ReplicaWidth'(r);
        retried_d[r] = 1'b0;
        timer_d[r] = '0;
        left_d[r] = 1'b0;
      end
    end

    // Stop
    if (do_stop && (state_q != STATE_STOP || restop)) begin
      state_d = STATE_STOP;
      stop_d = stop_reason;
      event_d.stop = 1'b1;
      // A restart that stops again still gives the vote the in-sync set of its alignment
      do_resume = restop;
      for (int unsigned r = 0; r < NumReplicas; r++) begin
        if (handshake_d[r] == HANDSHAKE_REQUEST) begin
          handshake_d[r] = HANDSHAKE_WAIT;
          guard_d[r] = '0;
          again_d[r] = 1'b0;
        end
      end
    end

    // Vote control
    control_d = '0;
    control_d.enable = (state_d == STATE_RUN || state_d == STATE_ALIGN) && !realign;
    control_d.member = live_d | pending_d;
    control_d.single = single_allowed && count_ones(live_d) == SetCountWidth'(1);
    control_d.resume = do_resume;
    control_d.sync = live_d & ~left_d;
    control_d.restart = do_realign ? live_d : done_d & live_d;

    // Ingress modes
    for (int unsigned r = 0; r < NumReplicas; r++) begin
      if (state_d == STATE_STOP) begin
        mode_d[r] = INGRESS_HOLD;
      end else if (handshake_d[r] == HANDSHAKE_REQUEST || handshake_d[r] == HANDSHAKE_WAIT) begin
        mode_d[r] = INGRESS_DISCARD;
      end else if (handshake_d[r] == HANDSHAKE_RELEASE) begin
        mode_d[r] = INGRESS_HOLD;
      end else if (!live_d[r] || left_d[r] || realign) begin
        mode_d[r] = INGRESS_DISCARD;
      end else if (state_d == STATE_ALIGN) begin
        mode_d[r] = INGRESS_ALIGN;
      end else begin
        mode_d[r] = INGRESS_RUN;
      end
    end
  end

  // FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_ALIGN;
      stop_q <= STOP_NONE;
      committed_q <= 1'b0;
      epoch_q <= '0;
      rollbacks_q <= '0;
      live_q <= '1;
      pending_q <= '0;
      left_q <= '0;
      targets_q <= '0;
      done_q <= '0;
      score_q <= '0;
      restart_held_q <= 1'b0;
      handshake_q <= '{default: HANDSHAKE_IDLE};
      command_q <= '{default: COMMAND_ROLLBACK};
      source_q <= '0;
      retried_q <= '0;
      again_q <= '0;
      timer_q <= '0;
      guard_q <= '0;
      mode_q <= '{default: INGRESS_DISCARD};
      control_q <= '0;
      epoch_command_q <= '0;
      event_q <= '0;
    end else begin
      state_q <= state_d;
      stop_q <= stop_d;
      committed_q <= committed_d;
      epoch_q <= epoch_d;
      rollbacks_q <= rollbacks_d;
      live_q <= live_d;
      pending_q <= pending_d;
      left_q <= left_d;
      targets_q <= targets_d;
      done_q <= done_d;
      score_q <= score_d;
      restart_held_q <= restart_held_d;
      handshake_q <= handshake_d;
      command_q <= command_d;
      source_q <= source_d;
      retried_q <= retried_d;
      again_q <= again_d;
      timer_q <= timer_d;
      guard_q <= guard_d;
      mode_q <= mode_d;
      control_q <= control_d;
      epoch_command_q <= epoch_command_d;
      event_q <= event_d;
    end
  end

  // OUTPUTS
  assign recovery_ingress_mode_o = mode_q;
  assign recovery_vote_control_o = control_q;
  assign recovery_epoch_command_o = epoch_command_q;
  assign recovery_csr_event_o = event_q;

  assign recovery_csr_status_o = '{
          state: state_q,
          stop: stop_q,
          committed: committed_q,
          live: live_q,
          pending: pending_q,
          epoch: epoch_q,
          score: score_q
      };

  for (genvar r = 0; r < NumReplicas; r++) begin : g_replica
    assign ls_replica_request_o[r] = handshake_q[r] == HANDSHAKE_REQUEST;
    assign ls_replica_command_o[r] = command_q[r] == COMMAND_RESYNC;
    assign ls_replica_epoch_o[r]   = epoch_q;
    assign ls_replica_source_o[r]  = source_q[r];
  end

endmodule
