import cocotb

from faults import (
    fault_setup,
    FLIT_DATA,
    Faults,
    Probe,
    UniformLoad,
    accepted_load,
    adopt_labels,
    box_output_links,
    check_no_labels,
    head_header,
    is_data_head,
    is_valid,
    mark_affected,
    published_labels,
    resume_cycles,
)
from tb import TEST_TIMEOUT_US, TestFailure
from uk_model import SECONDARY, Label, select_path

OFFERED_LOAD = 0.60  # flits per port per cycle at the ingress
RECOVERY_LIMIT = 1500  # cycles, from the requirements
MAKE_TARGET = "make test"
STUCK_BIT = FLIT_DATA + 10


async def recovery_run(dut, seed, name, inject, expected_links):
    tb = await fault_setup(dut, seed=seed)
    tb.board.allow_error_copies = True
    faults = Faults(tb)
    load = UniformLoad(tb, OFFERED_LOAD)
    await tb.cycles(800)
    before = accepted_load(tb, 300, tb.cycle)

    start = tb.cycle
    affected = mark_affected(tb, expected_links)
    inject(faults)
    waited = await adopt_labels(tb, expected_links, limit=RECOVERY_LIMIT)
    await tb.cycles(max(0, start + RECOVERY_LIMIT - tb.cycle))
    after = accepted_load(tb, start, tb.cycle)
    load.stop()
    await tb.drain(limit=15000)
    await faults.stop_all()

    worst = resume_cycles(tb, affected, start)
    offered = load.offered_flits / (tb.num_ports * load.cycles)
    tb.log.info(
        f"recovery after a {name} ({MAKE_TARGET}): {len(affected)} affected flows resumed within "
        f"{worst} cycles (limit {RECOVERY_LIMIT}), labelled after {waited} cycles, offered load "
        f"{offered:.2f}, accepted load {before:.3f} before and {after:.3f} after the fault, "
        f"{len(tb.board.errored_copies)} error-flagged copies discarded"
    )
    assert affected, "no flow had packets outstanding across the fault"
    assert worst <= RECOVERY_LIMIT, f"affected flows resumed after {worst} cycles"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_recovery_link_fault(dut):
    stage, link = 3, 42
    await recovery_run(
        dut, 501, f"link fault on ({stage}, {link})",
        lambda faults: faults.stuck_bit(stage, link, STUCK_BIT, 1),
        {(stage, link)},
    )


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_recovery_box_fault(dut):
    stage, box = 3, 9
    links = {(stage, link) for link in box_output_links(stage, box, 6)}
    await recovery_run(
        dut, 502, f"box fault in stage-{stage} box {box}",
        lambda faults: faults.stuck_box(stage, box, STUCK_BIT, 1),
        links,
    )


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_reset_in_recovery(dut):
    tb = await fault_setup(dut, seed=503)
    tb.board.allow_error_copies = True
    faults = Faults(tb)
    load = UniformLoad(tb, OFFERED_LOAD)
    await tb.cycles(400)
    stage, link = 4, 9
    faults.stuck_bit(stage, link, STUCK_BIT, 1)
    await adopt_labels(tb, {(stage, link)}, limit=RECOVERY_LIMIT)

    # Resends on the new paths are under way when reset comes, and the fault goes with it.
    await tb.cycles(30)
    load.stop()
    await faults.stop_all()
    await tb.reset(cycles=8, abandon=True)
    tb.config.labels = [None] * 8
    assert [label for label in await published_labels(tb) if label] == [], "labels survive reset"
    for name in ("STAGEM_ENABLE", "STAGE0_BYPASS", "CRITERION_FAIL", "FAULT_STATUS"):
        value = await tb.read(name)
        assert value == 0, f"{name} = {value:#x} after reset"

    load = UniformLoad(tb, 0.3)
    await tb.cycles(600)
    load.stop()
    await tb.drain(limit=8000)
    await check_no_labels(tb, "after reset in recovery")
    tb.check()
    assert tb.board.good_copies > 0
    assert Label(stage, link) not in tb.config.labels


# STAGE-M LINK LABEL UNDER LOAD
async def link_events(tb):
    """Nonzero LINK_EVENT registers, by port."""
    low = await tb.read("LINK_EVENT_PORTS_LO")
    high = await tb.read("LINK_EVENT_PORTS_HI")
    events = {}
    for port in range(tb.num_ports):
        if (high << 32 | low) >> port & 1:
            events[port] = await tb.read(f"LINK_EVENT{port}")
    return events


