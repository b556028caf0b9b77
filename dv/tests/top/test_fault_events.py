import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge

from faults import (
    FLIT_FRAME_PARITY,
    FLIT_VC,
    LinkCounter,
    Probe,
    bit,
    configure,
    covered_links,
    fault_setup,
    is_valid,
    published_labels,
    wait_labels,
    wait_register,
)
from partitions import ApbPort, write_refused
from tb import PRIVILEGED, TEST_TIMEOUT_US, IrqWatch, TestFailure, flit_value, unsigned
from uk_model import PRIMARY, SECONDARY, Header, Label, pair_reachable, path_links, select_path, unreachable_pairs
from uk_model.registers import (
    IRQ_FIFO_OVERFLOW,
    IRQ_LABEL,
    IRQ_LINK_EVENT,
    IRQ_OVERFLOW,
    IRQ_PORT_FAULT,
    firewall_event,
)

# LINK_EVENT[p] bits of the injection link
INJECTION_MISROUTE = 1 << 1
INJECTION_OVERFLOW = 1 << 3

IRQ_ALL = 0x1FF
EMPTY_RESPONSE = 0b001100  # both FIFOs empty, no credit, not blocked
CUBE0_LOST = 1 << 0
LABEL_OVERFLOW = 1 << 1

# Stage-3 link 21 carries sources 5, 13, ... to destinations 16 to 23 on their primary path.
COUNTED_LINK = (3, 21)
COUNTED_PAIRS = [(5, 16), (13, 19), (29, 22), (45, 17), (61, 23), (37, 20)]

# Eight software labels, none of which covers the counted link
EIGHT_LABELS = [
    Label(stage=1, link=2),
    Label(stage=2, link=40),
    Label(stage=4, link=8),
    Label(stage=5, link=50),
    Label(stage=6, link=13),
    Label(stage=2, link=60),
    Label(stage=4, link=33),
    Label(stage=1, link=30),
]


# STIMULUS
def bad_frame_flit():
    """A valid flit whose framing parity is wrong, so its receiver drops it with no credit."""
    return flit_value(0) ^ 1 << FLIT_FRAME_PARITY


async def force_parity_errors(tb, level, link, count):
    """One framing parity error a cycle on an idle fabric link, `count` cycles in a row."""
    await tb.force_flit(level, link, bad_frame_flit(), cycles=count)
    await tb.cycles(8)


async def force_injection_worm(tb, port, flits, hold=24):
    """Drive flits on the injection link of an idle port, one a cycle.

    The credits that the fabric returns for them are kept from the port's transmitter, which
    sent none of them.
    """
    dut = tb.dut
    level = tb.config.m
    flit_handle = tb.link_flit(level, port)
    credit_handle = tb.link_rsp(level, port)
    await FallingEdge(dut.clk_i)
    tb.mark_forced(level, port, "flit")
    tb.mark_forced(level, port, "rsp")
    credit_handle.value = Force(EMPTY_RESPONSE)
    for value in flits:
        flit_handle.value = Force(value)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
    flit_handle.value = Release()
    tb.mark_forced(level, port, "flit", forced=False)
    await tb.cycles(hold)
    await FallingEdge(dut.clk_i)
    credit_handle.value = Release()
    tb.mark_forced(level, port, "rsp", forced=False)
    await tb.cycles(4)


def single_flit_head(header):
    return flit_value(header.encode(), head=True, tail=True)


async def read_link_state(tb, port):
    """(LINK_EVENT[p], LINK_EVENT_PORTS_LO/HI, PORT_FAULT_LO/HI) of one port."""
    event = await tb.read(f"LINK_EVENT{port}")
    ports = (await tb.read("LINK_EVENT_PORTS_LO"), await tb.read("LINK_EVENT_PORTS_HI"))
    faults = (await tb.read("PORT_FAULT_LO"), await tb.read("PORT_FAULT_HI"))
    return event, ports, faults


def port_fault(faults, port):
    """The PORT_FAULT bit of one port from the LO and HI register values."""
    return bool(faults[port >> 5] >> (port & 31) & 1)


def port_bits(port):
    """The LO and HI register values with only the bit of one port set."""
    return (1 << port, 0) if port < 32 else (0, 1 << (port - 32))


async def check_no_published_labels(tb, where):
    labels = [label for label in await published_labels(tb) if label is not None]
    if labels:
        raise TestFailure(f"{where}: labels {labels} published")


async def check_irq_output(tb, status):
    """irq_o follows IRQ_STATUS & IRQ_ENABLE for each enable bit alone, then with none."""
    for position in range(9):
        await tb.write("IRQ_ENABLE", 1 << position)
        await tb.cycles(2)
        seen = unsigned(tb.dut.irq_o)
        if seen != status >> position & 1:
            raise TestFailure(f"irq_o {seen} with IRQ_ENABLE bit {position} and IRQ_STATUS {status:#x}")
    await tb.write("IRQ_ENABLE", 0)
    await tb.cycles(2)
    if unsigned(tb.dut.irq_o):
        raise TestFailure("irq_o high with IRQ_ENABLE 0")


