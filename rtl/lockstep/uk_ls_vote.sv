// Majority vote over the in-sync FIFO heads, with skew and restart timers and the epoch offset.
module uk_ls_vote
  import uk_ls_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The vote reads the skew limit, the restart timeout and the epoch limit.
    /* verilator lint_off UNUSEDSIGNAL */
    input uk_ls_cfg_t csr_all_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // INGRESS
    input  uk_ls_head_t [NumReplicas-1:0] ingress_vote_head_i,
    output logic        [NumReplicas-1:0] vote_ingress_pop_o,
    output logic        [NumReplicas-1:0] vote_ingress_seek_o,

    // EPOCH AND RECOVERY
    input  logic                                   epoch_vote_room_i,
    input  uk_ls_vote_control_t                    recovery_vote_control_i,
    input  uk_ls_epoch_command_t                   recovery_epoch_command_i,
    output uk_ls_vote_beat_t                       vote_epoch_beat_o,
    output uk_ls_vote_event_t                      vote_all_event_o,
    output logic                 [NumReplicas-1:0] vote_all_sync_o
);

  localparam int unsigned TimerWidth = TimeoutWidth;
  localparam int unsigned HalfEpoch = 1 << (EpochWidth - 1);

  // STATE
  logic [NumReplicas-1:0] sync_q;
  logic [NumReplicas-1:0] restart_q;  // next head timed by the restart timeout
  logic [NumReplicas-1:0][TimerWidth-1:0] timer_q;
  logic waiting_q;  // after a split or a commit with targets
  logic synchronized_q;  // a marker agreed since alignment
  logic [OffsetWidth-1:0] offset_q;  // beats of the epoch, as the write count of the buffer

  uk_ls_vote_control_t control;
  uk_ls_head_t [NumReplicas-1:0] head;

  assign control = recovery_vote_control_i;
  assign head    = ingress_vote_head_i;

  // PRESENT HEADS AND TIMERS
  logic [NumReplicas-1:0] in_sync;
  logic [NumReplicas-1:0] present;
  logic                   any_present;
  logic                   voting;
  logic [NumReplicas-1:0] counting;
  logic [NumReplicas-1:0] expired;
  logic                   heads_ready;
  logic                   classify;

  assign voting = control.enable && !waiting_q && !control.resume;

  always_comb begin
    for (int replica = 0; replica < NumReplicas; replica++) begin
      in_sync[replica] = sync_q[replica] && control.member[replica];
      present[replica] = in_sync[replica] && head[replica].valid;
    end
  end

  assign any_present = |present;

  always_comb begin
    for (int replica = 0; replica < NumReplicas; replica++) begin
      logic [TimerWidth-1:0] limit;
      logic [  TimerWidth:0] count;
      limit = restart_q[replica] ? csr_all_cfg_i.restart_timeout :
          TimerWidth'(csr_all_cfg_i.skew_limit);
      if (limit == '0) begin
        limit = TimerWidth'(1);
      end
      count = {1'b0, timer_q[replica]} + 1'b1;
      counting[replica] = voting && epoch_vote_room_i && in_sync[replica] &&
          !head[replica].valid && any_present && !control.single;
      expired[replica] = counting[replica] && (count >= {1'b0, limit});
    end
  end

  assign heads_ready = control.single || ((in_sync & ~present & ~expired) == '0);
  assign classify    = voting && epoch_vote_room_i && any_present && heads_ready;

  // PAIRWISE COMPARE
  logic equal_01;
  logic equal_02;
  logic equal_12;

  logic [NumReplicas-1:0] framing;

  always_comb begin
    for (int replica = 0; replica < NumReplicas; replica++) begin
      framing[replica] = head[replica].framing;
    end
  end

  assign equal_01 = present[0] && present[1] && (framing[1:0] == '0) &&
      (head[0].beat == head[1].beat);
  assign equal_02 = present[0] && present[2] && !framing[0] && !framing[2] &&
      (head[0].beat == head[2].beat);
  assign equal_12 = present[1] && present[2] && (framing[2:1] == '0) &&
      (head[1].beat == head[2].beat);

  // CLASSIFICATION
  uk_ls_outcome_e                   outcome;
  uk_ls_split_e                     split_reason;
  logic           [NumReplicas-1:0] agree;
  logic           [NumReplicas-1:0] leave;
  uk_ls_leave_e   [NumReplicas-1:0] leave_reason;
  logic           [NumReplicas-1:0] missing;
  logic           [            1:0] sync_count;
  logic           [            1:0] present_count;

  assign missing       = in_sync & ~present;
  assign sync_count    = 2'(in_sync[0]) + 2'(in_sync[1]) + 2'(in_sync[2]);
  assign present_count = 2'(present[0]) + 2'(present[1]) + 2'(present[2]);

  always_comb begin
    outcome      = OUTCOME_SPLIT;
    split_reason = SPLIT_DIFFER;
    agree        = '0;
    leave        = '0;
    if (control.single) begin
      agree = present & ~(present - 1'b1);  // the lowest present replica
      if ((agree & framing) == '0) begin
        outcome = OUTCOME_SINGLE;
      end
    end else begin
      case (present_count)
        2'd3: begin
          if (equal_01 && equal_02) begin
            outcome = OUTCOME_AGREED;
            agree   = 3'b111;
          end else if (equal_01 || equal_02 || equal_12) begin
            outcome = OUTCOME_AGREED_DISSENT;
            agree   = equal_01 ? 3'b011 : (equal_02 ? 3'b101 : 3'b110);
            leave   = ~agree;
          end
        end
        2'd2: begin
          if (equal_01 || equal_02 || equal_12) begin
            agree   = present;
            leave   = missing;
            outcome = (missing != '0) ? OUTCOME_AGREED_DISSENT : OUTCOME_AGREED;
          end
        end
        2'd1: begin
          if (sync_count == 2'd3) begin
            outcome = OUTCOME_DISCARD;
            leave   = present;
          end else begin
            split_reason = SPLIT_TIMEOUT;
          end
        end
        default: ;
      endcase
    end
    for (int replica = 0; replica < NumReplicas; replica++) begin
      leave_reason[replica] = LEAVE_DIFFER;
      if (outcome == OUTCOME_DISCARD) begin
        leave_reason[replica] = LEAVE_LONE;
      end else if (missing[replica]) begin
        leave_reason[replica] = LEAVE_TIMEOUT;
      end else if (framing[replica]) begin
        leave_reason[replica] = LEAVE_FRAMING;
      end
    end
  end

  // AGREED BEAT
  uk_ls_beat_t agreed_beat;
  logic        agreed;
  logic        overflow;
  logic        commit;
  logic        write_beat;

  always_comb begin
    agreed_beat = head[2].beat;
    if (agree[0]) begin
      agreed_beat = head[0].beat;
    end else if (agree[1]) begin
      agreed_beat = head[1].beat;
    end
  end

  assign agreed     = outcome inside {OUTCOME_AGREED, OUTCOME_AGREED_DISSENT, OUTCOME_SINGLE};
  assign overflow   = agreed && !agreed_beat.marker && (offset_q >= csr_all_cfg_i.epoch_limit);
  assign commit     = agreed && agreed_beat.marker;
  assign write_beat = agreed && !agreed_beat.marker && !overflow;

  // OLDER FIRST MARKERS
  // Before the first commit, markers that differ only because the replicas are whole
  // epochs apart are not a split. The heads of the older checkpoints are dropped and their
  // ingresses seek the next marker, while the newest marker waits at its head.
  logic [NumReplicas-1:0] older;
  logic                   markers_only;
  logic                   drop_older;

  always_comb begin
    markers_only = 1'b1;
    older        = '0;
    for (int replica = 0; replica < NumReplicas; replica++) begin
      if (present[replica] && (head[replica].framing || !head[replica].beat.marker)) begin
        markers_only = 1'b0;
      end
      for (int other = 0; other < NumReplicas; other++) begin
        logic [EpochWidth-1:0] ahead;
        ahead = head[other].beat.data[EpochWidth-1:0] - head[replica].beat.data[EpochWidth-1:0];
        if (present[replica] && present[other] && ahead != '0 && 32'(ahead) < HalfEpoch) begin
          older[replica] = 1'b1;
        end
      end
    end
  end

  assign drop_older = !synchronized_q && !control.single && outcome == OUTCOME_SPLIT &&
      split_reason == SPLIT_DIFFER && markers_only && older != '0;

  // POPS
  always_comb begin
    vote_ingress_pop_o  = '0;
    vote_ingress_seek_o = '0;
    if (classify) begin
      if (drop_older) begin
        vote_ingress_pop_o  = older;
        vote_ingress_seek_o = older;
      end else begin
        vote_ingress_pop_o = present;
      end
    end
  end

  // VOTE STATE
  logic                   classified;  // a vote with an outcome, not an older-marker drop
  logic                   split;
  logic [NumReplicas-1:0] sync_next;

  assign classified = classify && !drop_older;
  assign split      = outcome == OUTCOME_SPLIT || overflow;
  // Replicas that leave the member set leave the in-sync set too, but only once the control
  // flop has been enabled, because it may hold no members in the first cycles after reset.
  logic control_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_seen_q <= 1'b0;
    end else if (control.enable) begin
      control_seen_q <= 1'b1;
    end
  end

  assign sync_next = (control_seen_q ? in_sync : sync_q) & ~(classified && !overflow ? leave : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q    <= '1;
      waiting_q <= 1'b0;
    end else if (control.resume) begin
      sync_q    <= control.sync;
      waiting_q <= 1'b0;
    end else begin
      sync_q <= sync_next;
      if (classified) begin
        waiting_q <= split || (commit && (control.member & ~sync_next) != '0);
      end
    end
  end

  // OFFSET
  // The offset restarts only where the buffer's write pointer returns to the commit pointer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (recovery_epoch_command_i.rollback || recovery_epoch_command_i.realign) begin
      offset_q <= '0;
    end else if (classified && commit) begin
      offset_q <= '0;
    end else if (classified && write_beat) begin
      offset_q <= offset_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synchronized_q <= 1'b0;
    end else if (recovery_epoch_command_i.realign) begin
      synchronized_q <= 1'b0;
    end else if (classified && commit) begin
      synchronized_q <= 1'b1;
    end
  end

  // TIMERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q   <= '0;
      restart_q <= '1;
    end else begin
      for (int replica = 0; replica < NumReplicas; replica++) begin
        if (control.resume) begin
          timer_q[replica]   <= '0;
          restart_q[replica] <= control.restart[replica];
        end else if (classify && drop_older && older[replica]) begin
          timer_q[replica]   <= '0;
          restart_q[replica] <= 1'b1;
        end else begin
          if (classify || head[replica].valid || !in_sync[replica]) begin
            timer_q[replica] <= '0;
          end else if (counting[replica] && timer_q[replica] != '1) begin
            timer_q[replica] <= timer_q[replica] + 1'b1;
          end
          if (head[replica].valid) begin
            restart_q[replica] <= 1'b0;
          end
        end
      end
    end
  end

  // OUTPUTS
  uk_ls_vote_beat_t  beat_q;
  uk_ls_vote_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= '0;
      event_q <= '0;
    end else begin
      beat_q.valid  <= classified && (write_beat || commit);
      event_q.valid <= classified;
      if (classified) begin
        beat_q.marker <= agreed_beat.marker;
        beat_q.beat <= {agreed_beat.user, agreed_beat.dest, agreed_beat.last, agreed_beat.data};
        event_q.outcome <= overflow ? OUTCOME_SPLIT : outcome;
        event_q.split <= overflow ? SPLIT_OVERFLOW : split_reason;
        event_q.marker  <= agreed ? agreed_beat.marker :
            |(present & {head[2].beat.marker, head[1].beat.marker, head[0].beat.marker});
        event_q.targets <= commit ? (control.member & ~sync_next) : '0;
        event_q.present <= present;
        event_q.leave <= overflow ? '0 : leave;
        event_q.reason <= leave_reason;
        event_q.offset <= offset_q;
        event_q.number <= agreed_beat.data[EpochWidth-1:0];
      end
    end
  end

  assign vote_epoch_beat_o = beat_q;
  assign vote_all_event_o  = event_q;
  assign vote_all_sync_o   = sync_q;

endmodule
