const
  EPOCHS: 2;
  BEATS: 3;             -- beats per epoch, also the largest release count
  MAX_SPLIT: 2;
  MAX_DIVERGE: 1;       -- replayed beats that differ from the released ones
  MAX_DELAY: 1;         -- extra cycles before the rollback pulse and before the resume
  -- Rules that a variant run turns off to show that they are needed
  HOLD_RELEASE_ON_MISMATCH: true;  -- a beat written in the cycle of a mismatch is not released
  MARKER_AFTER_MISMATCH: true;     -- a marker in the cycle of a mismatch does not commit

type
  offset_t: 0..BEATS;
  slot_t: 0..BEATS - 1;
  epoch_t: 0..EPOCHS;
  delay_t: 0..MAX_DELAY;

  kind_t: enum { K_BEAT, K_MARKER };

  -- The value of a beat is its offset, unless it diverged
  item_t: record
    kind: kind_t;
    offset: offset_t;
    diverged: boolean;
    clean: boolean;       -- checker only, no earlier beat of its attempt diverged
  end;

  stage_t: record
    valid: boolean;
    item: item_t;
  end;

  compare_t: record
    valid: boolean;
    offset: slot_t;
    diverged: boolean;
    reference: boolean;   -- the buffered beat diverged, read in c2
  end;

  recovery_t: enum { R_RUN, R_ROLLBACK, R_RESUME, R_STOP };

var
  -- VOTE (c1 registers into c2)
  vote_offset: offset_t;
  vote_waiting: boolean;
  vote_clean: boolean;
  vote_stage: stage_t;              -- vote_epoch_beat, seen by the epoch unit in c2

  -- EPOCH UNIT
  write_count: offset_t;
  release_count: offset_t;
  halted: boolean;
  buffer: array [slot_t] of boolean;   -- diverged flag of the written beat
  compare: compare_t;               -- replay compare in c3
  mismatch_event: boolean;          -- c4
  commit_event: boolean;            -- c3

  -- RECOVERY
  recovery: recovery_t;
  delay: delay_t;
  split_seen: boolean;              -- split vote event in c2
  epoch: epoch_t;                   -- epochs committed

  -- ENVIRONMENT AND CHECKER
  split_left: 0..MAX_SPLIT;
  diverge_left: 0..MAX_DIVERGE;
  released: 0..BEATS;               -- beats of the current epoch that left for the egress
  stopped_released: offset_t;

startstate
begin
  vote_offset := 0;
  vote_waiting := false;
  vote_clean := true;
  undefine vote_stage;
  vote_stage.valid := false;
  write_count := 0;
  release_count := 0;
  halted := false;
  undefine buffer;
  undefine compare;
  compare.valid := false;
  mismatch_event := false;
  commit_event := false;
  recovery := R_RUN;
  delay := 0;
  split_seen := false;
  epoch := 0;
  split_left := MAX_SPLIT;
  diverge_left := MAX_DIVERGE;
  released := 0;
  stopped_released := 0;
end;