# CLAIM: COUNT LABELS WITH THE WATCHDOG OFF
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_count_label_with_watchdog_off(dut):
    """With the watchdog limit at 0, a link that reaches the error threshold is labelled and
    published, and the pairs across it take the path that the model chooses. Only the software
    commits are refused."""
    tb = await fault_setup(dut, seed=1201)
    stage, link = COUNTED_LINK
    await configure(tb, watchdog=0)
    assert await tb.read("WATCHDOG_LIMIT_ACTIVE") == 0, "CFG_COMMIT of a watchdog limit of 0 not taken"

    # Traffic across the link while it is healthy
    for source, dest in COUNTED_PAIRS:
        assert path_links(source, dest, tb.config.m)[stage] == link
        assert select_path(tb.config, source, dest) == PRIMARY
    counter = LinkCounter(tb, [COUNTED_LINK])
    for source, dest in COUNTED_PAIRS:
        tb.random_packet(source, dest, beats=6)
    await tb.drain(limit=2000)
    counter.stop()
    crossed = {(header.source, header.dest) for _, _, header in counter.headers if not header.ack}
    assert crossed == set(COUNTED_PAIRS), f"healthy link {COUNTED_LINK} carried data heads of {sorted(crossed)}"

    # A software label is refused while the limit in use is 0
    await tb.write("SW_LABEL0", Label(stage=2, link=7).to_register())
    assert await write_refused(tb, "FAULT_COMMIT", 1), "FAULT_COMMIT of a label taken with the watchdog off"
    await tb.write("SW_LABEL0", 0)
    await check_no_published_labels(tb, "after a refused FAULT_COMMIT")
    await tb.write("IRQ_STATUS", IRQ_ALL)

    # Four framing errors reach the reset threshold of 4
    start = tb.cycle
    await force_parity_errors(tb, stage, link, count=4)
    labels, waited = await wait_labels(tb, covered_links([Label(stage, link)], tb.config.m), limit=600)
    expected = [Label(stage=stage, link=link)] + [None] * 7
    assert labels == expected, f"LABEL registers {labels}, expected {expected}"
    tb.config.labels = labels
    tb.log.info(f"label ({stage}, {link}) published {tb.cycle - start} cycles after the first error")
    assert await tb.read("IRQ_STATUS") & IRQ_LABEL, "label event interrupt not raised by the counted label"
    assert await tb.read("WATCHDOG_LIMIT_ACTIVE") == 0

    enable = tb.config.stagem_enable_mask()
    assert await tb.read("STAGEM_ENABLE") == enable, "STAGEM_ENABLE does not follow the label"
    await wait_register(tb, "STAGEM_ACTIVE", lambda value: value == enable, limit=600)

    # Faults are now in use, so a commit of the limit of 0 is refused
    assert await write_refused(tb, "CFG_COMMIT", 1), "CFG_COMMIT of a watchdog limit of 0 taken with a label"

    # The same pairs take their secondary path around the label
    detour = {}
    for source, dest in COUNTED_PAIRS:
        assert select_path(tb.config, source, dest) == SECONDARY
        detour[(source, dest)] = path_links(source, dest, tb.config.m, secondary=True)[stage]
    counter = LinkCounter(tb, [COUNTED_LINK] + [(stage, other) for other in set(detour.values())])
    for source, dest in COUNTED_PAIRS:
        for _ in range(2):
            tb.random_packet(source, dest, beats=6)
    for source in range(0, tb.num_ports, 3):
        tb.random_packet(source, tb.random.randrange(tb.num_ports), beats=4)
    await tb.drain(limit=3000)
    counter.stop()
    assert not tb.status_events, f"refusals {tb.status_events[:5]}"
    on_label = [(cycle, header) for cycle, key, header in counter.headers if key == COUNTED_LINK]
    assert not on_label, f"heads on the labelled link: {on_label[:3]}"
    for pair, other in detour.items():
        seen = [key for _, key, header in counter.headers
                if (header.source, header.dest) == pair and not header.ack]
        assert seen.count((stage, other)) >= 2, f"pair {pair}: data heads on {seen}, expected two on {(stage, other)}"


