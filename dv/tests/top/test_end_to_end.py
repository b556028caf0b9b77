import cocotb

from faults import (
    FLIT_HEAD,
    FLIT_VC,
    Faults,
    HeadLog,
    Probe,
    Tamper,
    bit,
    commit_quietly,
    configure,
    fault_setup,
    flit_data,
    is_valid,
    with_data,
)
from tb import TEST_TIMEOUT_US, field, setup, unsigned
from uk_model import Header, Label, ack_crc6, multicast_members, pair_reachable, unicast_copy_members
from uk_model.header import STATUS_DROPPED, STATUS_OUTSIDE, STATUS_OVERLENGTH, STATUS_UNDELIVERABLE, STATUS_UNREACHABLE

STAGE_M = 6
SEQ_MASK = 0xF  # unicast numbers are the low four bits
MAX_OUTSTANDING = 4
LONG_WATCHDOG = 4000  # above every consumer stall below
IRQ_STATUS_REPORT = 5
SPLIT = [0x1F] * 64  # 0-31 and 32-63
ACK_CRC_BIT = 12  # lowest bit of the CRC-6 field of an acknowledgment header
ACK_SEQ_BIT = 2  # lowest bit of seq, covered by the CRC-6
COPY_MARK = 0x40  # top seq bit, a multicast copy sent in the unicast space


# LINK LOGS
class AckLog:
    """Acknowledgments that reach a port on its ejection link (stage-0 output link `port`)."""

    def __init__(self, tb, port):
        self.entries = []
        self.listeners = []
        self.probe = Probe(tb, {port: tb.link_flit(0, port)}, self._watch)

    def _watch(self, key, value, cycle):
        if is_valid(value) and bit(value, FLIT_HEAD) and bit(value, FLIT_VC):
            word = flit_data(value)
            self.entries.append((cycle, word))
            for listener in self.listeners:
                listener(cycle, Header.decode(word))

    def stop(self):
        self.probe.stop()


class OutstandingCount:
    """Unicast packets of one source sent on its injection link and not yet acknowledged.

    An acknowledgment is counted where it enters the source's receiver, a few cycles before
    the source frees the slot, so this count never exceeds the source's own.
    """

    def __init__(self, heads, acks):
        self.open = []  # (dest, seq) in send order
        self.peak = 0
        self.violations = []
        heads.listeners.append(self._sent)
        acks.listeners.append(self._acknowledged)

    def _sent(self, cycle, header):
        if header.retransmit or header.multicast_space:
            return
        if len(self.open) >= MAX_OUTSTANDING:
            self.violations.append(
                f"cycle {cycle}: new packet to {header.dest} sent with {len(self.open)} unacknowledged {self.open}"
            )
        self.open.append((header.dest, header.seq & SEQ_MASK))
        self.peak = max(self.peak, len(self.open))

    def _acknowledged(self, cycle, header):
        if header.multicast_space:
            return
        number = header.seq & SEQ_MASK
        self.open = [(dest, seq) for dest, seq in self.open
                     if dest != header.source or (number - seq) % 16 >= MAX_OUTSTANDING]


async def wait_until(tb, condition, limit, what):
    start = tb.cycle
    while not condition():
        assert tb.cycle - start <= limit, f"cycle watchdog: {what} not seen after {limit} cycles"
        await tb.cycles(1)


def reports(tb, port=None):
    return [(cycle, source, code, dest) for cycle, source, code, dest in tb.status_events
            if port is None or source == port]


