import pytest

from uk_ls_model import RESYNC, ROLLBACK, STOP_REPLAY, STOP_TOO_FEW, Fault, Lockstep, Program, Settings, run
from uk_ls_model import faults as kinds
from uk_ls_model.schedules import split

EPOCHS = 8


@pytest.fixture
def program():
    return Program(seed=23, epochs=EPOCHS)


@pytest.mark.parametrize("field", ["last", "dest", "user"])
def test_lr1_replay_compares_every_stored_field(program, field):
    # A and B agree on a beat that differs from the right one in one stored field only, it
    # is released, and then A and B split, so the rollback re-executes the right beat at
    # an offset already released.
    faults = [Fault(0, kinds.CORRUPT_BEAT, epoch=3, offset=1, value=1, field=field),
              Fault(1, kinds.CORRUPT_BEAT, epoch=3, offset=1, value=1, field=field),
              *split(3, 2)]
    result = run(program, faults)
    right = program.data_beats(3)[1]
    assert result.stopped == STOP_REPLAY
    assert result.stop_offset == 1
    assert result.egress[-1] == right.corrupted(1, field)
    assert result.egress[-1].stored() != right.stored()


def test_lr2_restart_within_timeout_stays_in_sync(program):
    settings = Settings(restart_timeout=300)
    faults = [Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(1, kinds.SLOW_RESTART, request=0, delay=299)]
    result = run(program, faults, settings)
    assert result.counters["timeout"] == 0
    assert result.counters[("resync", 1)] == 1
    assert result.egress == program.stream(1)


def test_lr2_restart_past_timeout_times_out(program):
    settings = Settings(restart_timeout=300)
    faults = [Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(1, kinds.SLOW_RESTART, request=0, delay=301)]
    result = run(program, faults, settings)
    assert result.counters[("timeout", 1)] == 1
    assert result.counters[("resync", 1)] == 2
    assert result.egress == program.stream(1)


def test_lr4_restart_resyncs_readmitted(program):
    # C is retired at its first resync, B at a rollback; A alone stops the block.
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=1, offset=0), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1),
              *split(3, 2), Fault(1, kinds.NO_ACK, request=0)]
    model = Lockstep(program, faults)
    result = model.run()
    assert result.stopped == STOP_TOO_FEW
    assert result.live == (True, False, False)
    released = len(result.egress)
    before = len(result.commands)
    model.readmit(1)
    model.readmit(2)
    model.restart()
    result = model.run()
    assert result.stopped is None
    assert result.live == (True, True, True)
    after = result.commands[before:before + 3]
    assert [(c.replica, c.kind) for c in after] == [(0, ROLLBACK), (1, RESYNC), (2, RESYNC)]
    assert all(c.source == 0 and c.epoch == after[0].epoch for c in after[1:])
    assert released < len(result.egress)
    assert result.egress == program.stream(1)


def test_lr5_reset_mid_epoch_starts_at_a_boundary(program):
    positions = [(4, 3), (4, 5), (4, 1)]
    result = run(program, positions=positions)
    assert result.egress == program.stream(5)
    assert result.epoch_map[4] == 4


def test_lr5_reset_with_a_replica_past_the_marker(program):
    positions = [(5, 0), (4, 7), (4, 2)]
    result = run(program, positions=positions)
    assert result.egress == program.stream(5)
    assert [(c.replica, c.kind, c.epoch) for c in result.commands] == [(0, RESYNC, 4)]


def test_lr6_lone_spurious_beat_is_outvoted():
    program = Program(seed=23, epochs=EPOCHS, long_gaps=[(3, 4)])
    faults = [Fault(0, kinds.EXTRA_BEAT, epoch=3, offset=4, value=0xDEAD_BEEF)]
    result = run(program, faults)
    assert result.counters[("lone_discard", 0)] == 1
    assert result.counters["rollback"] == 0
    assert [(c.replica, c.kind) for c in result.commands] == [(0, RESYNC)]
    assert result.egress == program.stream(1)


def test_lr7_resync_retried_from_the_other_source(program):
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(0, kinds.BAD_SOURCE)]
    result = run(program, faults)
    assert [(c.replica, c.source, c.acknowledged) for c in result.commands] == [(2, 0, False), (2, 1, True)]
    assert result.live == (True, True, True)
    assert result.egress == program.stream(1)