# CLAIM: INJECTION-LINK MISROUTE
async def misroute_and_check(tb, port, header, where):
    await tb.write("IRQ_STATUS", IRQ_ALL)
    await force_injection_worm(tb, port, [single_flit_head(header)])
    event, ports, faults = await read_link_state(tb, port)
    assert event == INJECTION_MISROUTE, f"{where}: LINK_EVENT{port} {event:#x}, expected {INJECTION_MISROUTE:#x}"
    assert ports == port_bits(port), f"{where}: LINK_EVENT_PORTS {ports}"
    assert faults == (0, 0), f"{where}: PORT_FAULT {faults} after one event"
    status = await tb.read("IRQ_STATUS")
    assert status == IRQ_LINK_EVENT, f"{where}: IRQ_STATUS {status:#x}, expected {IRQ_LINK_EVENT:#x}"
    await check_irq_output(tb, status)

    # Clear rules: zeros, a low strobe and the other bits leave it, a one clears it
    name = f"LINK_EVENT{port}"
    await tb.write(name, 0)
    await tb.write(name, 0x0F0F & ~INJECTION_MISROUTE)
    await tb.apb.write(tb.registers[name].address, INJECTION_MISROUTE, strb=0b1110, prot=PRIVILEGED)
    assert await tb.read(name) == INJECTION_MISROUTE, f"{where}: {name} cleared by a write that does not clear bit 1"
    await tb.write(name, INJECTION_MISROUTE)
    event, ports, _ = await read_link_state(tb, port)
    assert event == 0 and ports == (0, 0), f"{where}: {name} {event:#x}, ports {ports} after the clear"
    assert await tb.read("IRQ_STATUS") == IRQ_LINK_EVENT, f"{where}: the LINK_EVENT clear changed IRQ_STATUS"
    await tb.write("IRQ_STATUS", IRQ_LINK_EVENT)
    assert await tb.read("IRQ_STATUS") == 0


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_injection_misroute_event(dut):
    """A misrouted head on an injection link sets LINK_EVENT bit 1 of its port only. Four such
    events bring the port's count to the threshold, which sets PORT_FAULT and interrupt bit 8
    until a leak tick takes it below."""
    tb = await fault_setup(dut, seed=1202)
    m = tb.config.m

    # The level-m tap is the injection link only while the stage-m box is bypassed (at reset),
    # so the misrouted head asks for the exchange and reaches stage m-1 on the wrong link.
    for port, dest in ((9, 44), (41, 6)):
        assert path_links(port, dest, m, secondary=True)[m] != port
        await misroute_and_check(tb, port, Header(dest=dest, source=port, path=1), f"port {port}")
    await check_no_published_labels(tb, "after injection misroutes")

    # Four events with no leak reach the threshold of 4, on a port with no earlier event
    port, dest = 43, 6
    await configure(tb, leak=0)
    await tb.write("IRQ_STATUS", IRQ_ALL)
    for count in range(1, 5):
        await force_injection_worm(tb, port, [single_flit_head(Header(dest=dest, source=port, path=1))], hold=16)
        _, _, faults = await read_link_state(tb, port)
        expected = port_bits(port) if count == 4 else (0, 0)
        assert faults == expected, f"PORT_FAULT {faults} after {count} events, expected {expected}"
    status = await tb.read("IRQ_STATUS")
    assert status == IRQ_LINK_EVENT | IRQ_PORT_FAULT, f"IRQ_STATUS {status:#x} at the threshold"
    await check_irq_output(tb, status)
    await tb.write(f"LINK_EVENT{port}", 0x0F0F)
    _, _, faults = await read_link_state(tb, port)
    assert faults == port_bits(port), "clearing LINK_EVENT cleared PORT_FAULT"
    await check_no_published_labels(tb, "at the port threshold")

    # A leak tick takes the count below the threshold, and interrupt bit 8 stays set
    leak = 40
    await configure(tb, leak=leak)
    _, waited = await wait_register(tb, "PORT_FAULT_HI", lambda value: value == 0, limit=2 * leak, step=2)
    tb.log.info(f"PORT_FAULT fell {waited} cycles after the leak period of {leak} was committed")
    assert await tb.read("IRQ_STATUS") & IRQ_PORT_FAULT, "interrupt bit 8 cleared by the leak"

    # The port still sends and receives as the model expects
    for other in (3, 22, 60):
        tb.random_packet(port, other, beats=5)
        tb.random_packet(other, port, beats=5)
    await tb.drain(limit=3000)