# ACKNOWLEDGMENT CRC-6
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ack_bad_crc_discarded(dut):
    """Acknowledgments whose CRC-6 fails are dropped, and a resend delivers the packets once."""
    tb = await fault_setup(dut, seed=801)
    source, dest = 0, 1
    timeout = 150
    await configure(tb, timeout=timeout)
    heads = HeadLog(tb, source)
    seen = []
    corrupted = []

    # Every acknowledgment from 1 to 0 before the first resend gets one bit flipped, in the
    # CRC field or in seq, with the data parity rebuilt, so only the CRC-6 is wrong.
    def corrupt(value, cycle):
        if not (is_valid(value) and bit(value, FLIT_HEAD) and bit(value, FLIT_VC)):
            return None
        word = flit_data(value)
        header = Header.decode(word)
        if header.source != dest or header.dest != source:
            return None
        seen.append(word)
        if heads.resent(dest):
            return None
        flip = ACK_CRC_BIT if len(corrupted) % 2 == 0 else ACK_SEQ_BIT
        bad = word ^ 1 << flip
        corrupted.append((cycle, bad))
        return with_data(value, bad)

    tamper = Tamper(tb, 0, source, "flit", corrupt, name="ack crc")
    frames = [tb.random_packet(source, dest, beats=2) for _ in range(3)]
    await wait_until(tb, lambda: heads.resent(dest), 4 * timeout, "a resend after the corrupted acknowledgments")
    await tb.drain(limit=2000)
    tamper.stop()

    assert corrupted, "no acknowledgment was corrupted"
    for _, word in corrupted:
        assert ack_crc6(word) != Header.decode(word).bcast, f"corrupted acknowledgment {word:#010x} still has a good CRC-6"
    wrong = [word for word in seen if ack_crc6(word) != Header.decode(word).bcast]
    assert not wrong, f"acknowledgments sent with a CRC-6 unlike the model's: {[hex(word) for word in wrong]}"
    first_resend = heads.resent(dest)[0][0]
    assert first_resend - frames[0].record.ingress_cycle >= timeout, "resend too early to be a timer expiry"
    assert not tb.status_events, f"status reports {tb.status_events}"
    assert all(dest in frame.record.delivered for frame in frames)

    after = [tb.random_packet(source, dest, beats=2) for _ in range(2)]
    await tb.drain(limit=1000)
    assert all(dest in frame.record.delivered for frame in after)
    assert not tb.status_events, f"status reports {tb.status_events}"
    tb.log.info(f"{len(corrupted)} acknowledgments corrupted, {len(heads.resent(dest))} resent heads, "
                f"first resend {first_resend - corrupted[0][0]} cycles after the first corrupted acknowledgment")
    heads.stop()


# OUTSTANDING LIMIT
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_four_outstanding_per_source(dut):
    """A source with four packets unacknowledged sends no fifth, to any destination."""
    tb = await fault_setup(dut, seed=802)
    await configure(tb, watchdog=LONG_WATCHDOG)
    source, slow, fast = 0, 1, 2
    heads = HeadLog(tb, source)
    acks = AckLog(tb, source)
    count = OutstandingCount(heads, acks)

    # Two-beat packets: the first beat waits in the stalled egress register, so the last
    # never reaches it and no acknowledgment is made.
    tb.egress_hold = 1 << slow
    to_slow = [tb.random_packet(source, slow, beats=2) for _ in range(6)]
    to_fast = [tb.random_packet(source, fast, beats=2) for _ in range(2)]
    await tb.cycles(400)
    sent = heads.new()
    assert len(sent) == MAX_OUTSTANDING, f"{len(sent)} packets sent into the fabric while the consumer stalled"
    assert all(header.dest == slow for _, header in sent)
    assert not acks.entries, f"acknowledgments from a stalled consumer: {acks.entries}"
    assert not count.violations, count.violations[0]
    egress_valid = unsigned(dut.rx_tile_tvalid_o) >> slow & 1
    assert egress_valid, "no beat waiting at the stalled egress"

    tb.egress_hold = 0
    await tb.drain(limit=3000)
    assert not count.violations, count.violations[0]
    assert count.peak == MAX_OUTSTANDING
    for frame in to_slow + to_fast:
        assert frame.record.delivered, f"packet {frame.ident} not delivered"
    assert not tb.status_events, f"status reports {tb.status_events}"
    tb.log.info(f"{len(heads.new())} packets sent, peak outstanding {count.peak}, {len(acks.entries)} acknowledgments")
    heads.stop()
    acks.stop()


