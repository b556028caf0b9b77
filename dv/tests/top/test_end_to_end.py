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
    wait_register,
    with_data,
)
from tb import TEST_TIMEOUT_US, field, setup, unsigned
from uk_model import Config, Header, Label, ack_crc6, multicast_members, pair_reachable, unicast_copy_members
from uk_model import select_path, tree_launched, unreachable_pairs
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


# MULTICAST TOKEN
TOKEN_WAIT = 40  # cycles a multicast head is left waiting for a held token


def random_multicast(tb, source, avoid=()):
    """A multicast from source to a random subcube without the ports in `avoid`."""
    while True:
        dest = tb.random.randrange(tb.num_ports)
        mask = tb.random.randrange(1, 1 << 6)
        if not multicast_members(tb.config, source, dest, mask) & set(avoid):
            return tb.random_packet(source, dest, tuser=mask)


def multicast_round(tb, sources, avoid=()):
    return [random_multicast(tb, source, avoid) for source in sources]


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_multicast_token_after_refused_head(dut):
    """Every port offers mixed unicast and multicast traffic, and about 250 cycles later one
    commit (stage-0 box bypass and a stage-1 label) cuts every pair of port 2, whose
    multicasts are then refused with code 2 and which other multicasts give up with code 5.
    In each of three rounds every accepted packet is delivered or reported as the model
    allows within the drain limit, so no head that left without a tree keeps the multicast
    token, and a multicast from each of eight ports is delivered afterwards."""
    tb = await fault_setup(dut, seed=810)
    tb.board.allow_error_copies = True
    port, box = 2, 1
    label = Label(stage=1, link=port)
    avoid = (2 * box, 2 * box + 1)
    per_port = max(4, 120 // tb.num_ports)
    refused = []
    for round_index in range(3):
        if round_index:
            await tb.reset(abandon=True)
            tb.config = tb.board.config = Config(num_ports=tb.num_ports)
            await tb.cycles(5)
        tb.tready_probability = 0.5
        after = tb.config.copy()
        after.labels = [label] + [None] * 7
        after.stage0_box_fault = 1 << box
        cut = unreachable_pairs(after)
        assert cut == {(s, d) for s in range(tb.num_ports) for d in range(tb.num_ports) if port in (s, d)}
        moved = {(s, d) for s in range(tb.num_ports) for d in range(tb.num_ports)
                 if (s, d) not in cut and select_path(tb.config, s, d) != select_path(after, s, d)}

        # Every port offers, half multicasts with a random broadcast mask
        frames = []
        for _ in range(per_port):
            for source in range(tb.num_ports):
                if tb.random.random() < 0.5:
                    frames.append(random_multicast(tb, source))
                else:
                    frames.append(tb.random_packet(source, tb.random.randrange(tb.num_ports)))
        await tb.cycles(250 + tb.random.randrange(32))

        # A multicast member whose path changes while the multicast is out may be given up.
        tb.board.uncertain = {pair: (STATUS_UNREACHABLE, STATUS_DROPPED) for pair in cut}
        tb.board.uncertain.update({pair: (STATUS_DROPPED,) for pair in moved})
        tb.board.allow_status_for_pairs(cut, STATUS_UNREACHABLE, STATUS_DROPPED)
        for pair in moved:
            for record in tb.board.pending.get(pair, ()):
                if record.outcome.multicast:
                    tb.board.allow_status(record, STATUS_DROPPED)
        await tb.write("SW_LABEL0", label.to_register())
        await tb.write("STAGE0_BOX_FAULT", 1 << box)
        await tb.write("FAULT_COMMIT", 1)
        await wait_register(tb, "LABEL0", lambda value: value & 0xC000073F == label.to_register(), limit=3000,
                            step=1)
        tb.config.labels = after.labels
        tb.config.stage0_box_fault = after.stage0_box_fault
        tb.board.uncertain = {}

        await tb.drain(limit=12000)
        sources = [source for source in range(1, tb.num_ports, max(1, tb.num_ports // 8)) if source != port][:8]
        last = multicast_round(tb, sources, avoid)
        await tb.drain(limit=4000)
        missing = [frame.ident for frame in last if set(frame.record.delivered) != set(frame.record.outcome.delivery)]
        assert not missing, f"round {round_index}: multicasts after the commit not delivered: {missing}"
        refused.append(sum(1 for frame in frames if frame.source == port and frame.tuser
                           and STATUS_UNREACHABLE in (frame.record.reported, frame.record.outcome.status)))
    tb.log.info(f"multicasts of port {port} refused per round: {refused}")
    assert any(refused), "no multicast of port 2 was refused"


async def hold_token(tb, holder):
    """Send a short multicast from `holder` to itself and its neighbour and hold both egress
    ports once its tree is out, so the holder keeps the token. Returns the held members."""
    held = multicast_members(tb.config, holder, holder, 0b000001)
    heads = HeadLog(tb, holder)

    def hold(cycle, header):
        if header.bcast:
            tb.egress_hold = sum(1 << member for member in held)

    heads.listeners.append(hold)
    tb.random_packet(holder, holder, beats=2, tuser=0b000001)
    await wait_until(tb, lambda: tb.egress_hold, 3000, f"the tree of port {holder}")
    heads.stop()
    return held


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_multicast_token_after_copies_only_head(dut):
    """A multicast head waits for the token, which a multicast with stalled members holds,
    while a commit bypasses the stage-0 box of one of its members. Its bcast bit 0 is clear
    and tdest bit 0 differs from the source's, so it leaves with copies and no tree, and gives
    the token up: it and a multicast from each of up to eight other ports are delivered to
    every member within the drain limit."""
    tb = await fault_setup(dut, seed=809)
    tb.tready_probability = 0.5
    source, dest, mask, box = 4, 3, 0b000010, 1
    holder = source ^ tb.num_ports // 2
    members = multicast_members(tb.config, source, dest, mask)
    after = tb.config.copy()
    after.stage0_box_fault = 1 << box
    assert not tree_launched(after, source, dest, mask, members) and tree_launched(tb.config, source, dest, mask, members)

    # A multicast with stalled members keeps the token while the head waits.
    source_heads = HeadLog(tb, source)
    held = await hold_token(tb, holder)
    avoid = held | {2 * box, 2 * box + 1}
    others = [q for q in range(tb.num_ports) if q not in avoid | {source, holder}]
    head = tb.random_packet(source, dest, beats=4, tuser=mask)
    waiting = multicast_round(tb, others[:: max(1, len(others) // 8)][:8], avoid)
    await tb.cycles(TOKEN_WAIT)
    assert not source_heads.entries, f"port {source} sent {source_heads.entries[0]} while the token was held"

    # The bypass is published while the head waits, and the token comes back after it.
    await tb.commit_faults(stage0_box_fault=1 << box, settle=60)
    tb.egress_hold = 0
    await tb.drain(limit=6000)
    source_heads.stop()
    assert set(head.record.delivered) == members, f"multicast delivered at {sorted(head.record.delivered)}"
    trees = [header for _, header in source_heads.entries if header.bcast]
    missing = [frame.ident for frame in waiting if set(frame.record.delivered) != set(frame.record.outcome.delivery)]
    assert not missing, f"multicasts behind the copies not delivered: {missing}"
    tb.log.info(f"heads of port {source}: {len(source_heads.entries)}, trees {len(trees)}")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_multicast_token_after_overlength_head(dut):
    """Two 17-beat multicasts, one offered while another source holds the token and one on an
    idle partition, are each reported once with code 3, their members see at most a flagged
    copy, and neither keeps the token: multicasts from eight other ports and from both sources
    are delivered to every member within the drain limit."""
    tb = await fault_setup(dut, seed=812)
    tb.tready_probability = 0.75
    first, second = 5, 9 % tb.num_ports | 1
    holder = first ^ tb.num_ports // 2
    held = await hold_token(tb, holder)
    long_first = tb.send(first, 0, tb.payload(17, tag=first), tuser=0b000011)
    others = [q for q in range(tb.num_ports) if q not in held | {first, second, holder}]
    waiting = multicast_round(tb, others[:: max(1, len(others) // 4)][:4], held)
    await tb.cycles(TOKEN_WAIT)
    tb.egress_hold = 0
    await tb.drain(limit=6000)
    assert long_first.record.outcome.status == STATUS_OVERLENGTH

    tb.send(second, second, tb.payload(17, tag=second), tuser=0b000110)
    await tb.drain(limit=3000)
    after = multicast_round(tb, others[:: max(1, len(others) // 8)][:8] + [first, second])
    await tb.drain(limit=6000)
    codes = [(port, code) for _, port, code, _ in tb.status_events]
    assert sorted(codes) == sorted([(first, STATUS_OVERLENGTH), (second, STATUS_OVERLENGTH)]), f"reports {codes}"
    missing = [frame.ident for frame in waiting + after
               if set(frame.record.delivered) != set(frame.record.outcome.delivery)]
    assert not missing, f"multicasts after the overlength ones not delivered: {missing}"
    tb.log.info(f"{len(tb.board.errored_copies)} flagged copies of the two overlength multicasts")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_multicast_token_after_reset(dut):
    """A reset while one source holds the token with a stalled multicast and others wait for it
    leaves no token held: after the reset a multicast from the holder, from each waiting
    source and from four more ports is delivered to every member within the drain limit."""
    tb = await fault_setup(dut, seed=811)
    tb.tready_probability = 0.75
    holder = 6 % tb.num_ports
    held = await hold_token(tb, holder)
    others = [q for q in range(tb.num_ports) if q not in held]
    waiting_sources = others[:: max(1, len(others) // 4)][:4]
    multicast_round(tb, waiting_sources, held)
    for source in others:
        tb.random_packet(source, tb.random.choice(others), beats=8)
    await tb.cycles(TOKEN_WAIT)
    assert tb.board.good_copies < tb.board.expected_copies(), "traffic ended before the reset"

    await tb.reset(cycles=4, abandon=True)
    tb.egress_hold = 0
    sources = [holder] + waiting_sources + others[1:: max(1, len(others) // 4)][:4]
    after = multicast_round(tb, sources)
    await tb.drain(limit=6000)
    missing = [frame.ident for frame in after if set(frame.record.delivered) != set(frame.record.outcome.delivery)]
    assert not missing, f"multicasts after the reset not delivered: {missing}"
    assert not tb.status_events, f"reports {tb.status_events}"