async def misroute_then_access(tb, apb, port, header, delay, address, write=False, data=0):
    """A misrouted head on injection link `port` sampled at edge e, and one access at edge
    e + delay (ApbPort). Returns the read data."""
    dut = tb.dut
    level = tb.config.m
    flit_handle = tb.link_flit(level, port)
    credit_handle = tb.link_rsp(level, port)
    edge = tb.cycle + 4

    async def drive():
        await FallingEdge(dut.clk_i)
        while tb.cycle < edge - 1:
            await FallingEdge(dut.clk_i)
        assert tb.cycle == edge - 1, f"head for edge {edge} forced at cycle {tb.cycle}"
        tb.mark_forced(level, port, "flit")
        tb.mark_forced(level, port, "rsp")
        credit_handle.value = Force(EMPTY_RESPONSE)
        flit_handle.value = Force(single_flit_head(header))
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        flit_handle.value = Release()
        tb.mark_forced(level, port, "flit", forced=False)
        await tb.cycles(24)
        await FallingEdge(dut.clk_i)
        credit_handle.value = Release()
        tb.mark_forced(level, port, "rsp", forced=False)

    task = cocotb.start_soon(drive())
    value, error, done = await apb.access(address, write=write, data=data, at=edge + delay)
    assert not error and done == edge + delay
    await task
    await tb.cycles(4)
    return value


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_injection_event_clear_collision(dut):
    """A write-one-to-clear of LINK_EVENT bit 1 in the cycle that a new injection misroute
    sets it leaves the bit set. Earlier clears find it clear and later ones clear it."""
    tb = await fault_setup(dut, seed=1207)
    apb = ApbPort(tb)
    port, dest = 30, 51
    header = Header(dest=dest, source=port, path=1)
    name = f"LINK_EVENT{port}"
    address = tb.registers[name].address

    # The edge that sets the bit, from reads: a read at edge e shows edge e-1
    seen = {}
    for delay in range(1, 9):
        value = await misroute_then_access(tb, apb, port, header, delay, address)
        seen[delay] = bool(value & INJECTION_MISROUTE)
        assert await tb.read(name) == INJECTION_MISROUTE, f"misroute {delay} not recorded"
        await tb.write(name, INJECTION_MISROUTE)
    first = [delay for delay in sorted(seen) if seen[delay]]
    if not first or first[0] == 1 or any(not seen[delay] for delay in seen if delay > first[0]):
        raise TestFailure(f"{name} bit 1 by read delay after the misrouted head: {seen}")
    set_at = first[0] - 1
    tb.log.info(f"{name} bit 1 set at edge {set_at} after the head's edge")

    # Clears swept across that edge
    outcomes = {}
    for delay in range(max(1, set_at - 2), set_at + 3):
        await misroute_then_access(tb, apb, port, header, delay, address, write=True, data=INJECTION_MISROUTE)
        outcomes[delay] = bool(await tb.read(name) & INJECTION_MISROUTE)
        await tb.write(name, INJECTION_MISROUTE)
    tb.log.info(f"{name} bit 1 left set, by clear delay after the head's edge: {outcomes}")
    for delay, left in outcomes.items():
        assert left == (delay <= set_at), f"{name} bit 1 {int(left)} after a clear at edge {delay}, set at {set_at}"
    await tb.drain(limit=200)


# CLAIM: INJECTION-LINK OVERFLOW, OVERFLOW_EVENT AND INTERRUPT BIT 7
async def fill_injection_link(tb, port, dest, packets):
    """Stop the consumer of dest and send from port until the injection link stops for lack
    of credits, with flits of the port still to send. Returns the frames."""
    m = tb.config.m
    sent = {"flits": 0, "last": tb.cycle}

    def watch(key, value, cycle):
        if is_valid(value) and not bit(value, FLIT_VC):
            sent["flits"] += 1
            sent["last"] = cycle

    probe = Probe(tb, {(m, port): tb.link_flit(m, port)}, watch)
    tb.egress_hold |= 1 << dest
    frames = [tb.random_packet(port, dest, beats=16) for _ in range(packets)]
    total = packets * 18
    start = tb.cycle
    while tb.cycle - sent["last"] < 40 or sent["flits"] == 0:
        if tb.cycle - start > 1000:
            raise TestFailure(f"cycle watchdog: injection link {port} never stopped, {sent['flits']} flits sent")
        await tb.cycles(4)
    probe.stop()
    if sent["flits"] >= total:
        raise TestFailure(f"all {total} flits of port {port} left before dest {dest} filled the path")
    tb.log.info(f"injection link {port} stopped after {sent['flits']} of {total} flits")
    return frames


