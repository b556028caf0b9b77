from collections import Counter
from dataclasses import dataclass, field

from .faults import BAD_SOURCE, ReplicaStream, Token
from .stream import Beat

NUM_REPLICAS = 3

# COMMANDS
ROLLBACK = "rollback"
RESYNC = "resync"

# STOP REASONS, AS IN STATUS
STOP_NONE = None
STOP_REPLAY = "replay_mismatch"
STOP_ROLLBACK_LIMIT = "rollback_limit"
STOP_TOO_FEW = "too_few_live"
STOP_CODES = {STOP_NONE: 0, STOP_REPLAY: 1, STOP_ROLLBACK_LIMIT: 2, STOP_TOO_FEW: 3}

# CONTROLLER STATES, AS IN STATUS
STATE_ALIGN = 0
STATE_RUN = 1
STATE_STOPPED = 4

# VOTE OUTCOMES
AGREED = "agreed"
SPLIT = "split"
LONE = "lone"

# RECORD CODES
DISSENT_DIFFERS = 0
DISSENT_TIMEOUT = 1
DISSENT_FRAMING = 2
DISSENT_LONE = 3
SPLIT_DIFFER = 0
SPLIT_TOO_FEW = 1
SPLIT_OVERFLOW = 2

# INTERRUPT BITS
IRQ_STOP = 0
IRQ_DISSENT = 1
IRQ_ROLLBACK = 2
IRQ_RESYNC = 3
IRQ_RETIRE = 4
IRQ_MISMATCH = 5
IRQ_FIRST_COMMIT = 8


class ModelUndefined(Exception):
    """The specification does not fix the outcome, so a test must not create the case."""


@dataclass
class Settings:
    """Active configuration that changes what the controller does at transaction level."""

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
class Record:
    code: int
    replica: int
    offset: int
    epoch: int

    def value(self):
        return 1 << 31 | self.code << 28 | (self.replica or 0) << 26 | (self.offset & 0x3FF) << 16 | self.epoch & 0xFFFF


@dataclass
class Result:
    egress: list = field(default_factory=list)
    commands: list = field(default_factory=list)
    events: list = field(default_factory=list)
    counters: Counter = field(default_factory=Counter)
    records: dict = field(default_factory=dict)  # DISSENT, SPLIT, MISMATCH -> Record
    irq: int = 0
    stopped: str = None
    stop_reason: str = None  # kept until the next stop
    stop_epoch: int = None
    stop_offset: int = None
    live: tuple = ()
    insync: tuple = ()
    pending: tuple = ()
    score: tuple = ()
    state: int = STATE_ALIGN
    synchronized: bool = False
    halted: bool = False
    committed_epoch: int = None
    release_count: int = 0
    epoch_map: dict = field(default_factory=dict)  # checkpoint number -> program epoch of its marker

    def commands_to(self, replica):
        return [command for command in self.commands if command.replica == replica]

    def kinds(self, kind):
        return [event for event in self.events if event.kind == kind]


def framing_error(beat):
    return bool(beat.framing or (beat.marker and not beat.last))


