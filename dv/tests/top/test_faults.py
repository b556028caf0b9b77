import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge

from faults import (
    fault_setup,
    FLIT_DATA,
    FLIT_HEAD,
    FLIT_TAIL,
    FLIT_VC,
    Faults,
    Probe,
    adopt_labels,
    bit,
    check_no_labels,
    configure,
    covered_links,
    head_header,
    is_data_head,
    is_valid,
    wait_labels,
    wait_register,
)
from tb import TEST_TIMEOUT_US, TestFailure, flit_value, scale, setup
from uk_model import PRIMARY, SECONDARY, Header, Label, criterion_fail_bits, criterion_index, packet_crc
from uk_model import path_links, select_path, unicast_copy_members, unreachable_pairs
from uk_model.registers import firewall_event

# Four labels that pass the criterion pairwise: a stage-3 box, links at stages 1, 6 and 5
GOOD_LABELS = [
    Label(stage=3, link=0b001010, box=True),
    Label(stage=1, link=0b100111),
    Label(stage=6, link=13),
    Label(stage=5, link=0b110001),
]
# Two labels that fail it: bits 5..4 agree and bit 0 differs
FAILING_LABELS = [Label(stage=4, link=0b010100), Label(stage=2, link=0b010101)]


async def check_labels_published(tb):
    for index, label in enumerate(tb.config.labels):
        value = await tb.read(f"LABEL{index}")
        expected = label.to_register() if label else 0
        if value & 0xC000073F != expected:
            tb.board.error(f"LABEL{index} = {value:#x}, expected {expected:#x}")
    value = await tb.read("CRITERION_FAIL")
    expected = criterion_fail_bits(tb.config.labels, tb.config.m)
    if value != expected:
        tb.board.error(f"CRITERION_FAIL = {value:#x}, expected {expected:#x}")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_labels_secondary_paths(dut):
    tb = await setup(dut, seed=301)
    tb.tready_probability = 0.8
    await tb.commit_faults(labels=GOOD_LABELS)
    await check_labels_published(tb)
    assert criterion_fail_bits(tb.config.labels, 6) == 0
    assert (await tb.read("IRQ_STATUS")) >> 1 & 1, "label event not raised"

    detour = [(s, d) for s in range(64) for d in range(64) if select_path(tb.config, s, d) == SECONDARY]
    tb.random.shuffle(detour)
    count = max(32, round(192 * scale()))
    for source, dest in detour[:count]:
        tb.random_packet(source, dest)
    for source in range(tb.num_ports):
        tb.random_packet(source, tb.random.randrange(tb.num_ports))
    await tb.drain(limit=20000)
    assert not tb.status_events, f"unexpected refusals {tb.status_events[:5]}"
    tb.log.info(f"{min(count, len(detour))} packets on secondary paths of {len(detour)} such pairs")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_stage0_bypass(dut):
    tb = await setup(dut, seed=302)
    tb.tready_probability = 0.8
    await tb.commit_faults(stage0_box_fault=1 << 2)
    active = await tb.read("STAGE0_ACTIVE")
    assert active == 0xFFFFFFFF & ~(1 << 2), f"STAGE0_ACTIVE {active:#x}"
    for source in range(tb.num_ports):
        tb.random_packet(source, 4 + (source & 1))
        tb.random_packet(source, 5 - (source & 1))
    await tb.drain(limit=20000)
    assert not tb.status_events


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_criterion_fail_refusals(dut):
    tb = await setup(dut, seed=303)
    tb.tready_probability = 0.9
    await tb.commit_faults(labels=FAILING_LABELS)
    await check_labels_published(tb)
    assert criterion_fail_bits(tb.config.labels, 6) == 1 << criterion_index(0, 1)
    cut = sorted(unreachable_pairs(tb.config))
    assert cut
    for source, dest in cut:
        tb.random_packet(source, dest, beats=2)
    for source in range(tb.num_ports):
        for _ in range(2):
            tb.random_packet(source, tb.random.randrange(tb.num_ports))
    await tb.drain(limit=20000)
    refused = sum(1 for record in tb.board.records if record.outcome.status == 2)
    assert refused >= len(cut)
    tb.log.info(f"{len(cut)} pairs cut, {refused} packets refused, {tb.board.good_copies} delivered")