def overflow_record(tb, port, count):
    """OVERFLOW_EVENT for flits dropped where stage m-1 receives injection link `port`."""
    m = tb.config.m
    return firewall_event(stage=m - 1, box=port & ((1 << (m - 1)) - 1), port_input=port >> (m - 1), count=count)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_injection_overflow_event(dut):
    """Flits forced into the full FIFO that receives an injection link set LINK_EVENT bit 3 of
    the port, make one OVERFLOW_EVENT record with the count of later flits, and raise
    interrupt bits 6 and 7. Nothing that the port sent is lost."""
    tb = await fault_setup(dut, seed=1203)
    m = tb.config.m
    await configure(tb, timeout=4000)
    await tb.write("IRQ_STATUS", IRQ_ALL)

    # The stage-m boxes stay bypassed, because only then is the level-m tap the injection link.
    for port, dest in ((12, 50), (37, 2)):
        where = f"port {port}"
        await tb.write("IRQ_STATUS", IRQ_ALL)
        frames = await fill_injection_link(tb, port, dest, packets=4)
        early = [await tb.read(name) for name in ("OVERFLOW_EVENT", "IRQ_STATUS", "LINK_EVENT_PORTS_LO",
                                                  "LINK_EVENT_PORTS_HI")]
        assert not any(early), f"{where}: events before the forced flit (OVERFLOW_EVENT, IRQ_STATUS, " \
            f"LINK_EVENT_PORTS): {[hex(value) for value in early]}"

        # One flit at the full FIFO
        await tb.force_flit(m, port, flit_value(0x5A5A5A5A), cycles=1)
        await tb.cycles(6)
        event, ports, faults = await read_link_state(tb, port)
        assert event == INJECTION_OVERFLOW, f"{where}: LINK_EVENT{port} {event:#x}"
        assert ports == port_bits(port), f"{where}: LINK_EVENT_PORTS {ports}"
        assert not port_fault(faults, port), f"{where}: PORT_FAULT {faults} after one event"
        status = await tb.read("IRQ_STATUS")
        assert status == IRQ_LINK_EVENT | IRQ_FIFO_OVERFLOW, f"{where}: IRQ_STATUS {status:#x}"
        await check_irq_output(tb, status)
        record = await tb.read("OVERFLOW_EVENT")
        expected = overflow_record(tb, port, 1)
        assert record == expected, f"{where}: OVERFLOW_EVENT {record:#x}, expected {expected:#x}"
        assert await tb.read("OVERFLOW_EVENT") == 0, f"{where}: OVERFLOW_EVENT not cleared by its read"
        assert await tb.read("FAULT_STATUS") == 0, f"{where}: FAULT_STATUS set by a FIFO overflow"

        # Three flits in a row: the first is kept and two are counted, and the port's count
        # of four cycles with an event reaches the threshold of 4
        await tb.write("IRQ_STATUS", IRQ_FIFO_OVERFLOW)
        assert await tb.read("IRQ_STATUS") == IRQ_LINK_EVENT
        await tb.force_flit(m, port, flit_value(0x0F0F0F0F), cycles=3)
        await tb.cycles(6)
        record = await tb.read("OVERFLOW_EVENT")
        expected = overflow_record(tb, port, 3)
        assert record == expected, f"{where}: OVERFLOW_EVENT {record:#x} after three flits, expected {expected:#x}"
        _, _, faults = await read_link_state(tb, port)
        assert port_fault(faults, port), f"{where}: PORT_FAULT {faults} after four events"
        status = await tb.read("IRQ_STATUS")
        assert status == IRQ_LINK_EVENT | IRQ_FIFO_OVERFLOW | IRQ_PORT_FAULT, f"{where}: IRQ_STATUS {status:#x}"

        # Clear rules of the port's bit and of the interrupt
        await tb.write(f"LINK_EVENT{port}", 0x0F0F & ~INJECTION_OVERFLOW)
        assert await tb.read(f"LINK_EVENT{port}") == INJECTION_OVERFLOW
        await tb.write(f"LINK_EVENT{port}", INJECTION_OVERFLOW)
        event, ports, _ = await read_link_state(tb, port)
        assert event == 0 and ports == (0, 0), f"{where}: LINK_EVENT{port} {event:#x}, ports {ports} after the clear"
        await tb.write("IRQ_STATUS", IRQ_LINK_EVENT | IRQ_FIFO_OVERFLOW | IRQ_PORT_FAULT)
        assert await tb.read("IRQ_STATUS") == 0

        # The stalled packets are delivered once the consumer runs
        tb.egress_hold &= ~(1 << dest)
        await tb.drain(limit=3000)
        for frame in frames:
            assert dest in frame.record.delivered, f"{where}: packet {frame.ident} from {port} not delivered"
    await check_no_published_labels(tb, "after FIFO overflows")


