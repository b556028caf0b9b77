from collections import Counter, defaultdict, deque
from dataclasses import dataclass, field

from . import header as hdr
from . import routing

MAX_PAYLOAD_BEATS = 16


@dataclass
class Packet:
    source: int
    dest: int
    payload: list
    tuser: int = 0
    ident: int = 0


@dataclass
class Outcome:
    delivery: frozenset = frozenset()
    multicast: bool = False
    status: int = 0  # ingress status code, 0 for none
    error_allowed: frozenset = frozenset()  # ports that may see an error-flagged copy
    given_up: frozenset = frozenset()  # multicast members reported with code 5 instead


def expected_outcome(config, packet):
    source, dest = packet.source, packet.dest
    if len(packet.payload) > MAX_PAYLOAD_BEATS:
        # The head may already be near the egress, so a flagged partial copy is legal, at
        # every member of a multicast tree.
        reached = {dest}
        if packet.tuser:
            reached |= routing.multicast_members(config, source, dest, packet.tuser)
        return Outcome(status=hdr.STATUS_OVERLENGTH, error_allowed=frozenset(reached))
    if not config.same_partition(source, dest):
        return Outcome(status=hdr.STATUS_OUTSIDE)
    if packet.tuser == 0:
        if not routing.pair_reachable(config, source, dest):
            return Outcome(status=hdr.STATUS_UNREACHABLE)
        return Outcome(delivery=frozenset({dest}))
    if not routing.pair_reachable(config, source, dest):
        return Outcome(status=hdr.STATUS_UNREACHABLE)
    # The reachable members get the packet. A member without a path, read here as one
    # whose pair with the source is unreachable, is given up and reported with code 5.
    members = routing.multicast_members(config, source, dest, packet.tuser)
    cut = frozenset(q for q in members if not routing.pair_reachable(config, source, q))
    return Outcome(delivery=members - cut, multicast=True, given_up=cut)


@dataclass
class Record:
    packet: Packet
    outcome: Outcome
    ingress_cycle: int = None
    delivered: dict = field(default_factory=dict)  # port -> egress cycle of the first beat
    status_allowed: set = field(default_factory=set)  # codes that may end it instead of delivery
    reported: int = 0  # status code it was ended with
    reported_cycle: int = None
    given_up: set = field(default_factory=set)  # multicast members ended by their own code-5 report