def classify(heads, insync, timed_out):
    """One row of the voting table.

    heads maps each in-sync replica that has a head to its beat, timed_out holds the in-sync
    replicas without one whose timer expired. Returns the outcome, the agreed beat, the
    agreeing replicas and the replicas that leave sync.
    """
    groups = {}
    for replica, beat in heads.items():
        key = ("framing", replica) if framing_error(beat) else beat.key()
        groups.setdefault(key, []).append(replica)
    largest = max(groups.values(), key=len)
    count = len(insync)
    if count == 3 and len(heads) == 3:
        if len(largest) == 3:
            return AGREED, heads[largest[0]], set(largest), set()
        if len(largest) == 2:
            return AGREED, heads[largest[0]], set(largest), set(heads) - set(largest)
        return SPLIT, None, set(), set()
    if len(heads) == 2 and count in (2, 3):
        if len(largest) == 2:
            return AGREED, heads[largest[0]], set(largest), set(timed_out)
        return SPLIT, None, set(), set()
    if len(heads) == 1 and count == 3:
        return LONE, None, set(), set(heads)
    return SPLIT, None, set(), set()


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
        self.pending = [False] * NUM_REPLICAS
        self.insync = [False] * NUM_REPLICAS
        self.score = [0] * NUM_REPLICAS
        self.synchronized = False
        self.committed = None  # checkpoint number
        self.committed_program = None  # program epoch of that marker
        self.buffer = []  # stored beats of the open epoch, the reference for replay
        self.write = 0
        self.released = 0
        self.rollback_streak = 0
        self.stopped = None
        self.halted = False
        self._align()

    # HELPERS
    def event(self, kind, replica=None, offset=None):
        self.result.events.append(Event(kind, replica, self.committed, offset))
        self.result.counters[kind] += 1
        if replica is not None:
            self.result.counters[(kind, replica)] += 1

    def irq(self, bit):
        self.result.irq |= 1 << bit

    def record_epoch(self):
        return self.committed if self.committed is not None else 0

    def live_set(self):
        return [r for r in range(NUM_REPLICAS) if self.live[r]]

    def insync_set(self):
        return [r for r in range(NUM_REPLICAS) if self.live[r] and self.insync[r]]

    def _align(self):
        self.synchronized = False
        for replica in self.live_set():
            self.insync[replica] = True
            stream = self.streams[replica]
            stream.skip_to_marker()
            # The first head after an alignment is timed by the restart timeout.
            token = stream.peek()
            if isinstance(token, Beat) and token.marker and \
                    stream.marker_delay() >= max(1, self.settings.restart_timeout):
                stream.stuck = True

    # VOTING
    def step(self):
        """One vote. Returns False when nothing more can happen."""
        if self.stopped:
            return False
        if not self.synchronized:
            for replica in self.insync_set():
                self.streams[replica].skip_to_marker()
        insync = self.insync_set()
        if not insync:
            return False
        if self.synchronized and len(self.live_set()) == 1 and self.settings.single_allowed:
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
        if outcome == SPLIT and not self.synchronized and self._drop_older_markers(heads):
            return True
        for replica in heads:
            self.streams[replica].pop()
        if outcome == SPLIT:
            self._split(SPLIT_TOO_FEW if len(heads) == 1 else SPLIT_DIFFER)
            return True
        if outcome == AGREED and not beat.marker and self.write >= self.settings.epoch_limit:
            self.event("overflow", offset=self.write)
            self._split(SPLIT_OVERFLOW)
            return True
        for replica in sorted(leaving):
            if replica in timed_out:
                code = DISSENT_TIMEOUT
            elif outcome == LONE:
                code = DISSENT_LONE
            elif framing_error(heads[replica]):
                code = DISSENT_FRAMING
            else:
                code = DISSENT_DIFFERS
            self._leave_sync(replica, code)
        if outcome == LONE:
            self.event("lone_discard", next(iter(heads)))
        elif beat.marker:
            self._commit(sorted(agreeing), beat)
        else:
            self._accept(beat)
        if not self.stopped:
            self._check_live()
        return True

    def _drop_older_markers(self, heads):
        """Before the first commit, heads of an older checkpoint are dropped and seek on.

        The protocol note's rule for first markers that are an epoch apart: only the older
        heads go, the newer ones stay, and nothing counts as a rollback.
        """
        numbers = {replica: beat.data & 0xFFFF for replica, beat in heads.items()
                   if beat.marker and not framing_error(beat)}
        if len(numbers) != len(heads) or len(set(numbers.values())) < 2:
            return False
        span = 1 << 16
        newest = next(number for number in numbers.values()
                      if all((number - other) % span < span // 2 for other in numbers.values()))
        for replica, number in numbers.items():
            if number != newest:
                self.streams[replica].pop()
                self.streams[replica].skip_to_marker()
        self.event("older_marker_dropped")
        return True

    def _single(self, replica):
        token = self.streams[replica].peek()
        if token == Token.GAP:
            self.streams[replica].pop()
            return True
        if not isinstance(token, Beat):
            return False
        self.streams[replica].pop()
        if framing_error(token):
            self._split(SPLIT_DIFFER)
        elif token.marker:
            self._commit([replica], token)
        elif self.write >= self.settings.epoch_limit:
            self.event("overflow", offset=self.write)
            self._split(SPLIT_OVERFLOW)
        else:
            self._accept(token)
        return True

    def _leave_sync(self, replica, code):
        self.insync[replica] = False
        self.event("timeout" if code == DISSENT_TIMEOUT else "dissent", replica)
        self.result.counters[("leave", replica)] += 1
        offset = self.write
        self.result.records["DISSENT"] = Record(code, replica, offset, self.record_epoch())
        self.irq(IRQ_DISSENT)
        self.score[replica] += 1
        threshold = self.settings.retire_threshold
        if threshold and self.score[replica] >= threshold:
            self._retire(replica)

    def _retire(self, replica):
        if self.live[replica] or self.pending[replica]:
            self.live[replica] = False
            self.pending[replica] = False
            self.insync[replica] = False
            self.event("retire", replica)
            self.irq(IRQ_RETIRE)

    def _check_live(self):
        live = len(self.live_set())
        if live < 2 and not (self.settings.single_allowed and live == 1):
            self._stop(STOP_TOO_FEW)

    def _stop(self, reason, offset=None):
        if not self.stopped:
            self.stopped = reason
            self.result.stopped = reason
            self.result.stop_reason = reason
            self.result.stop_epoch = self.committed
            self.result.stop_offset = offset
            self.event("stop", offset=offset)
            self.irq(IRQ_STOP)

    # RELEASE AND REPLAY
    def _mismatch(self, offset):
        self.event("replay_mismatch", offset=offset)
        self.result.records["MISMATCH"] = Record(0, 0, offset, self.record_epoch())
        self.irq(IRQ_MISMATCH)
        self.halted = True
        self._stop(STOP_REPLAY, offset)

    def _accept(self, beat):
        offset = self.write
        if offset < self.released:
            if self.buffer[offset] != beat.stored():
                self._mismatch(offset)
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
            self._mismatch(self.write)
            return
        first = not self.synchronized
        self.synchronized = True
        self.committed = marker.data & 0xFFFF
        self.committed_program = self.streams[agreeing[0]].epoch - 1
        self.result.epoch_map[self.committed] = self.committed_program
        self.buffer, self.write, self.released = [], 0, 0
        self.rollback_streak = 0
        self.event("commit")
        if first:
            self.irq(IRQ_FIRST_COMMIT)
        for replica in self.insync_set():
            self.score[replica] = max(0, self.score[replica] - 1)
        targets = [r for r in range(NUM_REPLICAS) if (self.live[r] and not self.insync[r]) or self.pending[r]]
        sources = self.insync_set()
        for target in targets:
            self._resync(target, sources)
        self._check_live()

    # RESYNC AND ROLLBACK
    def _request(self, target, kind, source=0):
        faulty = kind == RESYNC and source in self.bad_sources
        acknowledged = self.streams[target].request(kind, source_faulty=faulty)
        self.result.commands.append(Command(target, kind, self.committed, source, acknowledged))
        if kind == RESYNC:
            self.event("resync", target)
            self.irq(IRQ_RESYNC)
        if not acknowledged:
            self.event("ack_timeout", target)
        return acknowledged

    def _resync(self, target, sources):
        """Resync from the first source, retried once from the second."""
        for source in [s for s in sources if s != target][:2]:
            if self._request(target, RESYNC, source):
                self.streams[target].restore(self.committed_program, rollback=False)
                self._restored(target)
                if self.pending[target]:
                    self.score[target] = 0
                self.live[target] = True
                self.pending[target] = False
                return
        self._retire(target)

    def _restored(self, replica):
        stream = self.streams[replica]
        self.insync[replica] = True
        if stream.restart_delay > self.settings.restart_timeout:
            stream.stuck = True

    def _split(self, code):
        offset = self.write
        self.event("split", offset=offset)
        self.result.records["SPLIT"] = Record(code, 0, offset, self.record_epoch())
        if self.rollback_streak >= self.settings.rollback_limit:
            self._stop(STOP_ROLLBACK_LIMIT, offset)
            return
        self.rollback_streak += 1
        if not self.synchronized:
            self.event("rollback")
            self.irq(IRQ_ROLLBACK)
            self._align()
            return
        self._rollback()

    def _rollback(self, pending=()):
        self.event("rollback")
        self.irq(IRQ_ROLLBACK)
        live = self.live_set()
        for replica in live:
            if self._request(replica, ROLLBACK) and not self.streams[replica].held_ack:
                self.streams[replica].restore(self.committed_program, rollback=True)
                self._restored(replica)
            else:
                # An acknowledge that never falls times out the release phase.
                self._retire(replica)
        for replica in pending:
            self._resync(replica, live)
        self.write = 0
        self.halted = False
        self._check_live()

    # SOFTWARE
    def readmit(self, replica):
        if not self.live[replica] and not self.pending[replica]:
            self.pending[replica] = True

    def restart(self):
        if not self.stopped:
            raise ModelUndefined("restart while running is refused")
        self.stopped = None
        self.result.stopped = None
        self.rollback_streak = 0
        pending = [replica for replica in range(NUM_REPLICAS) if self.pending[replica]]
        if not self.synchronized or not self.live_set():
            for replica in pending:
                self.live[replica] = True
                self.pending[replica] = False
            if self.synchronized:
                self.released = 0
                self.buffer = []
            self.write = 0
            self.halted = False
            self.event("rollback")
            self.irq(IRQ_ROLLBACK)
            self._align()
            self._check_live()
            return
        self._rollback(pending)

    # RUN
    def run_to_commit(self, program_epoch, limit=1_000_000):
        """Vote until the marker of program_epoch has committed, or nothing more happens."""
        for _ in range(limit):
            if self.committed_program is not None and self.committed_program >= program_epoch:
                return True
            if not self.step():
                return False
        raise RuntimeError("model did not settle")

    def run(self, limit=1_000_000):
        for _ in range(limit):
            if not self.step():
                break
        else:
            raise RuntimeError("model did not settle")
        result = self.result
        result.live = tuple(self.live)
        result.insync = tuple(self.insync_set())
        result.pending = tuple(self.pending)
        result.score = tuple(self.score)
        result.synchronized = self.synchronized
        result.halted = self.halted
        result.committed_epoch = self.committed
        result.release_count = self.released
        if self.stopped:
            result.state = STATE_STOPPED
        else:
            result.state = STATE_RUN if self.synchronized else STATE_ALIGN
        return result


def run(program, faults=(), settings=None, **options):
    return Lockstep(program, faults, settings, **options).run()