# CLAIM: FAULT_STATUS BIT 0
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cube0_lost_status(dut):
    """FAULT_STATUS bit 0 is high exactly while one partition holds a faulty stage-m box and a
    bypassed stage-0 box, as the model computes it, and the pairs that it cuts are refused."""
    tb = await fault_setup(dut, seed=1204)
    steps = [
        ("stage-m box 3 alone", dict(stagem_box_fault=1 << 3)),
        ("stage-m box 3 and stage-0 box 20", dict(stagem_box_fault=1 << 3, stage0_box_fault=1 << 20)),
    ]
    for name, faults in steps:
        await tb.commit_faults(**faults)
        status = await tb.read("FAULT_STATUS")
        expected = int(tb.config.cube0_lost())
        assert status == expected, f"{name}: FAULT_STATUS {status:#x}, model cube_0 lost {expected}"
    assert status & CUBE0_LOST

    # Split so that the two boxes serve different partitions
    await tb.set_partitions([0x1F] * 64)
    assert not tb.config.cube0_lost()
    status = await tb.read("FAULT_STATUS")
    assert status == 0, f"FAULT_STATUS {status:#x} with the boxes in partitions 0-31 and 32-63"

    # Stage-0 box 2 joins stage-m box 3 in partition 0-31
    await tb.commit_faults(stagem_box_fault=1 << 3, stage0_box_fault=1 << 20 | 1 << 2)
    assert tb.config.cube0_lost()
    status = await tb.read("FAULT_STATUS")
    assert status == CUBE0_LOST, f"FAULT_STATUS {status:#x} with both boxes in partition 0-31"
    irq = await tb.read("IRQ_STATUS")
    assert not irq & (IRQ_OVERFLOW | IRQ_FIFO_OVERFLOW | IRQ_PORT_FAULT), f"IRQ_STATUS {irq:#x}"

    # Traffic in both halves, refusals included, as the model decides
    for source in range(tb.num_ports):
        half = source & 0x20
        tb.random_packet(source, half | tb.random.randrange(32), beats=4)
    # Ports 6 and 7 lost their stage-m box, so behind bypassed stage-0 box 2 each reaches
    # only the port of its own bit 0.
    cut = [(6, 5), (7, 4)]
    assert all(not pair_reachable(tb.config, *pair) for pair in cut)
    refused = [tb.random_packet(source, dest, beats=3) for source, dest in cut]
    for source in (4, 5, 6, 7):
        tb.random_packet(source, source ^ 2, beats=3)
    await tb.drain(limit=4000)
    for frame in refused:
        assert frame.record.outcome.status == 2 and not frame.record.delivered, f"packet {frame.ident} not refused"

    await tb.commit_faults()
    status = await tb.read("FAULT_STATUS")
    assert status == 0, f"FAULT_STATUS {status:#x} after every fault was cleared"


# CLAIM: A THRESHOLD OF 0
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_threshold_zero(dut):
    """With FAULT_THRESHOLD 0, port link events are recorded in LINK_EVENT but PORT_FAULT and
    interrupt bit 8 stay 0 and irq_o stays low, and fabric link errors make no label. The same
    stimulus at a threshold of 4 sets them."""
    tb = await fault_setup(dut, seed=1205)
    port, dest = 26, 3
    await configure(tb, threshold=0, leak=0)
    assert await tb.read("FAULT_THRESHOLD_ACTIVE") == 0
    await tb.write("IRQ_STATUS", IRQ_ALL)
    await tb.write("IRQ_ENABLE", IRQ_PORT_FAULT)
    watch = IrqWatch(tb)
    start = tb.cycle

    for _ in range(6):
        await force_injection_worm(tb, port, [single_flit_head(Header(dest=dest, source=port, path=1))], hold=16)
    await force_parity_errors(tb, *COUNTED_LINK, count=8)
    await tb.cycles(200)
    event, ports, faults = await read_link_state(tb, port)
    assert event == INJECTION_MISROUTE and ports == port_bits(port), f"LINK_EVENT{port} {event:#x}, ports {ports}"
    assert faults == (0, 0), f"PORT_FAULT {faults} with a threshold of 0"
    status = await tb.read("IRQ_STATUS")
    assert status == IRQ_LINK_EVENT, f"IRQ_STATUS {status:#x} with a threshold of 0"
    assert not watch.since(start), f"irq_o high at cycles {watch.since(start)[:5]} with only bit 8 enabled"
    await check_no_published_labels(tb, "fabric link errors with a threshold of 0")

    # The same stimulus at a threshold of 4
    await configure(tb, threshold=4)
    start = tb.cycle
    for _ in range(4):
        await force_injection_worm(tb, port, [single_flit_head(Header(dest=dest, source=port, path=1))], hold=16)
    _, _, faults = await read_link_state(tb, port)
    assert faults == port_bits(port), f"PORT_FAULT {faults} at a threshold of 4"
    assert await tb.read("IRQ_STATUS") & IRQ_PORT_FAULT
    assert watch.since(start), "irq_o never rose for interrupt bit 8"
    await force_parity_errors(tb, *COUNTED_LINK, count=4)
    labels, _ = await wait_labels(tb, covered_links([Label(*COUNTED_LINK)], tb.config.m), limit=600)
    watch.stop()
    tb.config.labels = labels
    await tb.drain(limit=200)


# CLAIM: FAULT_STATUS BIT 1 CLEARED IN THE CYCLE OF A NEW OVERFLOW
async def commit_then_access(tb, apb, delay, address, write=False, data=0):
    """FAULT_COMMIT, then one access `delay` edges after it (ApbPort). Returns the read data."""
    _, error, edge = await apb.access(tb.registers["FAULT_COMMIT"].address, write=True, data=1)
    assert not error, "FAULT_COMMIT refused"
    value, error, done = await apb.access(address, write=write, data=data, at=edge + delay)
    assert not error and done == edge + delay
    return value