# STATUS PORT
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_status_reports_of_many_ports(dut):
    """Refusals at sixteen ingress ports in one cycle are each reported once at their own port."""
    tb = await setup(dut, seed=803)
    await tb.set_partitions(SPLIT)
    ports = range(16)
    for port in ports:
        tb.send(port, 32 + port, [port])
        tb.send(port, 48 + port, [port, port])
    await wait_until(tb, lambda: len(tb.status_events) >= 2 * len(ports), 500, "32 refusals")
    await tb.drain(limit=200)
    for port in ports:
        seen = sorted((code, dest) for _, source, code, dest in reports(tb, port))
        assert seen == [(STATUS_OUTSIDE, 32 + port), (STATUS_OUTSIDE, 48 + port)], f"port {port}: {seen}"
        count = await tb.read(f"STATUS_COUNT{port}")
        assert count == 2, f"STATUS_COUNT{port} {count:#x}"
    assert len(tb.status_events) == 2 * len(ports)
    assert (await tb.read("IRQ_STATUS")) >> IRQ_STATUS_REPORT & 1
    cycles = sorted({cycle for cycle, *_ in reports(tb)})
    tb.log.info(f"report cycles {cycles}")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_status_reports_of_one_port(dut):
    """Drops and refusals of one source after one fault commit are reported one per cycle, none lost."""
    tb = await fault_setup(dut, seed=804)
    faults = Faults(tb)
    source = 0
    dests = (1, 2, 3, 4)

    # The first copy of each packet is lost on the injection link, so all four stay outstanding.
    def first_copies(header, cycle):
        return not header.ack and header.source == source and header.dest in dests and not header.retransmit

    drop = faults.drop_worms(STAGE_M, source, first_copies, count=len(dests))
    frames = [tb.random_packet(source, dest, beats=2) for dest in dests]
    await tb.cycles(60)
    assert sorted(header.dest for _, header in drop.state["dropped"]) == list(dests), drop.state["dropped"]
    for frame in frames:
        tb.board.allow_status(frame.record, STATUS_DROPPED)

    # Stage-m box 0 out and a label on stage-3 link 0 cut 0 from ports 1 to 7 in one bump.
    # Three packets to 5, 6 and 7 wait for a slot, so their refusals meet the drops.
    commit = tb.cycle
    await commit_quietly(tb, labels=[Label(stage=3, link=0)], stagem_box_fault=1)
    refused = (5, 6, 7)
    for dest in refused:
        tb.send(source, dest, [dest])
    assert not any(pair_reachable(tb.config, source, dest) for dest in dests + refused)
    total = len(dests) + len(refused)
    await wait_until(tb, lambda: len(tb.status_events) >= total, 1000, "seven reports")
    await tb.cycles(20)
    seen = sorted((port, code, dest) for _, port, code, dest in tb.status_events)
    expected = [(source, STATUS_DROPPED, dest) for dest in dests] + [(source, STATUS_UNREACHABLE, dest) for dest in refused]
    assert seen == sorted(expected), f"reports {tb.status_events}"
    cycles = [cycle for cycle, *_ in tb.status_events]
    assert len(set(cycles)) == len(cycles)
    count = await tb.read(f"STATUS_COUNT{source}")
    assert count == len(dests) << 16 | len(refused), f"STATUS_COUNT{source} {count:#x}"
    assert (await tb.read("IRQ_STATUS")) >> IRQ_STATUS_REPORT & 1
    tb.log.info("reports after the commit: " + ", ".join(
        f"{cycle - commit} code {code} dest {dest}" for cycle, _, code, dest in tb.status_events))

    await tb.commit_faults(settle=100)
    after = [tb.random_packet(source, dest, beats=2) for dest in dests]
    await tb.drain(limit=1000)
    assert all(dest in frame.record.delivered for frame, dest in zip(after, dests))
    assert len(tb.status_events) == total


