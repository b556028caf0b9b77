from . import faults as kinds
from .faults import Fault

BEAT_KINDS = (kinds.CORRUPT_BEAT, kinds.MISSING_BEAT, kinds.STALL, kinds.FRAMING)
SINGLE_KINDS = BEAT_KINDS + (kinds.CORRUPT_MARKER,)


def random_schedule(rng, program, live=3, fault_rate=0.5, pair_rate=0.3, first_epoch=1):
    """A fault schedule under which the egress must equal the fault-free stream.

    At most two replicas are faulty in one epoch and two faulty replicas never agree on a
    wrong beat, so every fault is either outvoted or rolled back. With one live replica no
    stream fault is drawn, because a lone replica is not compared.
    """
    schedule = []
    serial = 0
    replicas = list(range(live))
    for epoch in range(first_epoch, program.epochs):
        if live < 2 or rng.random() >= fault_rate:
            continue
        length = len(program.data_beats(epoch))
        count = 2 if live == 3 and rng.random() < pair_rate else 1
        for replica in rng.sample(replicas, count):
            kind = rng.choice(SINGLE_KINDS)
            serial += 1
            schedule.append(Fault(replica, kind, epoch=epoch, offset=rng.randrange(length),
                                  value=serial << 8 | 1))
    return _without_agreeing_pairs(schedule)


def _without_agreeing_pairs(schedule):
    """Drops the second of two faults that would make two replicas agree on a wrong beat."""
    kept = []
    for fault in schedule:
        clash = any(
            other.epoch == fault.epoch and other.replica != fault.replica
            and other.kind == fault.kind and fault.kind in (kinds.MISSING_BEAT, kinds.STALL, kinds.FRAMING)
            and (fault.kind == kinds.STALL or other.offset == fault.offset)
            for other in kept)
        if not clash:
            kept.append(fault)
    return kept


def command_faults(rng, requests, rate=0.1):
    """Unanswered requests among the first `requests` of every replica."""
    schedule = []
    for replica in range(3):
        for number in range(requests):
            if rng.random() < rate:
                schedule.append(Fault(replica, kinds.NO_ACK, request=number))
    return schedule


def split(epoch, offset, replicas=(0, 1)):
    """Two replicas corrupted differently at one beat, which no pair agrees on."""
    return [Fault(replica, kinds.CORRUPT_BEAT, epoch=epoch, offset=offset, value=1 << index)
            for index, replica in enumerate(replicas)]
