from collections import Counter
from dataclasses import dataclass

from .stream import MAX_PACKET_BEATS, Beat

# FAULT KINDS
CORRUPT_BEAT = "corrupt_beat"
CORRUPT_MARKER = "corrupt_marker"
MISSING_BEAT = "missing_beat"
EXTRA_BEAT = "extra_beat"
EXTRA_MARKER = "extra_marker"  # a copy of the previous epoch's marker before the beat
STALL = "stall"  # stops before the beat until the next request
FRAMING = "framing"  # the beat turns into a marker without last
NO_ACK = "no_ack"  # never acknowledges the request
BAD_SOURCE = "bad_source"  # a resync from this replica never completes at its target
SLOW_RESTART = "slow_restart"  # first beat after the restore comes late
SLOW_ACK = "slow_ack"  # acknowledges the request after `delay` cycles
HELD_ACK = "held_ack"  # acknowledges the request and never lowers acknowledge again
LATE_MARKER = "late_marker"  # first head at an alignment comes `delay` timer cycles after the others'

STREAM_KINDS = (CORRUPT_BEAT, CORRUPT_MARKER, MISSING_BEAT, EXTRA_BEAT, EXTRA_MARKER, STALL, FRAMING, LATE_MARKER)
COMMAND_KINDS = (NO_ACK, SLOW_RESTART, SLOW_ACK, HELD_ACK)
ALL_KINDS = STREAM_KINDS + COMMAND_KINDS + (BAD_SOURCE,)


@dataclass(frozen=True)
class Fault:
    """One fault of one replica.

    Stream faults sit at a program position (epoch, offset; a corrupted or late marker
    ignores the offset) and hit in one attempt at that epoch, or in every attempt when
    attempt is None.
    The attempt is the number of rollbacks the replica has acknowledged to the checkpoint
    just before the epoch, so a rollback clears a fault of the epoch it re-executes while a
    resync, or a pass the ingress discarded, does not. Command faults hit the replica's
    request number `request` (counted from 0, every rollback and resync). A slow restart
    delays the first beat after that request's restore by `delay` cycles. A late marker is
    the replica's first head at an alignment, `delay` timer cycles after another replica's.
    """

    replica: int
    kind: str
    epoch: int = 0
    offset: int = 0
    attempt: int = 0
    request: int = 0
    value: int = 1  # XOR mask of a corruption, data of an extra beat
    field: str = "data"  # field a corrupted beat or marker has the mask applied to
    delay: int = 0

    def hits(self, epoch, offset, attempt):
        if self.attempt is not None and self.attempt != attempt:
            return False
        if self.kind in (CORRUPT_MARKER, LATE_MARKER):
            return self.epoch == epoch
        return (self.epoch, self.offset) == (epoch, offset)


# TOKENS PRESENTED BY A REPLICA
class Token:
    GAP = "gap"  # idle long enough for a waiting peer to time out, on every healthy replica
    STUCK = "stuck"  # no beat until the next request
    END = "end"  # program finished


