import random

import pytest

from uk_ls_model import (
    RESYNC,
    ROLLBACK,
    STOP_REPLAY,
    STOP_ROLLBACK_LIMIT,
    STOP_TOO_FEW,
    Beat,
    Fault,
    Program,
    Settings,
    run,
)
from uk_ls_model import faults as kinds
from uk_ls_model.schedules import random_schedule, split

EPOCHS = 8


@pytest.fixture
def program():
    return Program(seed=11, epochs=EPOCHS)


def reference(program):
    # Epoch 0 ends with the marker that forms the first commit, so it never leaves the block.
    return program.stream(1)


def test_fault_free_identity(program):
    result = run(program)
    assert result.egress == reference(program)
    assert result.commands == []
    assert result.counters["commit"] == EPOCHS
    assert result.stopped is None


# ONE FAULTY REPLICA IN THREE
SINGLE_FAULTS = [
    Fault(1, kinds.CORRUPT_BEAT, epoch=3, offset=2, value=0x8000_0000),
    Fault(2, kinds.CORRUPT_MARKER, epoch=4),
    Fault(0, kinds.MISSING_BEAT, epoch=2, offset=0),
    Fault(1, kinds.STALL, epoch=5, offset=1),
    Fault(0, kinds.FRAMING, epoch=3, offset=1),
]


@pytest.mark.parametrize("fault", SINGLE_FAULTS, ids=lambda fault: fault.kind)
def test_single_fault_masked_and_resynced(program, fault):
    result = run(program, [fault])
    assert result.egress == reference(program)
    assert [(c.replica, c.kind) for c in result.commands] == [(fault.replica, RESYNC)]
    command = result.commands[0]
    assert result.epoch_map[command.epoch] == fault.epoch
    assert command.source != fault.replica
    assert result.counters["rollback"] == 0
    assert result.insync == (0, 1, 2)


def test_no_acknowledge_on_resync_retries_then_retires(program):
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1)]
    result = run(program, faults)
    assert result.egress == reference(program)
    assert [(c.replica, c.kind, c.source, c.acknowledged) for c in result.commands] == [
        (2, RESYNC, 0, False), (2, RESYNC, 1, False)]
    assert result.live == (True, True, False)
    assert result.counters[("retire", 2)] == 1


def test_no_acknowledge_on_rollback_retires(program):
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=3, offset=1), Fault(1, kinds.CORRUPT_BEAT, epoch=3, offset=1, value=2),
              Fault(2, kinds.NO_ACK, request=0)]
    result = run(program, faults)
    assert result.egress == reference(program)
    assert [(c.replica, c.kind, c.acknowledged) for c in result.commands] == [
        (0, ROLLBACK, True), (1, ROLLBACK, True), (2, ROLLBACK, False)]
    assert result.live == (True, True, False)


# TWO LIVE REPLICAS THAT DISAGREE, OR A SPLIT OF THREE
def test_split_of_three_rolls_back_exactly_once(program):
    faults = split(4, 3)
    result = run(program, faults)
    assert result.egress == reference(program)
    assert [c.kind for c in result.commands] == [ROLLBACK] * 3
    assert {result.epoch_map[c.epoch] for c in result.commands} == {3}
    assert result.counters["replay_dropped"] == 3


def test_two_that_disagree_roll_back(program):
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=4, offset=0),
              Fault(1, kinds.CORRUPT_BEAT, epoch=4, offset=5)]
    result = run(program, faults)
    assert result.egress == reference(program)
    assert [c.kind for c in result.commands] == [ROLLBACK] * 3
    assert result.insync == (0, 1, 2)


def test_two_live_any_disagreement_rolls_back(program):
    faults = [Fault(2, kinds.NO_ACK, request=0), Fault(2, kinds.NO_ACK, request=1),
              Fault(2, kinds.CORRUPT_BEAT, epoch=1, offset=0),
              Fault(0, kinds.CORRUPT_MARKER, epoch=5)]
    result = run(program, faults)
    assert result.live == (True, True, False)
    assert result.egress == reference(program)
    assert [c.kind for c in result.commands[2:]] == [ROLLBACK, ROLLBACK]


def test_persistent_split_stops_at_rollback_limit(program):
    settings = Settings(rollback_limit=3)
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=2, offset=4, attempt=None, value=1),
              Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=4, attempt=None, value=2)]
    result = run(program, faults, settings)
    assert result.stopped == STOP_ROLLBACK_LIMIT
    assert result.counters["rollback"] == 3
    assert result.egress == program.stream(1, 1) + program.data_beats(2)[:4]