# STAGE-M LABELS
REFUSAL_CYCLES = 32  # this test's own bound, because the interface note gives no refusal latency


def pairs_touching(ports, num_ports):
    return {(s, d) for s in range(num_ports) for d in range(num_ports) if s in ports or d in ports}


def offer_every_pair(tb, ports, beats=2):
    """A packet from and to each of `ports` for every other end, and returns them."""
    frames = []
    for port in sorted(ports):
        for other in range(tb.num_ports):
            frames.append(tb.random_packet(port, other, beats=beats))
            if other != port:
                frames.append(tb.random_packet(other, port, beats=beats))
    return frames


async def refused_alone(tb, source, dest):
    """Offer one 4-beat packet at an idle ingress and return the cycles to its report."""
    first = len(tb.status_events)
    frame = tb.random_packet(source, dest, beats=4)
    while frame.record is None:
        await RisingEdge(tb.dut.clk_i)
    while len(tb.status_events) == first:
        if tb.cycle - frame.record.ingress_cycle > 300:
            raise TestFailure(
                f"{source} to {dest}: no status report within 300 cycles of the offer, "
                f"scoreboard errors {tb.board.errors[:2]}"
            )
        await RisingEdge(tb.dut.clk_i)
    cycle, port, code, reported = tb.status_events[first]
    assert (port, code, reported) == (source, 2, dest), f"{source} to {dest}: report {tb.status_events[first]}"
    return cycle - frame.record.ingress_cycle


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_stagem_box_label_refuses_both_ports(dut):
    """A published stage-m box label covers both links of its box: every pair from or to
    either of the box's two ports (bit 0 of the link free) is refused with code 2 within
    REFUSAL_CYCLES of its offer at an idle ingress and reaches no egress, and packets of
    other pairs are delivered."""
    tb = await setup(dut, seed=318)
    m = tb.config.m
    label = Label(stage=m, link=23 & (tb.num_ports - 1), box=True)
    ports = {label.link & ~1, label.link | 1}
    await tb.commit_faults(labels=[label])
    await check_labels_published(tb)
    tb.check()
    cut = pairs_touching(ports, tb.num_ports)
    assert unreachable_pairs(tb.config) == cut, "model: the box label does not cut exactly the pairs of its ports"

    other = 16 % tb.num_ports
    latency = {}
    for port in sorted(ports):
        for pair in ((other, port), (port, other)):
            latency[pair] = await refused_alone(tb, *pair)
    slow = {pair: cycles for pair, cycles in latency.items() if cycles > REFUSAL_CYCLES}
    assert not slow, f"refusals later than {REFUSAL_CYCLES} cycles after the offer: {slow}"

    frames = offer_every_pair(tb, ports)
    outside = [port for port in range(tb.num_ports) if port not in ports]
    for source in outside:
        tb.random_packet(source, tb.random.choice(outside), beats=4)
    await tb.drain(limit=6000)
    refused = [frame for frame in frames if frame.record.outcome.status == 2]
    assert len(refused) == len(frames), "model: a packet of the box's ports is not expected to be refused"
    codes = sorted({code for _, _, code, _ in tb.status_events})
    expected = len(frames) + len(latency)
    assert len(tb.status_events) == expected and codes == [2], (
        f"{len(tb.status_events)} reports with codes {codes} for {expected} refusals")
    assert tb.board.good_copies == len(outside), f"{tb.board.good_copies} packets delivered, expected {len(outside)}"
    tb.log.info(f"ports {sorted(ports)}: {len(frames)} packets refused, first refusals after {latency} cycles")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_stagem_box_and_link_labels_refuse_only_cut_pairs(dut):
    """Stage-m labels: a box label, link labels on both links of a second box and a link
    label on one link of a third. Every pair from or to the four ports of the first two
    boxes is refused with code 2 and reaches no egress, CRITERION_FAIL flags the two link
    labels, and every pair of the third box's labelled port is delivered."""
    tb = await setup(dut, seed=319)
    m = tb.config.m
    full = tb.num_ports - 1
    box = Label(stage=m, link=23 & full, box=True)
    pair_labels = [Label(stage=m, link=10 & full), Label(stage=m, link=11 & full)]
    single = Label(stage=m, link=40 & full)
    await tb.commit_faults(labels=[box] + pair_labels + [single])
    await check_labels_published(tb)
    tb.check()
    ports = {box.link & ~1, box.link | 1} | {label.link for label in pair_labels}
    assert single.link not in ports and len(ports) == 4
    cut = pairs_touching(ports, tb.num_ports)
    assert unreachable_pairs(tb.config) == cut, "model: the labels do not cut exactly the pairs of four ports"
    assert criterion_fail_bits(tb.config.labels, m) == 1 << criterion_index(1, 2)

    frames = offer_every_pair(tb, ports | {single.link})
    await tb.drain(limit=8000)
    cut_frames = [frame for frame in frames if (frame.source, frame.tdest) in cut]
    kept = [frame for frame in frames if (frame.source, frame.tdest) not in cut]
    assert all(frame.record.outcome.status == 2 for frame in cut_frames)
    undelivered = [(frame.source, frame.tdest) for frame in kept if frame.tdest not in frame.record.delivered]
    assert not undelivered, f"pairs of port {single.link} not delivered: {undelivered[:8]}"
    codes = sorted({code for _, _, code, _ in tb.status_events})
    assert len(tb.status_events) == len(cut_frames) and codes == [2], (
        f"{len(tb.status_events)} reports with codes {codes} for {len(cut_frames)} refusals")
    secondary = sum(1 for frame in kept if select_path(tb.config, frame.source, frame.tdest) == SECONDARY)
    tb.log.info(f"{len(cut_frames)} packets refused, {len(kept)} delivered, {secondary} on secondary paths")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_firewall_drop(dut):
    tb = await setup(dut, seed=304)
    await tb.set_partitions([0x1F] * 64)
    # A head from port 3 towards port 35 must exchange in the forced stage-5 box 3.
    source, dest = 3, 35
    header = Header(dest=dest, source=source).encode()
    payload = [0x0BAD_F00D]
    flits = [
        flit_value(header, head=True),
        flit_value(payload[0]),
        flit_value(packet_crc(header, payload), tail=True),
    ]
    level = tb.config.m
    flit_handle = tb.link_flit(level, source)
    credit_handle = tb.link_rsp(level, source)

    # Port 3 sends nothing here, so the credits of the dropped worm are held back from its tx.
    await FallingEdge(dut.clk_i)
    tb.mark_forced(level, source, "flit")
    tb.mark_forced(level, source, "rsp")
    credit_handle.value = Force(0b001100)
    for value in flits:
        flit_handle.value = Force(value)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
    flit_handle.value = Release()
    tb.mark_forced(level, source, "flit", forced=False)
    await tb.cycles(20)
    await FallingEdge(dut.clk_i)
    credit_handle.value = Release()
    tb.mark_forced(level, source, "rsp", forced=False)
    await tb.cycles(4)

    event = await tb.read("FIREWALL_EVENT")
    expected = firewall_event(stage=5, box=source, port_input=0, count=1)
    assert event == expected, f"FIREWALL_EVENT {event:#x}, expected {expected:#x}"
    assert await tb.read("FIREWALL_EVENT") == 0, "FIREWALL_EVENT not cleared on read"
    assert (await tb.read("IRQ_STATUS")) & 1, "firewall interrupt status not set"

    for port in (0, 10, 40, 63):
        tb.random_packet(port, port ^ 0x0F)
    await tb.drain(limit=3000)
    assert tb.board.good_copies == 4


