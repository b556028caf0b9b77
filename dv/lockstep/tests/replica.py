from uk_ls_model import Token
from uk_ls_model.faults import BAD_SOURCE, ReplicaStream

# HANDSHAKE STATES
RUNNING = "running"
RESTORING = "restoring"
ACKNOWLEDGED = "acknowledged"
REFUSING = "refusing"  # will never acknowledge this request
RESTARTING = "restarting"


class Replica:
    """One replica of the partition as the controller sees it at its ports.

    It sends its program through the shared fault filter, keeps a checkpoint at every
    marker it sends, and answers the four-phase request with a restore and a restart.
    """

    def __init__(self, tb, index, program, faults, gap_cycles, jitter=0.0, jitter_cycles=(1, 4),
                 ack_delay=(2, 6), eager=False):
        self.tb = tb
        self.index = index
        self.program = program
        self.stream = ReplicaStream(index, program, faults)
        self.bad_sources = {fault.replica for fault in faults if fault.kind == BAD_SOURCE}
        self.gap_cycles = gap_cycles
        self.jitter = jitter
        self.jitter_cycles = jitter_cycles
        self.ack_delay = ack_delay
        self.checkpoints = {}  # program epoch -> position after its marker
        self.state = RUNNING
        self.beat = None  # beat on the bus, held until taken
        self.idle = 0  # cycles to stay idle before the next beat
        self.countdown = 0
        self.acknowledge = 0
        self.request_seen = 0
        self.command = None
        self.sent = 0
        self.first_valid = {}  # sent serial -> cycle tvalid rose
        self.commands = []  # (cycle, kind, epoch, source)
        self.halted = False  # a test may hold the replica back
        self.budget = None  # beats the replica may still start, None for no limit
        self.hold_epoch = None  # program epoch the replica waits in front of
        self.hold_position = None  # program position (epoch, offset) the replica waits in front of
        self.eager = eager  # first beat in the cycle acknowledge falls
        self.ack_hold = 0  # extra cycles acknowledge stays high once the request is seen low
        self.ack_hold_left = 0

    # STREAM
    def drive(self, accepted):
        """Called once per edge with the handshake of the beat on the bus; returns the next beat or None."""
        if accepted and self.beat is not None:
            token = self.stream.pop()
            if token.marker and token.last:
                self.checkpoints[self.stream.epoch - 1] = (self.stream.epoch, 0)
            self.sent += 1
            self.beat = None
        if self.beat is not None:
            return self.beat
        if self.state != RUNNING or self.halted or self.budget == 0:
            return None
        if self.hold_epoch is not None and self.position >= (self.hold_epoch, 0):
            return None
        if self.hold_position is not None and self.position >= self.hold_position:
            return None
        if self.idle:
            self.idle -= 1
            return None
        token = self.stream.peek()
        if token == Token.GAP:
            self.stream.pop()
            self.idle = self.gap_cycles
            return None
        if token in (Token.STUCK, Token.END):
            return None
        if self.jitter and self.tb.random.random() < self.jitter:
            self.idle = self.tb.random.randint(*self.jitter_cycles) - 1
            return None
        self.beat = token
        if self.budget is not None:
            self.budget -= 1
        # The first edge that samples the beat is the next one.
        self.first_valid[self.sent] = self.tb.cycle + 1
        return token

    # HANDSHAKE
    def control(self, request, command, epoch, source):
        """Called once per edge with the controller's request; returns acknowledge."""
        if self.state in (RUNNING, RESTARTING) and request and not self.request_seen:
            self.commands.append((self.tb.cycle, command, epoch, source))
            self.command = (command, epoch, source)
            rollback = command == self.tb.command_code("rollback")
            refuse = not self.stream.request("rollback" if rollback else "resync",
                                             source_faulty=not rollback and source in self.bad_sources)
            self.state = REFUSING if refuse else RESTORING
            delay = self.stream.ack_delay
            self.countdown = delay if delay is not None else self.tb.random.randint(*self.ack_delay)
        elif self.state == RESTORING:
            self.countdown -= 1
            # A resync copies the source's state, which it cannot do while the source is
            # itself restoring.
            source = self.tb.replicas[self.command[2] % len(self.tb.replicas)]
            copying = self.command[0] != self.tb.command_code("rollback")
            if self.countdown <= 0 and not (copying and source.state in (RESTORING, ACKNOWLEDGED)):
                self._restore()
                self.acknowledge = 1
                self.ack_hold_left = self.ack_hold
                self.state = ACKNOWLEDGED
        elif self.state == ACKNOWLEDGED:
            if not request and not self.stream.held_ack and self.ack_hold_left:
                self.ack_hold_left -= 1
            elif not request and not self.stream.held_ack:
                self.acknowledge = 0
                self.countdown = self.stream.restart_delay
                self.state = RUNNING if self.eager and not self.countdown else RESTARTING
        elif self.state == RESTARTING:
            self.countdown -= 1
            if self.countdown <= 0:
                self.state = RUNNING
        elif self.state == REFUSING:
            if not request:
                self.state = RUNNING
        self.request_seen = request
        return self.acknowledge

    def _restore(self):
        command, epoch, source = self.command
        rollback = command == self.tb.command_code("rollback")
        owner = self if rollback else self.tb.replicas[source % len(self.tb.replicas)]
        program_epoch = self.program.program_epoch(epoch, near=self.stream.epoch)
        if self.beat is not None:
            self.tb.error(f"replica {self.index}: beat still not taken at its restore")
        if program_epoch not in owner.checkpoints:
            self.tb.error(f"replica {self.index}: {'rollback' if rollback else 'resync'} to epoch {epoch}, "
                          f"which replica {owner.index} has no checkpoint of")
            program_epoch = max(owner.checkpoints, default=-1)
        self.beat = None
        self.idle = 0
        self.stream.restore(program_epoch, rollback)
        self.checkpoints = {number: position for number, position in owner.checkpoints.items()
                            if number <= program_epoch}

    @property
    def position(self):
        return (self.stream.epoch, self.stream.offset)