async def undeliverable_round(tb, source, dest, overlength_at=None, overlength_dest=40):
    """One packet whose every copy is lost ends with code 4. With overlength_at, a 17-beat
    packet is offered that many cycles after it. Returns the lost packet and the round's reports."""
    first = len(tb.status_events)
    frame = tb.random_packet(source, dest, beats=2)
    await wait_until(tb, lambda: frame.record is not None, 100, "the first beat")
    tb.board.allow_status(frame.record, STATUS_UNDELIVERABLE)
    expected = 1
    if overlength_at is not None:
        await tb.cycles(overlength_at - 1)
        tb.send(source, overlength_dest, list(range(17)))
        expected += 1
    await wait_until(tb, lambda: len(tb.status_events) >= first + expected, 2000, f"{expected} reports")
    await tb.drain(limit=500)
    return frame, tb.status_events[first:]


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_status_reports_meet_at_one_port(dut):
    """An overlength report aimed at the cycle of a retry-limit report is serialized with it."""
    tb = await fault_setup(dut, seed=806)
    faults = Faults(tb)
    source, dest = 0, 1
    timeout = 100
    await configure(tb, timeout=timeout, retry=1)
    for link in (source, source ^ 1):
        faults.drop_worms(STAGE_M, link, lambda header, cycle: not header.ack and header.source == source
                          and header.dest == dest)

    # Calibration: the code-4 report after the lost packet's offer, the code-3 report after its own.
    frame, events = await undeliverable_round(tb, source, dest)
    assert [(port, code, reported) for _, port, code, reported in events] == [(source, STATUS_UNDELIVERABLE, dest)]
    undeliverable = events[0][0] - frame.record.ingress_cycle
    overlength = tb.send(source, 40, list(range(17)))
    await wait_until(tb, lambda: overlength.record is not None and tb.status_events[-1][2] == STATUS_OVERLENGTH,
                     500, "the overlength report")
    latency = tb.status_events[-1][0] - overlength.record.ingress_cycle
    await tb.drain(limit=500)
    tb.log.info(f"code 4 reported {undeliverable} cycles after the offer, code 3 {latency} after its offer")

    # The overlength report is aimed one cycle before, at and one cycle after the code-4 report.
    moved = 0
    for shift in (-1, 0, 1):
        frame, events = await undeliverable_round(tb, source, dest, overlength_at=undeliverable - latency + shift)
        seen = sorted((port, code, reported) for _, port, code, reported in events)
        assert seen == [(source, STATUS_OVERLENGTH, 40), (source, STATUS_UNDELIVERABLE, dest)], (
            f"shift {shift}: reports {events}")
        assert events[0][0] != events[1][0], f"shift {shift}: two reports in one cycle {events}"
        times = {code: cycle - frame.record.ingress_cycle for cycle, _, code, _ in events}
        if times != {STATUS_UNDELIVERABLE: undeliverable, STATUS_OVERLENGTH: undeliverable + shift}:
            moved += 1
        tb.log.info(f"shift {shift}: code 4 after {times[STATUS_UNDELIVERABLE]}, code 3 after {times[STATUS_OVERLENGTH]}")
    await faults.stop_all()
    after = tb.random_packet(source, dest, beats=2)
    await tb.drain(limit=1000)
    assert dest in after.record.delivered
    count = await tb.read(f"STATUS_COUNT{source}")
    assert count == 8 << 16, f"STATUS_COUNT{source} {count:#x}"
    tb.log.info(f"{moved} of 3 rounds moved a report from its calibrated cycle")
    assert moved, "no round made the two reports due in one cycle"