class Scoreboard:
    """Exactly-once, in-order delivery per pair, refusals, and nothing unexpected."""

    def __init__(self, config, log=None):
        self.config = config
        self.log = log
        self.records = []
        self.pending = defaultdict(deque)  # (source, dest) -> records in ingress order
        self.refusals = defaultdict(deque)  # source -> records expecting a status report
        self.member_reports = defaultdict(deque)  # (source, member) -> multicasts giving it up
        self.errors = []
        self.errored_copies = []
        self.good_copies = 0
        self.status_reports = 0
        self.late_copies = 0
        self.allow_error_copies = False  # set while a test corrupts flits in the fabric
        self.uncertain = {}  # (source, dest) -> codes that may end a packet submitted now
        self.cover = Counter()

    def error(self, text):
        self.errors.append(text)
        if self.log:
            self.log.error(text)

    # INGRESS SIDE
    def submit(self, packet, cycle=None):
        """Register a packet when its first beat is offered."""
        outcome = expected_outcome(self.config, packet)
        record = Record(packet, outcome, ingress_cycle=cycle)
        for port in outcome.delivery:
            record.status_allowed.update(self.uncertain.get((packet.source, port), ()))
        if outcome.multicast:
            self.cover[f"multicast of {len(outcome.delivery)}"] += 1
        elif outcome.delivery:
            self.cover[f"unicast on {routing.select_path(self.config, packet.source, packet.dest)} path"] += 1
        self.records.append(record)
        for port in sorted(outcome.delivery):
            self.pending[(packet.source, port)].append(record)
        if outcome.status:
            self.refusals[packet.source].append(record)
        for port in sorted(outcome.given_up):
            self.member_reports[(packet.source, port)].append(record)
        return record

    # EGRESS SIDE
    def egress(self, port, source, payload, multicast, error, cycle=None):
        if error:
            self.errored_copies.append((port, source, cycle))
            if not self.allow_error_copies and not self._error_allowed(port, source, payload):
                self.error(f"egress {port}: unexpected error-flagged packet from {source}")
            return
        queue = self.pending[(source, port)]
        if queue and queue[0].packet.payload == payload:
            record = queue.popleft()
            record.delivered[port] = cycle
            self.good_copies += 1
            if record.outcome.multicast != multicast:
                self.error(
                    f"egress {port}: packet {record.packet.ident} from {source} has multicast bit "
                    f"{int(multicast)}, expected {int(record.outcome.multicast)}"
                )
            return
        for record in queue:
            if record.packet.payload == payload:
                self.error(
                    f"egress {port}: packet {record.packet.ident} from {source} overtook "
                    f"packet {queue[0].packet.ident}"
                )
                queue.remove(record)
                record.delivered[port] = cycle
                return
        for record in self.records:
            if record.packet.source == source and record.packet.payload == payload:
                # A reported packet may still arrive once, from a copy sent before the report,
                # and so may a member given up for want of a path whose data path is clean.
                reported = record.reported or port in record.given_up | record.outcome.given_up
                members = record.outcome.delivery | record.outcome.given_up
                if reported and port in members and port not in record.delivered:
                    record.delivered[port] = cycle
                    self.late_copies += 1
                    self.cover["reported packet delivered later"] += 1
                    return
                if port in record.delivered:
                    self.error(f"egress {port}: packet {record.packet.ident} from {source} duplicated")
                else:
                    self.error(
                        f"egress {port}: packet {record.packet.ident} from {source} outside its "
                        f"delivery set {sorted(record.outcome.delivery)}"
                    )
                return
        self.error(f"egress {port}: packet from {source} of {len(payload)} beats matches nothing sent")

    def _error_allowed(self, port, source, payload):
        for record in self.records:
            if record.packet.source == source and port in record.outcome.error_allowed:
                return True
        return False

    def status(self, source, code, dest, cycle=None):
        self.status_reports += 1
        self.cover[f"status code {code}"] += 1
        expected_members = self.member_reports.get((source, dest))
        if code == hdr.STATUS_DROPPED and expected_members:
            record = expected_members.popleft()
            record.given_up.add(dest)
            self.cover["multicast member without a path given up"] += 1
            return
        queue = self.refusals[source]
        if queue and queue[0].outcome.status == code and queue[0].packet.dest == dest:
            queue.popleft()
            return
        record = self._reportable(source, dest, code)
        if record is not None:
            self._end_by_report(record, code, cycle, dest)
            return
        if not queue:
            self.error(f"ingress {source}: unexpected status code {code} for dest {dest}")
            return
        record = queue.popleft()
        expected = record.outcome.status
        if code != expected or dest != record.packet.dest:
            self.error(
                f"ingress {source}: status code {code} dest {dest}, expected code {expected} "
                f"dest {record.packet.dest} (packet {record.packet.ident})"
            )

    def allow_status(self, record, *codes):
        """Let a status report of one of these codes end a record in place of its delivery."""
        record.status_allowed.update(codes)

    def allow_status_for_pairs(self, pairs, *codes):
        """Every record still pending on one of these pairs may end with a report."""
        count = 0
        for pair in pairs:
            for record in self.pending.get(pair, ()):
                record.status_allowed.update(codes)
                count += 1
        return count

    def _reportable(self, source, dest, code):
        """The oldest record of the pair that the report may end, preferring one that is still
        waiting for its delivery at dest over one already delivered there (whose
        acknowledgment the source may have lost)."""
        delivered = None
        for record in self.records:
            packet = record.packet
            if packet.source != source or record.reported or code not in record.status_allowed:
                continue
            if self._member_report(record, code) and dest in record.given_up:
                continue
            if packet.dest == dest or dest in record.outcome.delivery:
                if record in self.pending.get((source, dest), ()):
                    return record
                if delivered is None:
                    delivered = record
        return delivered

    @staticmethod
    def _member_report(record, code):
        # Each member of a multicast that is given up is reported on its own, with its port.
        return record.outcome.multicast and code == hdr.STATUS_DROPPED

    def _end_by_report(self, record, code, cycle, dest):
        if self._member_report(record, code):
            record.given_up.add(dest)
            self.cover["multicast member given up"] += 1
            queue = self.pending.get((record.packet.source, dest))
            if queue and record in queue:
                queue.remove(record)
            return
        record.reported = code
        record.reported_cycle = cycle
        self.cover[f"packet ended by status code {code}"] += 1
        for port in record.outcome.delivery:
            queue = self.pending.get((record.packet.source, port))
            if queue and record in queue:
                queue.remove(record)

    # END OF TEST
    def missing(self):
        lost = [(pair, len(queue)) for pair, queue in self.pending.items() if queue]
        unreported = [(source, len(queue)) for source, queue in self.refusals.items() if queue]
        unreported += [(pair, len(queue)) for pair, queue in self.member_reports.items() if queue]
        return lost, unreported

    def drained(self):
        return not any(self.pending.values()) and not any(self.refusals.values()) and not any(
            self.member_reports.values())

    def expected_copies(self):
        return sum(len(record.outcome.delivery) for record in self.records)

    def forget_all(self):
        """Drop every expectation, as a reset does."""
        self.pending.clear()
        self.refusals.clear()
        self.member_reports.clear()
        self.records = []