async def clear_overflow(tb):
    await tb.write("IRQ_STATUS", IRQ_OVERFLOW)
    status = await tb.read("FAULT_STATUS")
    assert not status & LABEL_OVERFLOW, f"FAULT_STATUS {status:#x} after the clear of interrupt bit 2"


async def set_edge(tb, apb, name, low, high):
    """The edge after FAULT_COMMIT at which a register's overflow bit is first set.

    A read at edge e returns the state that edge e-1 left, so the bit was set at
    the edge before the first read that sees it.
    """
    address = tb.registers[name].address
    mask = LABEL_OVERFLOW if name == "FAULT_STATUS" else IRQ_OVERFLOW
    seen = {}
    for delay in range(low, high + 1):
        await clear_overflow(tb)
        seen[delay] = bool(await commit_then_access(tb, apb, delay, address) & mask)
        await tb.cycles(60)
        assert await tb.read(name) & mask, f"no new overflow after FAULT_COMMIT ({name})"
    first = [delay for delay in sorted(seen) if seen[delay]]
    if not first or first[0] == low or any(not seen[delay] for delay in seen if delay > first[0]):
        raise TestFailure(f"{name} overflow bit by read delay after FAULT_COMMIT: {seen}")
    return first[0] - 1


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_label_overflow_clear_collision(dut):
    """A ninth counted link finds the table full and sets FAULT_STATUS bit 1 and interrupt
    bit 2. Every FAULT_COMMIT purges it again with a new overflow, and a write that clears
    interrupt bit 2 in the cycle of that overflow leaves both bits set."""
    tb = await fault_setup(dut, seed=1206)
    apb = ApbPort(tb)
    await tb.commit_faults(labels=EIGHT_LABELS)
    assert not covered_links(EIGHT_LABELS, tb.config.m) & {COUNTED_LINK}
    await tb.write("IRQ_STATUS", IRQ_ALL)

    await force_parity_errors(tb, *COUNTED_LINK, count=4)
    status, waited = await wait_register(tb, "FAULT_STATUS", lambda value: value & LABEL_OVERFLOW, limit=400, step=2)
    assert status == LABEL_OVERFLOW, f"FAULT_STATUS {status:#x}"
    tb.log.info(f"label overflow {waited} cycles after the ninth link's errors")
    labels = await published_labels(tb)
    assert labels == EIGHT_LABELS, f"LABEL registers {labels} after the overflow"
    tb.config.purged = frozenset({COUNTED_LINK})
    irq = await tb.read("IRQ_STATUS")
    assert irq & IRQ_OVERFLOW, f"IRQ_STATUS {irq:#x} after the overflow"
    await tb.write("IRQ_ENABLE", IRQ_OVERFLOW)
    await tb.cycles(2)
    assert unsigned(dut.irq_o) == 1, "irq_o low with interrupt bit 2 set and enabled"

    # Only the clear of interrupt bit 2 clears bit 1
    await tb.write("IRQ_STATUS", IRQ_ALL & ~IRQ_OVERFLOW)
    assert await tb.read("FAULT_STATUS") == LABEL_OVERFLOW, "FAULT_STATUS bit 1 cleared by other IRQ_STATUS bits"
    await clear_overflow(tb)
    assert not await tb.read("IRQ_STATUS") & IRQ_OVERFLOW
    await tb.cycles(2)
    assert unsigned(dut.irq_o) == 0

    # Find the edge of the new overflow, coarsely and then exactly
    _, error, edge = await apb.access(tb.registers["FAULT_COMMIT"].address, write=True, data=1)
    assert not error
    _, coarse = await wait_register(tb, "FAULT_STATUS", lambda value: value & LABEL_OVERFLOW, limit=200, step=0)
    low, high = max(3, coarse - 4), coarse + 4
    status_edge = await set_edge(tb, apb, "FAULT_STATUS", low, high)
    irq_edge = await set_edge(tb, apb, "IRQ_STATUS", low, high)
    tb.log.info(f"after FAULT_COMMIT, FAULT_STATUS bit 1 set at edge {status_edge}, IRQ_STATUS bit 2 at {irq_edge}")

    # Clears swept across those edges
    clear_address = tb.registers["IRQ_STATUS"].address
    outcomes = {}
    for delay in range(max(3, min(status_edge, irq_edge) - 2), max(status_edge, irq_edge) + 3):
        await clear_overflow(tb)
        await commit_then_access(tb, apb, delay, clear_address, write=True, data=IRQ_OVERFLOW)
        await tb.cycles(60)
        status = await tb.read("FAULT_STATUS") & LABEL_OVERFLOW
        irq = await tb.read("IRQ_STATUS") & IRQ_OVERFLOW
        outcomes[delay] = (bool(status), bool(irq))
    tb.log.info(f"(FAULT_STATUS bit 1, IRQ_STATUS bit 2) by clear delay after FAULT_COMMIT: {outcomes}")
    for delay, (status, irq) in outcomes.items():
        assert status == (delay <= status_edge), (
            f"FAULT_STATUS bit 1 {int(status)} after a clear at edge {delay}, overflow at edge {status_edge}")
        assert irq == (delay <= irq_edge), (
            f"IRQ_STATUS bit 2 {int(irq)} after a clear at edge {delay}, overflow at edge {irq_edge}")
    await tb.write("IRQ_ENABLE", 0)
    await tb.drain(limit=200)


