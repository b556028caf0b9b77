from collections import Counter
from dataclasses import dataclass, field

from .faults import BAD_SOURCE, ReplicaStream, Token
from .stream import Beat

NUM_REPLICAS = 3

# COMMANDS
ROLLBACK = "rollback"
RESYNC = "resync"

# STOP REASONS
STOP_REPLAY = "replay_mismatch"
STOP_ROLLBACK_LIMIT = "rollback_limit"
STOP_TOO_FEW = "too_few_live"

# VOTE OUTCOMES
AGREED = "agreed"
SPLIT = "split"
LONE = "lone"


class ModelUndefined(Exception):
    """The specification does not fix the outcome, so a test must not create the case."""


@dataclass
class Settings:
    """Register settings that change what the controller does at transaction level."""

    epoch_limit: int = 1020
    rollback_limit: int = 4
    retire_threshold: int = 4  # 0 never retires on the score
    restart_timeout: int = 65536
    single_allowed: bool = False


@dataclass
class Command:
    replica: int
    kind: str
    epoch: int
    source: int = 0
    acknowledged: bool = True


@dataclass
class Event:
    kind: str
    replica: int = None
    epoch: int = None
    offset: int = None


@dataclass
class Result:
    egress: list = field(default_factory=list)
    commands: list = field(default_factory=list)
    events: list = field(default_factory=list)
    counters: Counter = field(default_factory=Counter)
    stopped: str = None
    stop_epoch: int = None
    stop_offset: int = None
    live: tuple = ()
    insync: tuple = ()
    committed_epoch: int = None
    epoch_map: dict = field(default_factory=dict)  # block epoch -> program epoch of its marker

    def commands_to(self, replica):
        return [command for command in self.commands if command.replica == replica]

    def kinds(self, kind):
        return [event for event in self.events if event.kind == kind]


def classify(heads, insync, timed_out):
    """One row of the voting table.

    heads maps each in-sync replica that has a head to its beat, timed_out holds the in-sync
    replicas without one whose skew timer expired. Returns the outcome, the agreed beat, the
    agreeing replicas and the replicas that leave sync.
    """
    groups = {}
    for replica, beat in heads.items():
        key = beat.key() if not framing_error(beat) else ("framing", replica)
        groups.setdefault(key, []).append(replica)
    largest = max(groups.values(), key=len)
    count = len(insync)
    if count == 3:
        if len(heads) == 3:
            if len(largest) == 3:
                return AGREED, heads[largest[0]], set(largest), set()
            if len(largest) == 2:
                return AGREED, heads[largest[0]], set(largest), set(heads) - set(largest)
            return SPLIT, None, set(), set()
        if len(heads) == 2:
            if len(largest) == 2:
                return AGREED, heads[largest[0]], set(largest), set(timed_out)
            return SPLIT, None, set(), set()
        return LONE, None, set(), set(heads)
    if count == 2:
        if len(heads) == 2 and len(largest) == 2:
            return AGREED, heads[largest[0]], set(largest), set()
        return SPLIT, None, set(), set()
    return SPLIT, None, set(), set()


def framing_error(beat):
    return bool(beat.framing or (beat.marker and not beat.last))