async def start_long_worm(tb, port, length=16):
    """Queue a long packet at the head of a port's ingress and wait until its head is on the
    port's level-m link."""
    m = tb.config.m
    # A destination with nothing else of this port pending, so the next new head to it is this packet's
    busy = {frame.tdest for frame in tb.queues[port]}
    if tb.current[port] is not None:
        busy.add(tb.current[port].tdest)
    idle = [other for other in range(tb.num_ports)
            if other != port and other not in busy and not tb.board.pending.get((port, other))]
    dest = tb.random.choice(idle)
    frame = tb.random_packet(port, dest, beats=length)
    tb.queues[port].remove(frame)
    tb.queues[port].appendleft(frame)
    heads = []

    def watch(key, value, cycle):
        if is_data_head(value):
            header = head_header(value)
            if header.source == port and header.dest == dest and not header.retransmit:
                heads.append(cycle)

    probe = Probe(tb, {port: tb.link_flit(m, port)}, watch)
    start = tb.cycle
    while not heads:
        if tb.cycle - start > 2000:
            raise TestFailure(f"cycle watchdog: the long packet of port {port} not sent in 2000 cycles")
        await tb.cycles(1)
    probe.stop()


async def stagem_label_round(tb, port):
    m = tb.config.m
    label = Label(stage=m, link=port)
    await tb.write("SW_LABEL0", label.to_register())
    active = await tb.read("STAGEM_ACTIVE")
    assert not active >> (port >> 1) & 1, f"stage-m box {port >> 1} in the path before the label ({active:#x})"
    load = UniformLoad(tb, OFFERED_LOAD)
    await tb.cycles(tb.random.randint(100, 300))
    await start_long_worm(tb, port)

    # Flits of the port on its level-m link before the commit reaches the ports
    flits = []

    def watch(key, value, cycle):
        if is_valid(value):
            flits.append(cycle)

    probe = Probe(tb, {port: tb.link_flit(m, port)}, watch)
    start = tb.cycle
    affected = mark_affected(tb, {(m, port)})
    await tb.write("FAULT_COMMIT", 1)
    tb.config.labels = [label] + [None] * 7
    tb.log.info(f"FAULT_COMMIT of a label on level-{m} link {port} done at cycle {tb.cycle}")
    await tb.cycles(8)
    probe.stop()
    in_flight = [cycle for cycle in flits if cycle >= start]
    assert in_flight, f"no flit on level-{m} link {port} in the cycles of the commit"
    assert tb.config.stagem_enable(port >> 1) and select_path(tb.config, port, port ^ 2) == SECONDARY

    waited = await adopt_labels(tb, {(m, port)}, limit=RECOVERY_LIMIT)
    await tb.cycles(max(0, start + RECOVERY_LIMIT - tb.cycle))
    load.stop()
    await tb.drain(limit=15000)
    worst = resume_cycles(tb, affected, start)
    events = await link_events(tb)
    tb.log.info(
        f"label on level-{m} link {port}: {len(in_flight)} flits of the port on it in the commit "
        f"cycles, label published after {waited} cycles, {len(affected)} affected flows resumed "
        f"within {worst} cycles, LINK_EVENT {events}"
    )
    assert affected, "no flow had packets outstanding across the label"
    assert worst <= RECOVERY_LIMIT, f"affected flows resumed after {worst} cycles"
    assert not events, "link events with no failed link: " + ", ".join(
        f"LINK_EVENT{other} {value:#x}" for other, value in events.items())


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_stagem_link_label_under_traffic(dut):
    """A software link label on the stage-m output link of a port that is sending, committed
    under uniform load while the port's stage-m box is bypassed, with traffic from and to that
    port going on. Every accepted packet is delivered exactly once and in order with credit
    conservation checked on every link, the flows across the label resume within the recovery
    bound, and LINK_EVENT of every port reads 0. Two ports in turn, with the label cleared in
    between."""
    tb = await fault_setup(dut, seed=504)
    tb.board.allow_error_copies = True
    ports = tb.random.sample(range(tb.num_ports), 2)
    for index, port in enumerate(ports):
        if index:
            await tb.commit_faults(settle=300)
            left = [label for label in await published_labels(tb) if label is not None]
            assert not left, f"labels {left} after the label on port {ports[index - 1]} was cleared"
        await stagem_label_round(tb, port)
