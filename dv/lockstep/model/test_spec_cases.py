from uk_ls_model import RESYNC, STOP_ROLLBACK_LIMIT, STOP_TOO_FEW, Fault, Lockstep, Program, Settings, run
from uk_ls_model import faults as kinds
from uk_ls_model.schedules import split
from uk_ls_model.controller import (
    DISSENT_DIFFERS,
    DISSENT_FRAMING,
    DISSENT_LONE,
    DISSENT_TIMEOUT,
    SPLIT_DIFFER,
    SPLIT_OVERFLOW,
    SPLIT_TOO_FEW,
    STATE_ALIGN,
    STATE_RUN,
    STATE_STOPPED,
)

EPOCHS = 8


def program(seed=41, **options):
    return Program(seed=seed, epochs=EPOCHS, **options)


def test_split_in_alignment_aligns_again():
    stream = program()
    faults = [Fault(0, kinds.CORRUPT_MARKER, epoch=0, value=1 << 16),
              Fault(1, kinds.CORRUPT_MARKER, epoch=0, value=2 << 16)]
    result = run(stream, faults)
    assert result.commands == []
    assert result.counters["rollback"] == 1
    assert result.epoch_map == {stream.checkpoint(n): n for n in range(1, EPOCHS)}
    assert result.egress == stream.stream(2)


def test_alignment_splits_count_against_the_limit():
    stream = program()
    faults = [Fault(0, kinds.CORRUPT_MARKER, epoch=n, value=1 << 16) for n in range(4)] + \
             [Fault(1, kinds.CORRUPT_MARKER, epoch=n, value=2 << 16) for n in range(4)]
    result = run(stream, faults, Settings(rollback_limit=3))
    assert result.stopped == STOP_ROLLBACK_LIMIT
    assert result.state == STATE_STOPPED
    assert result.egress == []
    assert result.counters["rollback"] == 3


def test_overflow_leaves_nobody_out_of_sync():
    stream = program(packets=(3, 3), beats=(4, 4))
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=1, offset=5)]
    result = run(stream, faults, Settings(epoch_limit=5, rollback_limit=1))
    assert result.records["SPLIT"].code == SPLIT_OVERFLOW
    assert result.records["SPLIT"].offset == 5
    assert result.counters["dissent"] == 0
    assert result.egress == stream.data_beats(1)[:5]


def test_dissent_records_carry_reason_and_offset():
    stream = program(long_gaps=[(5, 2)])
    cases = [(Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=3), DISSENT_DIFFERS, 1, 3),
             (Fault(2, kinds.STALL, epoch=3, offset=1), DISSENT_TIMEOUT, 2, 1),
             (Fault(0, kinds.FRAMING, epoch=4, offset=2), DISSENT_FRAMING, 0, 2),
             (Fault(1, kinds.EXTRA_BEAT, epoch=5, offset=2), DISSENT_LONE, 1, 2)]
    for fault, code, replica, offset in cases:
        result = run(stream, [fault])
        record = result.records["DISSENT"]
        assert (record.code, record.replica, record.offset) == (code, replica, offset)
        assert record.epoch == stream.checkpoint(fault.epoch - 1)


def test_dissent_at_marker_has_epoch_length_as_offset():
    stream = program()
    result = run(stream, [Fault(2, kinds.CORRUPT_MARKER, epoch=3, value=1 << 20)])
    record = result.records["DISSENT"]
    assert record.offset == len(stream.data_beats(3))
    assert record.epoch == stream.checkpoint(2)


def test_split_records():
    stream = program(packets=(2, 4))
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=3, offset=0), Fault(1, kinds.STALL, epoch=3, offset=2)]
    result = run(stream, faults)
    assert result.records["SPLIT"].code == SPLIT_TOO_FEW
    faults = split(3, 1)
    result = run(stream, faults)
    assert (result.records["SPLIT"].code, result.records["SPLIT"].offset) == (SPLIT_DIFFER, 1)


def test_score_retires_at_marker_without_resync():
    stream = program()
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(2, kinds.CORRUPT_MARKER, epoch=3, value=1 << 20)]
    result = run(stream, faults, Settings(retire_threshold=2))
    assert result.live == (True, True, False)
    assert [c.kind for c in result.commands] == [RESYNC]
    assert result.egress == stream.stream(1)


def test_acknowledge_timeouts_leave_the_score():
    stream = program()
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(2, kinds.NO_ACK, request=0)]
    result = run(stream, faults)
    assert result.score == (0, 0, 0)
    assert [(c.source, c.acknowledged) for c in result.commands] == [(0, False), (1, True)]