# CLAIM: A STAGE-M BOX FAULT THAT REPLACES A LABEL
BOX_FAULT_ROUNDS = 4
REFUSAL_WINDOW = 400  # cycles after the second commit
HEAD_OFFSETS = (4, 10, 16, 22, 28, 34)  # cycles after the second commit


async def box_fault_round(tb, source, dest, stage):
    m = tb.config.m
    box = source >> 1
    label = Label(stage=stage, link=path_links(source, dest, m)[stage])
    await tb.commit_faults(labels=[label], settle=300)
    labels = await published_labels(tb)
    assert labels == tb.config.labels, f"LABEL registers {labels}, committed {tb.config.labels}"
    after = tb.config.copy()
    after.labels = [None] * 8
    after.stagem_box_fault = 1 << box
    assert select_path(tb.config, source, dest) == SECONDARY and select_path(after, source, dest) == PRIMARY
    for config in (tb.config, after):
        assert pair_reachable(config, source, dest) and pair_reachable(config, dest, source)

    # Shadows of the second commit, written ahead so that only FAULT_COMMIT meets the traffic
    await tb.write("SW_LABEL0", 0)
    await tb.write("STAGEM_BOX_FAULT", after.stagem_box_fault)

    # Pairs that lose both paths if the ports see the box go before the label. Their sources
    # other than s take no other traffic and offer new heads at set cycles through the update.
    between = tb.config.copy()
    between.stagem_box_fault = after.stagem_box_fault
    exposed = sorted(unreachable_pairs(between))
    assert (source, dest) in exposed and (dest, source) in exposed
    senders = {}
    for first, second in exposed:
        if first != source:
            senders.setdefault(first, second)
    others = [port for port in range(tb.num_ports) if port not in senders]

    frames = [tb.random_packet(source, dest) for _ in range(8)]
    for _ in range(20):
        tb.random_packet(tb.random.choice(others), tb.random.randrange(tb.num_ports))
    await tb.cycles(tb.random.randint(10, 50))
    frames += [tb.random_packet(source, dest) for _ in range(6)]
    await tb.cycles(tb.random.randint(0, 10))

    reports = len(tb.status_events)
    await tb.write("FAULT_COMMIT", 1)
    commit = tb.cycle
    tb.config.labels = after.labels
    tb.config.stagem_box_fault = after.stagem_box_fault
    for offset in HEAD_OFFSETS:
        await tb.cycles(commit + offset - tb.cycle)
        frames += [tb.random_packet(first, second, beats=1) for first, second in senders.items()]
    await tb.cycles(commit + REFUSAL_WINDOW - tb.cycle)
    refused = [(cycle - commit, port, code, to) for cycle, port, code, to in tb.status_events[reports:]]
    tb.log.info(f"label ({stage}, {label.link}) on the primary path from {source} to {dest} replaced by "
                f"stage-m box fault {box} at cycle {commit}, reports (cycles after, port, code, dest) {refused}")
    assert not refused, (f"pair {source} to {dest}, label ({stage}, {label.link}) replaced by a fault of "
                         f"stage-m box {box}: {len(refused)} reports of reachable pairs, first ones "
                         f"(cycles after the commit, port, code, dest) {refused[:8]}")

    await tb.drain(limit=6000)
    for frame in frames:
        assert frame.tdest in frame.record.delivered, f"packet {frame.ident} from {frame.source} not delivered"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_box_fault_with_label_removed(dut):
    """A software link label on the primary path from s to d sends that pair through stage-m
    box s/2. One FAULT_COMMIT then removes the label and declares box s/2 faulty while packets
    from s to d and between random ports are in flight, and while the other sources of the
    pairs that need box s/2 under the label (d among them, sending to s) offer new heads
    every 6 cycles. Every pair is reachable before and after, so no packet is reported within
    400 cycles, and every packet is delivered exactly once and in order. Four pairs in turn,
    each with a label at one of the three stages below m."""
    tb = await fault_setup(dut, seed=1208)
    tb.board.allow_error_copies = True
    m = tb.config.m
    for _ in range(BOX_FAULT_ROUNDS):
        source, dest = tb.random.sample(range(tb.num_ports), 2)
        await box_fault_round(tb, source, dest, tb.random.randint(max(1, m - 3), m - 1))
    await tb.commit_faults(settle=300)
    assert await tb.read("STAGEM_ENABLE") == 0