-- One clock edge. The vote's choice for the next c2 item and the cycles the recovery waits
-- are the ruleset parameters.
ruleset choice: 0..3; pause: 0..MAX_DELAY do
  rule "clock"
    recovery != R_STOP & epoch < EPOCHS &
    (choice = 0 |
     (!vote_waiting & recovery = R_RUN &
      (choice = 1 |
       (choice = 2 & diverge_left > 0 & vote_offset < release_count & vote_offset < BEATS) |
       (choice = 3 & split_left > 0))))
  ==>
  var next_vote: stage_t;
  var next_compare: compare_t;
  var mismatch_now: boolean;
  var item: item_t;
  var release_now: boolean;
  var commit_now: boolean;
  var split_now: boolean;
  var rollback_pulse: boolean;
  begin
    undefine next_vote;
    next_vote.valid := false;
    undefine next_compare;
    next_compare.valid := false;
    split_now := false;
    release_now := false;
    commit_now := false;
    rollback_pulse := false;

    -- c3: replay compare
    mismatch_now := compare.valid & compare.diverged != compare.reference;

    -- c2: the epoch unit takes the vote's item
    if vote_stage.valid & !halted then
      item := vote_stage.item;
      if item.kind = K_MARKER then
        if write_count < release_count then
          mismatch_now := true;
        elsif !(mismatch_now & MARKER_AFTER_MISMATCH) then
          assert item.clean "commit of an epoch whose replay diverged";
          commit_now := true;
        end;
      elsif write_count < release_count then
        next_compare.valid := true;
        next_compare.offset := write_count;
        next_compare.diverged := item.diverged;
        next_compare.reference := buffer[write_count];
        write_count := write_count + 1;
      else
        buffer[write_count] := item.diverged;
        write_count := write_count + 1;
        if !(mismatch_now & HOLD_RELEASE_ON_MISMATCH) then
          release_now := true;
          assert item.clean "beat released after a diverged replay";
          assert item.offset = release_count "beat released out of order";
          release_count := release_count + 1;
        end;
      end;
    end;

    if mismatch_now then halted := true; end;
    assert !(mismatch_now & commit_now) "commit and mismatch in one cycle";

    if release_now then
      released := released + 1;
    end;

    -- Commit in c3
    if commit_now then
      assert released = BEATS "commit before every beat was released";
      write_count := 0;
      release_count := 0;
      released := 0;
      undefine buffer;
      epoch := epoch + 1;
      vote_offset := 0;
      vote_clean := true;
    end;

    -- Recovery, from the events of the last edge
    if mismatch_event then
      recovery := R_STOP;
      stopped_released := release_count;
    elsif recovery = R_ROLLBACK then
      if delay = 0 then
        rollback_pulse := true;
        recovery := R_RESUME;
        delay := pause;
      else
        delay := delay - 1;
      end;
    elsif recovery = R_RESUME then
      if delay = 0 then
        recovery := R_RUN;
        vote_waiting := false;
        vote_offset := 0;
        vote_clean := true;
      else
        delay := delay - 1;
      end;
    elsif split_seen then
      recovery := R_ROLLBACK;
      delay := pause;
    end;

    -- The recovery raises rollback only while the vote waits and its last beat has
    -- reached the epoch unit.
    if rollback_pulse then
      assert vote_waiting & !vote_stage.valid "rollback with a vote beat in flight";
      write_count := 0;
      halted := false;
    end;

    -- c1: the vote classifies the next item
    if choice = 3 then
      split_now := true;
      split_left := split_left - 1;
      vote_waiting := true;
    elsif choice = 1 | choice = 2 then
      next_vote.valid := true;
      if vote_offset = BEATS then
        next_vote.item.kind := K_MARKER;
        next_vote.item.offset := BEATS;
        next_vote.item.diverged := false;
        next_vote.item.clean := vote_clean;
        vote_waiting := true;
      else
        next_vote.item.kind := K_BEAT;
        next_vote.item.offset := vote_offset;
        next_vote.item.diverged := choice = 2;
        next_vote.item.clean := vote_clean;
        if choice = 2 then
          diverge_left := diverge_left - 1;
          vote_clean := false;
        end;
        vote_offset := vote_offset + 1;
      end;
    end;

    -- The vote holds after its marker until the commit is seen
    if commit_now then vote_waiting := false; end;

    vote_stage := next_vote;
    compare := next_compare;
    mismatch_event := mismatch_now;
    commit_event := commit_now;
    split_seen := split_now;
  end;
end;

function settled(): boolean;
begin
  return recovery = R_STOP | epoch = EPOCHS;
end;

rule "settled"
  settled()
==>
begin
end;

invariant "nothing released after a stop"
  recovery != R_STOP | release_count = stopped_released;

liveness "every epoch commits or the controller stops"
  settled();