def test_replay_mismatch_stops(program):
    # A and B agree on a wrong beat, which is released; C then disagrees with the pair at
    # the next beat and the rollback re-executes the right beat at the released offset.
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=3, offset=2), Fault(1, kinds.CORRUPT_BEAT, epoch=3, offset=2),
              Fault(0, kinds.CORRUPT_BEAT, epoch=3, offset=3, value=4),
              Fault(1, kinds.CORRUPT_BEAT, epoch=3, offset=3, value=8)]
    result = run(program, faults)
    assert result.stopped == STOP_REPLAY
    assert result.stop_offset == 2
    released = program.stream(1, 2) + program.data_beats(3)[:2] + [program.data_beats(3)[2].corrupted(1)]
    assert result.egress == released


def test_epoch_overflow_is_a_split(program):
    settings = Settings(epoch_limit=3, rollback_limit=2)
    result = run(program, settings=settings)
    longest = max(len(program.data_beats(n)) for n in range(1, EPOCHS))
    assert longest > 3
    assert result.stopped == STOP_ROLLBACK_LIMIT
    assert result.counters["overflow"] == 3


def test_too_few_live_stops(program):
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0, value=2),
              Fault(1, kinds.NO_ACK, request=0), Fault(2, kinds.NO_ACK, request=0)]
    result = run(program, faults)
    assert result.stopped == STOP_TOO_FEW
    assert result.live == (True, False, False)


def test_single_replica_operation(program):
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0, value=2),
              Fault(1, kinds.NO_ACK, request=0), Fault(2, kinds.NO_ACK, request=0)]
    result = run(program, faults, Settings(single_allowed=True))
    assert result.stopped is None
    assert result.egress == reference(program)


def test_retire_threshold(program):
    settings = Settings(retire_threshold=2)
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(2, kinds.CORRUPT_BEAT, epoch=3, offset=0)]
    result = run(program, faults, settings)
    assert result.live == (True, True, False)
    assert [c.kind for c in result.commands] == [RESYNC]
    assert result.egress == reference(program)


def test_dissent_count_falls_at_clean_commits(program):
    settings = Settings(retire_threshold=2)
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(2, kinds.CORRUPT_BEAT, epoch=5, offset=0)]
    result = run(program, faults, settings)
    assert result.live == (True, True, True)
    assert [c.kind for c in result.commands] == [RESYNC, RESYNC]


# RANDOM SCHEDULES
@pytest.mark.parametrize("seed", range(60))
def test_random_schedule_exactly_once_in_order(seed):
    rng = random.Random(seed)
    program = Program(seed=seed, epochs=EPOCHS)
    schedule = random_schedule(rng, program)
    result = run(program, schedule, Settings(rollback_limit=8))
    assert result.stopped is None
    assert result.egress == program.stream(1)
    seen = sum(result.counters[kind] for kind in ("dissent", "timeout", "split"))
    assert bool(seen) == bool(schedule)


@pytest.mark.parametrize("seed", range(20))
def test_random_schedule_two_live(seed):
    rng = random.Random(seed)
    program = Program(seed=seed, epochs=EPOCHS)
    retire_c = [Fault(2, kinds.CORRUPT_MARKER, epoch=0), Fault(2, kinds.NO_ACK, request=0),
                Fault(2, kinds.NO_ACK, request=1)]
    result = run(program, retire_c + random_schedule(rng, program, live=2, first_epoch=2), Settings(rollback_limit=8))
    assert result.live == (True, True, False)
    assert result.egress == program.stream(1)


# FRAMING
def test_marker_inside_packet_in_every_replica_stops():
    program = Program(seed=31, epochs=5)
    items = program.epoch(2)
    broken = list(items)
    broken[-2] = Beat(items[-2].data, 0, items[-2].dest, items[-2].user)
    program.patch(2, broken)
    result = run(program, settings=Settings(rollback_limit=2))
    assert result.stopped == STOP_ROLLBACK_LIMIT
    assert result.counters["rollback"] == 2
    assert result.egress == program.stream(1, 1) + broken[:-1]


def test_packet_over_length_limit_in_every_replica_stops():
    program = Program(seed=32, epochs=4, packets=(1, 1), beats=(257, 257))
    result = run(program, settings=Settings(rollback_limit=1))
    assert result.stopped == STOP_ROLLBACK_LIMIT
    assert result.egress == program.data_beats(1)[:256]


def test_packet_at_length_limit_passes():
    program = Program(seed=33, epochs=4, packets=(1, 1), beats=(256, 256))
    result = run(program)
    assert result.egress == program.stream(1)


def test_acknowledge_held_high_retires_at_rollback(program):
    faults = [*split(3, 1), Fault(2, kinds.HELD_ACK, request=0)]
    result = run(program, faults)
    assert result.live == (True, True, False)
    assert result.counters[("retire", 2)] == 1
    assert result.egress == reference(program)