# LATE DELIVERY AFTER A RETRY-LIMIT REPORT
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_undeliverable_then_late_delivery(dut):
    """A consumer stalled past the retry limit sees a code-4 report and then the packet."""
    tb = await fault_setup(dut, seed=805)
    source, dest = 0, 1
    timeout = 100
    limit = await tb.read("RETRY_LIMIT_ACTIVE")
    assert limit == tb.registers["RETRY_LIMIT"].reset == 4
    await configure(tb, watchdog=LONG_WATCHDOG, timeout=timeout)
    heads = HeadLog(tb, source)
    tb.egress_hold = 1 << dest
    frame = tb.random_packet(source, dest, beats=4)
    await wait_until(tb, lambda: frame.record is not None, 100, "the first beat")
    tb.board.allow_status(frame.record, STATUS_UNDELIVERABLE)
    await wait_until(tb, lambda: tb.status_events, 12 * timeout, "a code-4 report")
    report_cycle, port, code, reported_dest = tb.status_events[0]
    assert (port, code, reported_dest) == (source, STATUS_UNDELIVERABLE, dest), tb.status_events
    assert report_cycle - frame.record.ingress_cycle >= (limit + 1) * timeout, (
        f"reported {report_cycle - frame.record.ingress_cycle} cycles after ingress, "
        f"before {limit} resends and a fifth expiry"
    )
    sent = [(cycle, header) for cycle, header in heads.entries if header.dest == dest]
    number = sent[0][1].seq
    resent = [cycle for cycle, header in sent if header.retransmit and header.seq == number]
    assert 1 <= len(resent) <= limit and all(cycle < report_cycle for cycle in resent), (
        f"{len(resent)} resends before the report at {report_cycle}: {resent}")

    # The first beat waits at the egress unchanged, so the packet must still come out.
    await tb.cycles(timeout)
    valid = unsigned(dut.rx_tile_tvalid_o) >> dest & 1
    word = field(unsigned(dut.rx_tile_tdata_o), dest, 32)
    assert valid and word == frame.tdata[0], f"egress {dest}: valid {valid} word {word:#x}"
    assert dest not in frame.record.delivered
    tb.egress_hold = 0
    released = tb.cycle
    after = [tb.random_packet(source, dest, beats=2) for _ in range(2)]
    await tb.drain(limit=2000)
    assert dest in frame.record.delivered, "packet not delivered after its report"
    assert tb.board.late_copies == 1
    assert all(dest in packet.record.delivered for packet in after)
    assert len(tb.status_events) == 1, tb.status_events
    later = [cycle for cycle, header in heads.entries if header.dest == dest and header.seq == number and cycle > report_cycle]
    assert not later, f"the reported packet was sent again at {later}"
    tb.log.info(f"reported {report_cycle - frame.record.ingress_cycle} cycles after ingress after {len(resent)} "
                f"resends, consumer released {released - report_cycle} cycles after the report")
    heads.stop()