class Lockstep:
    """Transaction-level model of the controller, one vote at a time."""

    def __init__(self, program, faults=(), settings=None, positions=None, attempts=None, requests=None):
        self.program = program
        self.settings = settings or Settings()
        positions = positions or [(0, 0)] * NUM_REPLICAS
        attempts = attempts or [None] * NUM_REPLICAS
        self.streams = [ReplicaStream(index, program, faults, positions[index], attempts[index])
                        for index in range(NUM_REPLICAS)]
        for stream, count in zip(self.streams, requests or [0] * NUM_REPLICAS):
            stream.requests = count
        self.bad_sources = {fault.replica for fault in faults if fault.kind == BAD_SOURCE}
        self.result = Result()
        self.live = [True] * NUM_REPLICAS
        self.readmitted = [False] * NUM_REPLICAS
        self.insync = [False] * NUM_REPLICAS
        self.dissents = [0] * NUM_REPLICAS
        self.dissented_this_epoch = [False] * NUM_REPLICAS
        self.packet_length = [0] * NUM_REPLICAS
        self.synchronized = False
        self.committed = None  # block epoch number
        self.committed_program = None  # program epoch of that marker
        self.buffer = []  # stored beats of the open epoch, the reference for replay
        self.write = 0
        self.released = 0
        self.rollback_streak = 0
        self.stopped = None
        self._begin_sync()

    # HELPERS
    def event(self, kind, replica=None, offset=None):
        self.result.events.append(Event(kind, replica, self.committed, offset))
        self.result.counters[kind] += 1
        if replica is not None:
            self.result.counters[(kind, replica)] += 1

    def live_set(self):
        return [r for r in range(NUM_REPLICAS) if self.live[r]]

    def insync_set(self):
        return [r for r in range(NUM_REPLICAS) if self.live[r] and self.insync[r]]

    def _begin_sync(self):
        self.synchronized = False
        for replica in self.live_set():
            self.insync[replica] = True
            self.streams[replica].skip_to_marker()

    # VOTING
    def step(self):
        """One vote. Returns False when nothing more can happen."""
        if self.stopped:
            return False
        if not self.synchronized:
            for replica in self.insync_set():
                self.streams[replica].skip_to_marker()
        insync = self.insync_set()
        if len(self.live_set()) == 1 and self.settings.single_allowed and insync:
            return self._single(insync[0])
        tokens = {replica: self.streams[replica].peek() for replica in insync}
        heads = {replica: token for replica, token in tokens.items() if isinstance(token, Beat)}
        if not heads:
            gaps = [replica for replica, token in tokens.items() if token == Token.GAP]
            for replica in gaps:
                self.streams[replica].pop()
            return bool(gaps)
        timed_out = [replica for replica in insync if replica not in heads]
        outcome, beat, agreeing, leaving = classify(heads, insync, timed_out)
        if outcome == SPLIT:
            for replica in heads:
                self.streams[replica].pop()
            self._split()
            return True
        for replica in heads:
            self.streams[replica].pop()
        for replica in leaving:
            self._leave_sync(replica, timeout=replica in timed_out)
        if outcome == LONE:
            self.event("lone_discard", next(iter(heads)))
            return True
        if beat.marker:
            self._commit(sorted(agreeing), beat)
        else:
            self._accept(beat)
        if not self.stopped:
            self._check_live()
        return True

    def _single(self, replica):
        token = self.streams[replica].peek()
        if token == Token.GAP:
            self.streams[replica].pop()
            return True
        if not isinstance(token, Beat):
            return False
        self.streams[replica].pop()
        if token.marker and token.last:
            self._commit([replica], token)
        elif framing_error(token):
            self._split()
        else:
            self._accept(token)
        return True

    def _leave_sync(self, replica, timeout):
        self.insync[replica] = False
        self.dissented_this_epoch[replica] = True
        self.event("timeout" if timeout else "dissent", replica)
        self._count_dissent(replica)

    def _count_dissent(self, replica):
        self.dissents[replica] += 1
        threshold = self.settings.retire_threshold
        if threshold and self.dissents[replica] >= threshold:
            self._retire(replica)

    def _retire(self, replica):
        if self.live[replica]:
            self.live[replica] = False
            self.insync[replica] = False
            self.event("retire", replica)

    def _check_live(self):
        if len(self.live_set()) < 2 and not self.settings.single_allowed:
            self._stop(STOP_TOO_FEW)
        elif not self.live_set():
            self._stop(STOP_TOO_FEW)

    def _stop(self, reason, offset=None):
        if not self.stopped:
            self.stopped = reason
            self.result.stopped = reason
            self.result.stop_epoch = self.committed
            self.result.stop_offset = offset
            self.event("stop", offset=offset)

    # RELEASE AND REPLAY
    def _accept(self, beat):
        offset = self.write
        if not self.synchronized:
            raise ModelUndefined("a data beat voted before the first commit")
        if offset >= self.settings.epoch_limit:
            self.event("overflow", offset=offset)
            self._split()
            return
        if offset < self.released:
            if self.buffer[offset] != beat.stored():
                self.event("replay_mismatch", offset=offset)
                self._stop(STOP_REPLAY, offset)
                return
            self.result.counters["replay_dropped"] += 1
        else:
            del self.buffer[offset:]
            self.buffer.append(beat.stored())
            self.result.egress.append(beat)
            self.released = offset + 1
        self.write = offset + 1

    def _commit(self, agreeing, marker):
        if self.synchronized and self.write < self.released:
            # The re-execution ended its epoch before the beats already released.
            self.event("replay_mismatch", offset=self.write)
            self._stop(STOP_REPLAY, self.write)
            return
        marker_epoch = self.streams[agreeing[0]].epoch - 1
        self.synchronized = True
        self.committed = marker.data & 0xFFFF
        self.committed_program = marker_epoch
        self.result.epoch_map[self.committed] = marker_epoch
        self.buffer, self.write, self.released = [], 0, 0
        self.rollback_streak = 0
        self.event("commit")
        for replica in self.insync_set():
            if not self.dissented_this_epoch[replica]:
                self.dissents[replica] = max(0, self.dissents[replica] - 1)
        self.dissented_this_epoch = [False] * NUM_REPLICAS
        for replica in range(NUM_REPLICAS):
            if (self.live[replica] and not self.insync[replica]) or self.readmitted[replica]:
                self._resync(replica)
        self._check_live()

    # RESYNC AND ROLLBACK
    def _resync(self, target):
        sources = [replica for replica in self.insync_set() if replica != target]
        for attempt, source in enumerate(sources[:2]):
            faulty = source in self.bad_sources
            acknowledged = self.streams[target].request("resync", source_faulty=faulty)
            self.result.commands.append(Command(target, RESYNC, self.committed, source, acknowledged))
            self.event("resync", target)
            if acknowledged:
                self._restored(target, rollback=False)
                self.live[target] = True
                self.readmitted[target] = False
                return
            self.event("ack_timeout", target)
            self._count_dissent(target)
            if not self.live[target] and not self.readmitted[target]:
                return
        self.readmitted[target] = False
        self._retire(target)

    def _restored(self, replica, rollback):
        stream = self.streams[replica]
        stream.restore(self.committed_program, rollback)
        self.insync[replica] = True
        if stream.restart_delay > self.settings.restart_timeout:
            stream.stuck = True

    def _split(self):
        self.event("split", offset=self.write)
        if not self.synchronized:
            raise ModelUndefined("no two first markers agree")
        if self.rollback_streak >= self.settings.rollback_limit:
            self._stop(STOP_ROLLBACK_LIMIT, self.write)
            return
        self.rollback_streak += 1
        self._rollback()

    def _rollback(self, readmit=()):
        self.event("rollback")
        for replica in self.live_set():
            acknowledged = self.streams[replica].request("rollback")
            self.result.commands.append(Command(replica, ROLLBACK, self.committed, 0, acknowledged))
            if acknowledged:
                self._restored(replica, rollback=True)
            else:
                self.event("ack_timeout", replica)
                self._retire(replica)
        for replica in readmit:
            sources = self.live_set()
            if not sources:
                break
            acknowledged = self.streams[replica].request("resync", source_faulty=sources[0] in self.bad_sources)
            self.result.commands.append(Command(replica, RESYNC, self.committed, sources[0], acknowledged))
            if acknowledged:
                self.live[replica] = True
                self.readmitted[replica] = False
                self._restored(replica, rollback=False)
            else:
                self.event("ack_timeout", replica)
        self.dissented_this_epoch = [False] * NUM_REPLICAS
        self.write = 0
        self._check_live()

    # SOFTWARE
    def readmit(self, replica):
        if not self.live[replica]:
            self.readmitted[replica] = True
            self.dissents[replica] = 0

    def restart(self):
        if not self.stopped:
            raise ModelUndefined("restart while running")
        self.stopped = None
        self.result.stopped = None
        self.rollback_streak = 0
        readmit = [replica for replica in range(NUM_REPLICAS) if self.readmitted[replica]]
        if not self.synchronized:
            for replica in readmit:
                self.live[replica] = True
                self.readmitted[replica] = False
            self._begin_sync()
            return
        self._rollback(readmit)

    # RUN
    def run(self, limit=1_000_000):
        for _ in range(limit):
            if not self.step():
                break
        else:
            raise RuntimeError("model did not settle")
        self.result.live = tuple(self.live)
        self.result.insync = tuple(self.insync_set())
        self.result.committed_epoch = self.committed
        return self.result


def run(program, faults=(), settings=None, **options):
    return Lockstep(program, faults, settings, **options).run()