def test_score_falls_at_commits_in_sync():
    stream = program()
    result = run(stream, [Fault(1, kinds.CORRUPT_BEAT, epoch=EPOCHS - 2, offset=0)])
    assert result.score == (0, 0, 0)
    result = run(stream, [Fault(1, kinds.CORRUPT_MARKER, epoch=EPOCHS - 1, value=1 << 20)])
    assert result.score == (0, 1, 0)


def test_readmit_is_resynced_at_next_commit():
    stream = program()
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1)]
    model = Lockstep(stream, faults)
    model.streams[0].program = stream
    for _ in range(200):
        model.step()
        if not model.live[2]:
            break
    assert model.live == [True, True, False]
    model.readmit(2)
    result = model.run()
    assert result.live == (True, True, True)
    assert [c.acknowledged for c in result.commands] == [False, False, True]
    assert result.egress == stream.stream(1)


def test_restart_with_no_live_replica_aligns_again():
    stream = program()
    faults = [*split(3, 1),
              Fault(0, kinds.NO_ACK, request=0), Fault(1, kinds.NO_ACK, request=0), Fault(2, kinds.NO_ACK, request=0)]
    model = Lockstep(stream, faults)
    result = model.run()
    assert result.stopped == STOP_TOO_FEW and result.live == (False, False, False)
    released = list(result.egress)
    for replica in range(3):
        model.readmit(replica)
    model.restart()
    result = model.run()
    assert result.state == STATE_RUN
    # Each replica stopped after its request, at offset 1 of epoch 3, so it aligns on marker 3.
    assert result.egress == released + stream.stream(4)


def stopped_in_alignment(stream, late):
    """A and B corrupt the markers of epochs 0 and 1, so the rollback limit of 1 stops the
    block before any commit. C's marker of epoch 2 comes late at the restart's alignment."""
    faults = [Fault(replica, kinds.CORRUPT_MARKER, epoch=epoch, value=(replica + 1) << 16)
              for replica in (0, 1) for epoch in (0, 1)]
    faults.append(Fault(2, kinds.LATE_MARKER, epoch=2, delay=late))
    model = Lockstep(stream, faults, Settings(rollback_limit=1, retire_threshold=0, restart_timeout=400))
    result = model.run()
    assert result.stopped == STOP_ROLLBACK_LIMIT and result.egress == []
    model.restart()
    return model.run()


def test_late_marker_after_restart_within_restart_timeout():
    stream = program()
    result = stopped_in_alignment(stream, 399)
    assert result.counters["timeout"] == 0 and result.commands == []
    assert result.insync == (0, 1, 2)
    assert result.egress == stream.stream(3)


def test_late_marker_after_restart_past_restart_timeout():
    stream = program()
    result = stopped_in_alignment(stream, 400)
    assert result.counters[("timeout", 2)] == 1
    assert result.records["DISSENT"].code == DISSENT_TIMEOUT
    assert [(c.replica, c.kind, c.epoch) for c in result.commands] == [(2, RESYNC, stream.checkpoint(2))]
    assert result.egress == stream.stream(3)


def test_states():
    stream = program()
    assert run(stream).state == STATE_RUN
    assert Lockstep(stream).result.state == STATE_ALIGN


# PROTOCOL NOTE COUNTEREXAMPLES
def test_ls2_first_markers_an_epoch_apart_align():
    # C stalls before its first marker, B offers a copy of the marker before it.
    stream = program(packets=(3, 4))
    faults = [Fault(2, kinds.STALL, epoch=0, offset=0), Fault(1, kinds.EXTRA_MARKER, epoch=0, offset=2)]
    result = run(stream, faults, Settings(rollback_limit=1))
    assert result.stopped is None
    assert result.counters["rollback"] == 0
    assert [(c.replica, c.kind, c.epoch) for c in result.commands] == [(2, RESYNC, stream.checkpoint(0))]
    assert result.egress == stream.stream(1)


def test_ls3_restart_resyncs_readmitted_after_the_rollback():
    stream = program()
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=1, offset=0), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1),
              *split(3, 1),
              Fault(0, kinds.NO_ACK, request=0), Fault(1, kinds.SLOW_ACK, request=1, delay=300)]
    model = Lockstep(stream, faults)
    result = model.run()
    assert result.stopped == STOP_TOO_FEW and result.live == (False, True, False)
    model.readmit(2)
    model.restart()
    result = model.run()
    assert result.stopped is None and result.live == (False, True, True)
    assert result.egress == stream.stream(1)