class ReplicaStream:
    """What one replica presents to the voter, position by position, with its faults applied."""

    def __init__(self, index, program, faults=(), position=(0, 0), attempts=None):
        self.index = index
        self.program = program
        self.faults = [fault for fault in faults if fault.replica == index]
        self.attempts = Counter(attempts or {})  # program epoch -> rollbacks to just before it
        self.requests = 0
        self.restart_delay = 0
        self.ack_delay = None
        self.held_ack = False
        self.seek(position)

    def seek(self, position):
        self.epoch, self.offset = position
        self.pending = None
        self.stuck = False
        self.gap_taken = set()
        self.extra_taken = set()
        self.pending_extra = None
        self.in_packet = False
        self.packet_beats = 0

    def restart_framing(self):
        self.in_packet = False
        self.packet_beats = 0

    def _framed(self, beat):
        """The beat as the ingress pushes it, with its framing check."""
        if beat.marker:
            bad = not beat.last or self.in_packet
        else:
            bad = self.packet_beats + 1 > MAX_PACKET_BEATS
        return beat.flagged() if bad else beat

    def _faults(self, kind, epoch, offset):
        return [fault for fault in self.faults
                if fault.kind == kind and fault.hits(epoch, offset, self.attempts[epoch])]

    def peek(self):
        if self.pending is not None:
            return self.pending
        if self.stuck:
            return Token.STUCK
        while True:
            if self.epoch >= self.program.epochs:
                return Token.END
            items = self.program.epoch(self.epoch)
            position = (self.epoch, self.offset)
            extra = self._faults(EXTRA_BEAT, *position)
            if extra and position not in self.extra_taken:
                self.pending = self._framed(Beat(extra[0].value & 0xFFFFFFFF, 1, 0, 0, 0))
                self.pending_extra = position
                return self.pending
            if self._faults(EXTRA_MARKER, *position) and position not in self.extra_taken:
                self.pending = self._framed(self.program.epoch(self.epoch - 1)[-1])
                self.pending_extra = position
                return self.pending
            if position in self.program.long_gaps and position not in self.gap_taken:
                self.pending = Token.GAP
                return self.pending
            if self._faults(STALL, *position):
                self.stuck = True
                return Token.STUCK
            beat = items[self.offset]
            if not beat.marker and self._faults(MISSING_BEAT, *position):
                self.offset += 1
                continue
            if beat.marker:
                for fault in self._faults(CORRUPT_MARKER, self.epoch, 0):
                    beat = beat.corrupted(fault.value, fault.field)
            else:
                for fault in self._faults(CORRUPT_BEAT, *position):
                    beat = beat.corrupted(fault.value, fault.field)
                if self._faults(FRAMING, *position):
                    beat = Beat(beat.data, 0, beat.dest, beat.user, 1)
            self.pending = self._framed(beat)
            return self.pending

    def pop(self):
        token = self.peek()
        position = (self.epoch, self.offset)
        self.pending = None
        if token in (Token.STUCK, Token.END):
            raise ValueError(f"replica {self.index}: pop with no beat ({token})")
        if token == Token.GAP:
            self.gap_taken.add(position)
            self.pending_extra = None
            return token
        self._count(token)
        if self.pending_extra == position:
            self.extra_taken.add(position)
        else:
            self.offset += 1
            if self.offset >= len(self.program.epoch(self.epoch)):
                self.epoch, self.offset = self.epoch + 1, 0
        self.pending_extra = None
        return token

    def _count(self, beat):
        if beat.framing or beat.marker:
            self.restart_framing()
        else:
            self.packet_beats = 0 if beat.last else self.packet_beats + 1
            self.in_packet = not beat.last

    def skip_to_marker(self):
        """Discard up to the next marker, as an ingress does after reset; stops on a stall."""
        while True:
            token = self.peek()
            if token in (Token.STUCK, Token.END):
                return
            if token == Token.GAP or not token.marker or not token.last:
                self.pop()
                continue
            # The framing state restarts while the ingress is unaligned.
            self.restart_framing()
            self.pending = None
            return

    # HANDSHAKE
    def request(self, kind, source_faulty=False):
        """Returns True when the replica will acknowledge this request in time."""
        number = self.requests
        self.requests += 1
        if any(fault.kind == NO_ACK and fault.request == number for fault in self.faults):
            return False
        if source_faulty:
            return False
        delays = [fault.delay for fault in self.faults if fault.kind == SLOW_RESTART and fault.request == number]
        self.restart_delay = max(delays, default=0)
        delays = [fault.delay for fault in self.faults if fault.kind == SLOW_ACK and fault.request == number]
        self.ack_delay = max(delays) if delays else None
        self.held_ack = any(fault.kind == HELD_ACK and fault.request == number for fault in self.faults)
        return True

    def marker_delay(self):
        """Timer cycles by which the marker at the current position comes late at an alignment."""
        return max((fault.delay for fault in self._faults(LATE_MARKER, self.epoch, 0)), default=0)

    def restore(self, program_epoch, rollback):
        if rollback:
            self.attempts[program_epoch + 1] += 1
        self.seek(self.program.position_after(program_epoch))