# MULTICAST AT THE RETRY LIMIT
def multicast_copies(entries, members, number=None):
    """Copies of a multicast sent to single members in the multicast space, by member."""
    copies = {member: [] for member in members}
    for cycle, header in entries:
        if header.multicast_space and not header.bcast and header.dest in copies:
            if number is None or header.seq == number:
                copies[header.dest].append((cycle, header))
    return copies


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_multicast_undeliverable_reported_once(dut):
    """A multicast that reaches the retry limit with two of four members silent is reported
    once, with code 4 and its tdest, and the next multicast resynchronizes the silent ones."""
    tb = await fault_setup(dut, seed=807)
    faults = Faults(tb)
    source, base, mask = 0, 4, 0b000011
    members = (4, 5, 6, 7)
    silent = (6, 7)
    timeout, limit = 150, 1
    await configure(tb, timeout=timeout, retry=limit)
    assert multicast_members(tb.config, source, base, mask) == frozenset(members)
    assert not unicast_copy_members(tb.config, source, base, mask)
    heads = HeadLog(tb, source)

    # Every acknowledgment of 6 and 7 to port 0 is lost on their injection links, so the
    # two stay pending while 4 and 5 acknowledge the tree.
    def silent_acks(header, cycle):
        return header.ack and header.source in silent and header.dest == source

    drops = [faults.drop_worms(STAGE_M, link, silent_acks, vc=1) for link in silent]
    first = tb.random_packet(source, base, beats=3, tuser=mask)
    await wait_until(tb, lambda: first.record is not None, 100, "the first beat")
    tb.board.allow_status(first.record, STATUS_UNDELIVERABLE)
    await wait_until(tb, lambda: tb.status_events, 8 * timeout, "a code-4 report")
    report_cycle = tb.status_events[0][0]

    # Per-member reports or resends would come within two more timeouts.
    await tb.cycles(2 * timeout)
    await faults.stop_all()

    assert [(port, code, dest) for _, port, code, dest in tb.status_events] == [
        (source, STATUS_UNDELIVERABLE, base)], f"reports {tb.status_events}"
    count = await tb.read(f"STATUS_COUNT{source}")
    assert count == 1 << 16, f"STATUS_COUNT{source} {count:#x}"
    assert set(first.record.delivered) == set(members), f"tree delivered at {sorted(first.record.delivered)}"
    for tamper, member in zip(drops, silent):
        assert any(header.source == member for _, header in tamper.state["dropped"]), (
            f"no acknowledgment of port {member} was dropped")
    trees = [(cycle, header) for cycle, header in heads.entries if header.bcast]
    assert len(trees) == 1, f"{len(trees)} trees sent for one multicast"
    number = trees[0][1].seq
    waited = report_cycle - first.record.ingress_cycle
    assert waited >= (limit + 1) * timeout, f"reported {waited} cycles after ingress, before {limit} resend and an expiry"
    copies = multicast_copies(heads.entries, members, number)
    for member in silent:
        resent = [cycle for cycle, header in copies[member] if header.retransmit]
        assert 1 <= len(resent) <= limit and all(cycle < report_cycle for cycle in resent), (
            f"port {member}: copies resent at {resent}, report at {report_cycle}")
    acknowledged = [member for member in members if member not in silent]
    assert not any(copies[member] for member in acknowledged), (
        f"copies resent to members that acknowledged: {[copies[member] for member in acknowledged]}")
    later = [(cycle, header) for cycle, header in heads.entries if cycle > report_cycle]
    assert not later, f"the reported multicast was sent again: {later}"

    # The next multicast to the same members sends no tree, because 6 and 7 were given up.
    # Their copies go in the unicast space with the resync flag, the copy mark and the
    # first unicast number, and every member takes the packet once as a multicast.
    start = tb.cycle
    second = tb.random_packet(source, base, beats=3, tuser=mask)
    await tb.drain(limit=2000)
    assert set(second.record.delivered) == set(members), f"second multicast at {sorted(second.record.delivered)}"
    sent = [(cycle, header) for cycle, header in heads.entries if cycle >= start]
    assert not [header for _, header in sent if header.bcast], f"a tree was sent to given-up members: {sent}"
    for member in silent:
        to_member = [header for _, header in sent if header.dest == member]
        assert to_member and all(
            not header.multicast_space and header.resync and header.seq & COPY_MARK and header.seq & SEQ_MASK == 0
            for header in to_member
        ), f"copies to port {member}: {to_member}"
    others = {member: [(int(header.multicast_space), header.seq) for _, header in sent if header.dest == member]
              for member in acknowledged}

    # Unicasts to every member and a third multicast follow in order, with no new report.
    resumed = tb.cycle
    unicasts = [tb.random_packet(source, member, beats=2) for member in members]
    third = tb.random_packet(source, base, beats=3, tuser=mask)
    await tb.drain(limit=2000)
    assert all(member in frame.record.delivered for frame, member in zip(unicasts, members))
    assert set(third.record.delivered) == set(members), f"third multicast at {sorted(third.record.delivered)}"
    assert len(tb.status_events) == 1, f"reports {tb.status_events}"
    third_trees = [header for cycle, header in heads.entries if cycle >= resumed and header.bcast]
    tb.log.info(f"code 4 for dest {base} {waited} cycles after ingress, "
                f"second multicast to 4 and 5 as (space, seq) {others}, third multicast as "
                f"{len(third_trees)} tree(s)")
    heads.stop()