# AUTOMATIC LABELS: THE CORNER CASES
FAST_WATCHDOG = 64  # cycles, so that a dead link is labelled within a few hundred cycles
STUCK_BIT = FLIT_DATA + 10  # header bit 10 is clear in every unicast acknowledgment


def label_links(*labels):
    return covered_links(labels, 6)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_stage0_box_fault_automatic(dut):
    tb = await fault_setup(dut, seed=311)
    faults = Faults(tb)
    await configure(tb, watchdog=FAST_WATCHDOG)
    tb.board.allow_error_copies = True
    box = 5
    ports = (2 * box, 2 * box + 1)
    for source in range(tb.num_ports):
        tb.random_packet(source, ports[source & 1], beats=tb.random.randint(2, 12))
        tb.random_packet(ports[source & 1], source, beats=4)
    await tb.cycles(60)

    # Both outputs of stage-0 box 5 go dead until the fabric has taken the box out of the path.
    dead = faults.dead_box(0, box)
    bypass, waited = await wait_register(tb, "STAGE0_BYPASS", lambda value: value >> box & 1, limit=2500)
    await wait_register(tb, "STAGE0_ACTIVE", lambda value: not value >> box & 1, limit=3000)
    for tamper in dead:
        await tamper.finish()
    tb.log.info(f"stage-0 box {box} bypassed {waited} cycles after its outputs died")
    tb.config.stage0_box_fault = 1 << box
    assert bypass == tb.config.stage0_bypass_mask(), f"STAGE0_BYPASS {bypass:#x}"
    assert await tb.read("STAGEM_ENABLE") == tb.config.stagem_enable_mask()
    await check_no_labels(tb, "stage-0 box fault")

    # Stage m takes over bit 0: a head on stage-1 link j is for port j only.
    wrong = []
    seen = [0]

    def watch(key, value, cycle):
        if is_valid(value) and bit(value, FLIT_HEAD):
            seen[0] += 1
            if head_header(value).dest != key[1]:
                wrong.append((cycle, key, head_header(value)))

    probe = Probe(tb, {(1, port): tb.link_flit(1, port) for port in ports}, watch)
    for source in range(tb.num_ports):
        tb.random_packet(source, ports[~source & 1], beats=3)
        tb.random_packet(ports[source & 1], source, beats=3)
    await tb.drain(limit=12000)
    probe.stop()
    assert not tb.status_events, f"refusals {tb.status_events[:5]}"
    assert seen[0] >= 2 * tb.num_ports, f"only {seen[0]} heads on stage-1 links {ports}"
    assert not wrong, f"heads for another port behind the bypass: {wrong[:3]}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_fault_cuts_packet_in_flight(dut):
    tb = await fault_setup(dut, seed=312)
    faults = Faults(tb)
    await configure(tb, watchdog=FAST_WATCHDOG)
    tb.board.allow_error_copies = True
    source, dest, stage = 12, 50, 3
    link = path_links(source, dest, 6)[stage]
    cut = {"head": None, "flits": 0}

    # The link dies after the head and three body flits of the first worm from 12 have passed.
    def rewrite(value, cycle):
        if cut["head"] is None:
            if is_data_head(value) and head_header(value).source == source:
                cut["head"] = cycle
            return None
        if cut["flits"] < 3:
            cut["flits"] += int(is_valid(value))
            return None
        return 0

    tamper = faults._start(stage, link, "flit", rewrite, None, "cut")
    first = tb.random_packet(source, dest, beats=16)
    for other in range(tb.num_ports):
        if other != source:
            tb.random_packet(other, tb.random.randrange(tb.num_ports), beats=8)
    waited = await adopt_labels(tb, label_links(Label(stage, link)), limit=2500)
    assert cut["head"] is not None and cut["flits"] == 3, "the worm was not cut in flight"
    tb.log.info(f"link ({stage}, {link}) labelled {waited} cycles after the cut at cycle {cut['head']}")
    follow = tb.random_packet(source, dest, beats=16)
    await tb.drain(limit=2500)
    tamper.stop()
    assert dest in first.record.delivered and dest in follow.record.delivered
    assert select_path(tb.config, source, dest) == SECONDARY
    assert not tb.status_events, f"refusals {tb.status_events[:5]}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_multicast_branch_behind_fault(dut):
    tb = await fault_setup(dut, seed=313)
    faults = Faults(tb)
    tb.board.allow_error_copies = True
    source, base, mask = 0, 8, 0b000111  # members 8 to 15
    stage, link = 1, 12  # the tree's stage-1 branch to members 12 and 13
    assert all(path_links(source, member, 6)[stage] == link for member in (12, 13))
    stuck = faults.stuck_bit(stage, link, STUCK_BIT, 1)
    for _ in range(4):
        tb.random_packet(source, base, beats=8, tuser=mask)
    for other in range(2, 64, 8):
        tb.random_packet(other, 12 + (other >> 3 & 1), beats=8)
    await adopt_labels(tb, label_links(Label(stage, link)), limit=2500)
    assert unicast_copy_members(tb.config, source, base, mask) == {12, 13}

    # Behind the label, members 12 and 13 get unicast copies through stage-1 link 13.
    copies = []

    def watch(key, value, cycle):
        if is_data_head(value) and head_header(value).source == source:
            copies.append(head_header(value).dest)

    probe = Probe(tb, {(1, 13): tb.link_flit(1, 13)}, watch)
    frames = [tb.random_packet(source, base, beats=8, tuser=mask) for _ in range(3)]
    for other in range(1, tb.num_ports):
        tb.random_packet(other, tb.random.randrange(tb.num_ports), beats=4)
    await tb.drain(limit=10000)
    probe.stop()
    stuck.stop()
    for frame in frames:
        assert set(frame.record.delivered) == set(range(8, 16))
    assert sorted(copies).count(12) >= 3 and sorted(copies).count(13) >= 3, f"copies on link 13: {copies}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_acknowledgment_path_crosses_fault(dut):
    tb = await fault_setup(dut, seed=314)
    faults = Faults(tb)
    tb.board.allow_error_copies = True
    source, dest, stage = 5, 40, 2
    link = path_links(dest, source, 6)[stage]
    assert link not in (path_links(source, dest, 6)[stage], path_links(source, dest, 6, secondary=True)[stage])
    stuck = faults.stuck_bit(stage, link, STUCK_BIT, 1)
    for _ in range(12):
        tb.random_packet(source, dest, beats=4)
    await adopt_labels(tb, label_links(Label(stage, link)), limit=2500)
    assert select_path(tb.config, source, dest) == PRIMARY
    assert select_path(tb.config, dest, source) == SECONDARY

    # Data keeps the primary path, and the acknowledgments take the exchange at stage m.
    heads = {"data": [], "ack": []}

    def watch(key, value, cycle):
        if not is_valid(value) or not bit(value, FLIT_HEAD):
            return
        header = head_header(value)
        if key == (6, source) and header.source == source and header.dest == dest and not header.ack:
            heads["data"].append(header.path)
        if key == (6, dest ^ 1) and header.ack and header.source == dest and header.dest == source:
            heads["ack"].append(header.path)

    probe = Probe(tb, {(6, source): tb.link_flit(6, source), (6, dest ^ 1): tb.link_flit(6, dest ^ 1)}, watch)
    for _ in range(8):
        tb.random_packet(source, dest, beats=4)
    await tb.drain(limit=2500)
    probe.stop()
    stuck.stop()
    assert heads["data"] and set(heads["data"]) == {0}, f"data heads' path bits {heads['data']}"
    assert len(heads["ack"]) >= 1 and set(heads["ack"]) == {1}, f"acknowledgment path bits {heads['ack']}"
    assert not tb.status_events


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_criterion_fail_under_traffic(dut):
    tb = await fault_setup(dut, seed=315)
    faults = Faults(tb)
    tb.board.allow_error_copies = True
    first, second = FAILING_LABELS
    await tb.commit_faults(labels=[first])
    after = tb.config.copy()
    after.labels = [first, second] + [None] * 6
    cut = sorted(unreachable_pairs(after))
    assert cut
    busy = cut[:: max(1, len(cut) // 12)][:12]
    for source, dest in busy:
        for _ in range(3):
            tb.random_packet(source, dest, beats=6)
    for source in range(tb.num_ports):
        tb.random_packet(source, tb.random.randrange(tb.num_ports), beats=6)
    await tb.cycles(30)

    # The second label comes from the hardware, while the cut pairs have packets outstanding.
    # Until the model has it, a packet on a cut pair may be delivered, refused or dropped.
    tb.board.uncertain = {pair: (2, 5) for pair in cut}
    dropped = tb.board.allow_status_for_pairs(cut, 2, 5)
    stuck = faults.stuck_bit(second.stage, second.link, STUCK_BIT, 1)
    labels, waited = await wait_labels(tb, label_links(first, second), limit=2500)
    stuck.stop()
    tb.config.labels = labels
    tb.board.uncertain = {}
    await check_labels_published(tb)
    tb.log.info(f"second label after {waited} cycles, {dropped} packets on cut pairs may be dropped")

    late = [tb.random_packet(source, dest, beats=3) for source, dest in busy]
    for source in range(tb.num_ports):
        tb.random_packet(source, tb.random.randrange(tb.num_ports), beats=4)
    await tb.drain(limit=10000)
    for frame in late:
        assert frame.record.outcome.status == 2 and not frame.record.delivered
    reported = sum(1 for record in tb.board.records if record.reported == 5)
    tb.log.info(f"{len(cut)} pairs cut, {reported} outstanding packets reported dropped")


# ISOLATED UPSETS AND SLOW CONSUMERS
def stream_rate(frames, dest):
    """Data-packet flits per cycle at the egress over the second half of a stream."""
    starts = sorted(frame.record.delivered[dest] for frame in frames)
    half = starts[len(starts) // 2 :]
    flits = (len(half) - 1) * (len(frames[0].tdata) + 2)
    return flits / max(1, half[-1] - half[0])


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_isolated_upsets_no_label(dut):
    tb = await fault_setup(dut, seed=316)
    faults = Faults(tb)
    tb.board.allow_error_copies = True
    # Upsets are isolated when each one's events leak away before the next upset comes.
    await configure(tb, leak=128)
    source, dest, stage = 3, 33, 4
    link = path_links(source, dest, 6)[stage]
    body = lambda value: is_valid(value) and not bit(value, FLIT_HEAD) and not bit(value, FLIT_TAIL)  # noqa: E731
    upsets = [
        ("data bit", lambda: faults.flip_flits(stage, link, 1 << (FLIT_DATA + 9), select=body)),
        ("vc bit", lambda: faults.flip_flits(stage, link, 1 << FLIT_VC, select=body)),
        ("tail bit", lambda: faults.flip_flits(stage, link, 1 << FLIT_TAIL, select=body)),
        # One lost data credit would not show in the rate, because three cover the round trip.
        ("two data credits", lambda: faults.drop_credits(stage, link, vc=0, count=2)),
        ("acknowledgment credit", lambda: faults.drop_credits(stage, link, vc=1)),
    ]
    for name, start in upsets:
        tamper = start()
        for _ in range(6):
            tb.random_packet(source, dest, beats=16)
            tb.random_packet(dest, source, beats=2)
        await tb.drain(limit=2500)
        assert tamper.changed == (2 if name.startswith("two") else 1), f"{name} upset not injected"
        # One idle watchdog period lets a lost credit come home.
        await tb.cycles(600)
        await check_no_labels(tb, f"after the {name} upset")
        tb.check()

    frames = [tb.random_packet(source, dest, beats=16) for _ in range(24)]
    await tb.drain(limit=4000)
    rate = stream_rate(frames, dest)
    tb.log.info(f"{source} to {dest} after five upsets on link ({stage}, {link}): {rate:.3f} flits per cycle")
    assert rate >= 0.90, f"link ({stage}, {link}) runs at {rate:.3f} flits per cycle after isolated upsets"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_slow_consumer_no_watchdog(dut):
    tb = await fault_setup(dut, seed=317)
    # With a threshold of one event, a single watchdog expiry would publish a label.
    await configure(tb, threshold=1)
    slow = 20
    tb.egress_hold = 1 << slow
    for source in range(tb.num_ports):
        tb.random_packet(source, slow if source % 4 == 0 else tb.random.randrange(tb.num_ports), beats=16)
        tb.random_packet(source, tb.random.randrange(tb.num_ports), beats=8)
    await tb.cycles(3000)
    await check_no_labels(tb, "while port 20 holds tready low")
    tb.egress_hold = 0
    await tb.drain(limit=2500)
    await check_no_labels(tb, "after the slow consumer")
    tb.check()
    assert not tb.status_events
