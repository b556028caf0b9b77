import random

import cocotb

from faults import (
    FLIT_DATA,
    FLIT_HEAD,
    FLIT_POISON,
    FLIT_TAIL,
    FLIT_VC,
    Faults,
    Probe,
    UniformLoad,
    adopt_labels,
    bit,
    configure,
    fault_setup,
    head_header,
    is_valid,
    published_labels,
    wait_register,
)
from partitions import ApbPort, EgressRecorder, command_result, issue_command, read_active_masks, wait_command, write_refused
from tb import TEST_TIMEOUT_US, TestFailure, setup, unsigned
from uk_model import SECONDARY, Label, criterion_fails, purged_links, select_path, unreachable_pairs
from uk_model.config import PART_ERROR_ABORTED, head_allowed
from uk_model.registers import IRQ_LINK_EVENT, IRQ_PART_DONE, IRQ_PART_ERROR, IRQ_PORT_FAULT, part_abort, part_command

STUCK_BIT = FLIT_DATA + 10
LEVEL_M = 6


def body_flit(value):
    return is_valid(value) and not bit(value, FLIT_HEAD) and not bit(value, FLIT_TAIL) and not bit(value, FLIT_VC)


def data_tail(value):
    return is_valid(value) and bit(value, FLIT_TAIL) and not bit(value, FLIT_HEAD) and not bit(value, FLIT_VC)


class IrqWatch:
    """Cycles in which irq_o rises."""

    def __init__(self, tb):
        self.tb = tb
        self.rises = []
        self.level = 0
        tb.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        level = unsigned(self.tb.dut.irq_o)
        if level and not self.level:
            self.rises.append(cycle)
        self.level = level

    def first_after(self, cycle):
        return next((rise for rise in self.rises if rise > cycle), None)


class WormMonitor:
    """Every flit on all 448 fabric links, followed worm by worm.

    Each flit is checked against the partition map in force (the old map) and also against
    the map that a pending command will make (the new map). A flit that follows no head on
    its link and VC is a stray. Strays and new-map crossings are kept with their cycle, so a
    test can judge them once it knows the switch cycle.
    """

    def __init__(self, tb, new_config=None):
        self.tb = tb
        self.config = tb.config
        self.new_config = new_config
        self.handles = [(level, link, tb.link_flit(level, link))
                        for level in range(tb.config.m + 1) for link in range(tb.num_ports)]
        self.open = {}  # (level, link, vc) -> (source, dest)
        self.strays = []  # (cycle, level, link, vc, poisoned tail)
        self.new_crossings = []  # (cycle, level, link, source, dest)
        self.old_crossings = []
        self.flits = 0
        self.heads = 0
        tb.cycle_hooks.append(self.sample)

    def stop(self):
        if self.sample in self.tb.cycle_hooks:
            self.tb.cycle_hooks.remove(self.sample)

    def sample(self, cycle):
        if self.tb.in_reset:
            self.open.clear()
            return
        for level, link, handle in self.handles:
            value = unsigned(handle)
            if not is_valid(value):
                continue
            self.flits += 1
            vc = bit(value, FLIT_VC)
            key = (level, link, vc)
            if bit(value, FLIT_HEAD):
                header = head_header(value)
                self.heads += 1
                worm = (header.source, header.dest)
                self.open[key] = worm
            else:
                worm = self.open.get(key)
                if worm is None:
                    self.strays.append((cycle, level, link, vc, bool(bit(value, FLIT_POISON))))
            if worm is not None:
                source, dest = worm
                if not head_allowed(self.config, link, source, dest):
                    self.old_crossings.append((cycle, level, link, source, dest))
                if self.new_config is not None and not head_allowed(self.new_config, link, source, dest):
                    self.new_crossings.append((cycle, level, link, source, dest))
            if bit(value, FLIT_TAIL):
                self.open.pop(key, None)


class InsideLoad:
    """Bernoulli arrivals whose destinations stay inside fixed port groups."""

    def __init__(self, tb, load, groups, beats=(1, 16), depth=2):
        self.tb = tb
        self.groups = {port: sorted(group) for group in groups for port in group}
        self.beats = beats
        self.depth = depth
        self.rate = load / ((beats[0] + beats[1]) / 2 + 2)
        self.running = True
        tb.cycle_hooks.append(self.tick)

    def tick(self, cycle):
        tb = self.tb
        for port, group in self.groups.items():
            if tb.random.random() < self.rate and len(tb.queues[port]) < self.depth:
                tb.random_packet(port, tb.random.choice(group), beats=tb.random.randint(*self.beats))

    def stop(self):
        if self.tick in self.tb.cycle_hooks:
            self.tb.cycle_hooks.remove(self.tick)


async def wait_until(tb, condition, limit, what):
    start = tb.cycle
    while not condition():
        if tb.cycle - start > limit:
            raise TestFailure(f"cycle watchdog: {what} not seen after {limit} cycles")
        await tb.cycles(1)


# SWITCH AFTER AN INJECTION WATCHDOG ABORT
CUT_WATCHDOG = 600  # the injection watchdog fires well after the resend is acknowledged
CUT_TIMEOUT = 128


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr7_switch_after_injection_watchdog_abort(dut):
    tb = await fault_setup(dut, seed=431)
    tb.board.allow_error_copies = True  # the cut worm reaches port 20 closed by an aborted tail
    await configure(tb, watchdog=CUT_WATCHDOG, timeout=CUT_TIMEOUT)
    await tb.set_partitions([0x1F] * 64)
    split = [0x0F] * 32 + [0x1F] * 32
    new_config = tb.config.copy()
    new_config.free_mask = [(mask | 1) & 0x3F for mask in split]
    monitor = WormMonitor(tb, new_config)
    irq = IrqWatch(tb)
    await tb.write("IRQ_STATUS", 0x1FF)
    await tb.write("IRQ_ENABLE", IRQ_PART_DONE | IRQ_PART_ERROR)
    for port in range(32):
        await tb.write(f"PART_MASK{port}", split[port])
    load = InsideLoad(tb, 0.3, [range(32, 64)])

    # The tail of a worm from 5 to 20 is lost on 5's injection link (level m while stage m is
    # bypassed). The region 0-31 is split at once, so 5 and 20 end up in different halves.
    source, dest = 5, 20
    faults = Faults(tb)
    cut = faults.drop_flits(LEVEL_M, source, data_tail, count=1)
    frame = tb.random_packet(source, dest, beats=8)
    await wait_until(tb, lambda: cut.changed == 1, 300, "the dropped tail")
    cut_cycle = tb.cycle
    cut.stop()
    await tb.write("PART_CMD", part_command(0, 0x1F))
    go = tb.cycle
    # The masks in use read as the new ones from the edge after the switch, so the switch
    # took place no later than the read that first sees them.
    while await tb.read("PART_MASK_ACTIVE0") != split[0]:
        if tb.cycle - go > 6000:
            raise TestFailure("cycle watchdog: the split did not switch within 6000 cycles")
    switch = tb.cycle
    status = await wait_command(tb, 6000)
    assert command_result(status) == (True, False, 0), f"split: PART_STATUS {status:#x}"
    await tb.cycles(4)
    done = irq.first_after(go)
    assert done is not None, f"no done interrupt after the split (irq_o rose at {irq.rises})"
    tb.config.free_mask = list(new_config.free_mask)
    monitor.config = new_config

    # Run past the point at which the injection watchdog would send its aborted tail.
    await tb.cycles(max(0, cut_cycle + CUT_TIMEOUT + CUT_WATCHDOG + 400 - tb.cycle))
    refused = tb.random_packet(source, dest, beats=2)
    inside = tb.random_packet(source, 9, beats=2)
    load.stop()
    await tb.drain(limit=6000)
    monitor.stop()

    region_strays = [entry for entry in monitor.strays if entry[2] < 32]
    late_strays = [entry for entry in region_strays if entry[0] >= switch]
    crossings = [entry for entry in monitor.new_crossings if entry[0] >= switch]
    tb.log.info(
        f"tail cut at {cut_cycle}, go at {go}, switch seen at {switch}, done interrupt at {done}; strays in the region "
        f"{region_strays[:6]}; {monitor.heads} heads checked"
    )
    assert frame.record.delivered.get(dest) is not None and frame.record.delivered[dest] < switch
    assert refused.record.outcome.status == 1 and 9 in inside.record.delivered
    assert not monitor.old_crossings, f"flits across the old map: {monitor.old_crossings[:5]}"
    assert not crossings, f"flits of worms across the new boundary after the switch: {crossings[:5]}"
    assert not late_strays, (
        f"flits of a worm from before the switch entered the region after it (cycle, level, link, vc, "
        f"aborted tail): {late_strays[:5]}, switch seen at cycle {switch}"
    )


# NEW STAGE-M BOX AFTER A MERGE
DETOUR_LABEL = Label(stage=4, link=2)  # lies in 0-15 and cuts primary paths from 16-31 into 0-15
SLOW_LABEL = Label(stage=3, link=0b101100)  # lies in 32-63
SLOW_PORT = 60
HALF_MASKS = [0x0F] * 32 + [0x1F] * 32
MERGED_MASKS = [0x1F] * 64


def queue_detours(tb):
    """One packet at the head of every source of 16-31 on a pair that needs the secondary path."""
    frames = []
    for source in range(16, 32):
        dests = [dest for dest in range(16) if select_path(tb.config, source, dest) == SECONDARY]
        if dests:
            frame = tb.random_packet(source, tb.random.choice(dests), beats=3)
            tb.queues[source].remove(frame)
            tb.queues[source].appendleft(frame)
            frames.append(frame)
    return frames


async def merge_with_detours(tb):
    go = await issue_command(tb, MERGED_MASKS, base=0, region=0x1F)
    # The hold starts on the 2nd edge, so packets offered now wait for the new map.
    await tb.cycles(3)
    tb.config.free_mask = [(mask | 1) & 0x3F for mask in MERGED_MASKS]
    frames = queue_detours(tb)
    assert frames, "model: no pair of the merged partition needs the secondary path"
    status = await wait_command(tb, 4000)
    assert command_result(status) == (True, False, 0), f"merge: PART_STATUS {status:#x}"
    return go, frames


async def split_halves(tb):
    await issue_command(tb, HALF_MASKS, base=0, region=0x1F)
    status = await wait_command(tb, 4000)
    assert command_result(status) == (True, False, 0), f"split: PART_STATUS {status:#x}"
    tb.config.free_mask = [(mask | 1) & 0x3F for mask in HALF_MASKS]


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr8_merge_needs_new_stagem_box(dut):
    tb = await fault_setup(dut, seed=432)
    tb.tready_probability = 0.9
    await tb.set_partitions(HALF_MASKS)
    await tb.commit_faults(labels=[DETOUR_LABEL, SLOW_LABEL])
    enable = await tb.read("STAGEM_ENABLE")
    assert enable == tb.config.stagem_enable_mask() == 0xFFFF00FF, f"STAGEM_ENABLE {enable:#x}"
    load = InsideLoad(tb, 0.3, [range(0, 16), range(16, 32)])

    # Keep the fault manager busy: worms to a held consumer in 32-63 keep its stage-m boxes
    # from leaving when their label is cleared, so that update waits in the fabric.
    tb.egress_hold = 1 << SLOW_PORT
    for source in range(32, 48):
        tb.random_packet(source, SLOW_PORT, beats=16)
    await tb.cycles(150)
    slots = [DETOUR_LABEL] + [None] * 7
    for index, label in enumerate(slots):
        await tb.write(f"SW_LABEL{index}", label.to_register() if label else 0)
    await tb.write("FAULT_COMMIT", 1)
    tb.config.labels = slots
    await tb.cycles(40)

    # The consumer starts again on its own schedule, because a merge that waits for the
    # fault manager's update cannot finish before it.
    release = tb.cycle + 500

    def restart_consumer(cycle):
        if cycle >= release:
            tb.egress_hold = 0
            tb.cycle_hooks.remove(restart_consumer)

    tb.cycle_hooks.append(restart_consumer)
    _, first = await merge_with_detours(tb)
    await tb.cycles(max(0, release + 200 - tb.cycle))
    refusals = [event for event in tb.status_events if event[2] in (1, 2)]
    assert not refusals, (
        f"healthy pairs refused after the merge while the fault manager was busy (cycle, port, code, "
        f"dest): {refusals[:6]}")

    # A split and a second merge under traffic, once the fabric has the enables in use.
    mask = tb.config.stagem_enable_mask()
    await wait_register(tb, "STAGEM_ACTIVE", lambda value: value == mask, limit=3000)
    await split_halves(tb)
    await tb.cycles(200)
    _, second = await merge_with_detours(tb)
    await tb.cycles(200)
    load.stop()
    await tb.drain(limit=12000)
    refusals = [event for event in tb.status_events if event[2] in (1, 2)]
    assert not refusals, f"healthy pairs refused (cycle, port, code, dest): {refusals[:6]}"
    assert all(frame.record.delivered for frame in first + second)
    enable = await tb.read("STAGEM_ENABLE")
    assert enable == tb.config.stagem_enable_mask(), f"STAGEM_ENABLE {enable:#x}, model {tb.config.stagem_enable_mask():#x}"


# NINE LINK FAULTS
# Eight links with no two in one box and no pair failing the criterion, and a ninth that fails
# it with (2, 28), so 32 pairs are cut once the ninth is purged.
EIGHT_LINKS = [(5, 7), (2, 28), (2, 50), (2, 17), (4, 53), (3, 15), (4, 23), (4, 12)]
NINTH_LINK = (5, 5)
OFFERED_LOAD = 0.60


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr9_ninth_fault_purged(dut):
    tb = await fault_setup(dut, seed=433)
    tb.board.allow_error_copies = True
    faults = Faults(tb)
    labels = [Label(stage=stage, link=link) for stage, link in EIGHT_LINKS]
    ninth = Label(stage=NINTH_LINK[0], link=NINTH_LINK[1])
    assert not any(criterion_fails(a, b, 6) for a in labels for b in labels if a != b)
    final = tb.config.copy()
    final.labels = list(labels)
    final.purged = frozenset({NINTH_LINK})
    cut = sorted(unreachable_pairs(final))
    assert len(cut) == 32, f"model: {len(cut)} pairs cut"

    load = UniformLoad(tb, OFFERED_LOAD)
    await tb.cycles(300)
    for stage, link in EIGHT_LINKS:
        faults.stuck_bit(stage, link, STUCK_BIT, 1)
    held = await adopt_labels(tb, set(EIGHT_LINKS), limit=2500)
    tb.log.info(f"eight labels published after {held} cycles")
    await tb.cycles(200)

    # The ninth finds no free slot. Until the model knows the purge, a packet on a pair it
    # cuts may be delivered, refused or dropped.
    tb.board.uncertain = {pair: (2, 5) for pair in cut}
    tb.board.allow_status_for_pairs(cut, 2, 5)
    ninth_start = tb.cycle
    faults.stuck_bit(NINTH_LINK[0], NINTH_LINK[1], STUCK_BIT, 1)
    _, waited = await wait_register(tb, "FAULT_STATUS", lambda value: value >> 1 & 1, limit=1500)
    published = await published_labels(tb)
    purged = purged_links(set(EIGHT_LINKS) | {NINTH_LINK}, published, 6)
    assert purged == {NINTH_LINK}, f"labels {published}, so the purged links are {sorted(purged)}"
    # No register shows the purge reaching the ports, so the model takes it after a margin
    # for the update sequence.
    await tb.cycles(400)
    tb.config.labels = published
    tb.config.purged = purged
    tb.board.uncertain = {}
    tb.log.info(f"ninth fault overflowed the table {waited} cycles after it started")

    await tb.cycles(1500)
    load.stop()
    await tb.drain(limit=5000)
    await faults.stop_all()
    late = [record for record in tb.board.records
            if record.ingress_cycle and record.ingress_cycle > ninth_start + 300
            and (record.packet.source, record.packet.dest) in set(cut)]
    reported = sum(1 for record in tb.board.records if record.reported)
    tb.log.info(
        f"{tb.board.good_copies} copies delivered, {len(late)} later packets on cut pairs, "
        f"{reported} outstanding packets reported, {len(tb.board.errored_copies)} error copies discarded"
    )
    # A packet the model already saw cut was matched to its code-2 report in the drain. One
    # offered before the model took the purge must have been refused all the same.
    assert late, "no packet offered on a cut pair after the purge"
    assert not any(record.delivered for record in late), "a packet on a cut pair was delivered"
    assert all(record.reported == 2 or record.outcome.status == 2 for record in late)


# PORT LINK EVENTS
INJECTION_PARITY = 1 << 0
EJECTION_WATCHDOG = 1 << 10


async def port_fault(tb, port):
    name = "PORT_FAULT_LO" if port < 32 else "PORT_FAULT_HI"
    return (await tb.read(name)) >> (port % 32) & 1


async def check_no_labels(tb, where):
    labels = [label for label in await published_labels(tb) if label is not None]
    assert not labels, f"{where}: labels {labels} published for a port link"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr10_injection_parity_counted(dut):
    tb = await fault_setup(dut, seed=434)
    tb.board.allow_error_copies = True  # a poisoned body ends its packet with tuser[0]
    faults = Faults(tb)
    threshold = 4
    await configure(tb, threshold=threshold, leak=0, timeout=200)
    port, dest = 12, 40
    name = f"LINK_EVENT{port}"
    await tb.write("IRQ_STATUS", 0x1FF)
    assert await tb.read(name) == 0
    # Stage m is bypassed after reset, so level m carries the injection link to stage m-1.
    for event in range(1, threshold + 1):
        upset = faults.flip_flits(LEVEL_M, port, 1 << (FLIT_DATA + 3), count=1, select=body_flit)
        tb.random_packet(port, dest, beats=6)
        await tb.drain(limit=3000)
        assert upset.changed == 1, "the data bit was not flipped"
        await tb.cycles(8)
        value = await tb.read(name)
        irq = await tb.read("IRQ_STATUS")
        fault = await port_fault(tb, port)
        tb.log.info(f"after {event} parity events: {name} {value:#x}, IRQ_STATUS {irq:#x}, port fault {fault}")
        assert value == INJECTION_PARITY, f"{name} = {value:#x} after {event} injection parity events"
        assert irq & IRQ_LINK_EVENT, f"IRQ_STATUS {irq:#x}: no link event interrupt"
        assert fault == int(event >= threshold), f"PORT_FAULT bit {fault} after {event} events, threshold {threshold}"
        assert bool(irq & IRQ_PORT_FAULT) == (event >= threshold), f"IRQ_STATUS {irq:#x} after {event} events"
        await tb.write(name, 0xF0F)
        assert await tb.read(name) == 0, f"{name} not cleared by writing ones"
    ports = (await tb.read("LINK_EVENT_PORTS_LO"), await tb.read("LINK_EVENT_PORTS_HI"))
    assert ports == (0, 0), f"LINK_EVENT_PORTS {ports} after the clear"
    assert await tb.read(f"LINK_EVENT{dest}") == 0
    await check_no_labels(tb, "after injection parity events")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr10_ejection_watchdog_counted(dut):
    tb = await fault_setup(dut, seed=435)
    faults = Faults(tb)
    threshold, watchdog = 2, 64
    await configure(tb, watchdog=watchdog, threshold=threshold, leak=0)
    port = 27
    name = f"LINK_EVENT{port}"
    await tb.write("IRQ_STATUS", 0x1FF)
    assert await tb.read(name) == 0
    for event in range(1, threshold + 1):
        # The port's receiver takes a flit and its credit is lost on the way back, so only the
        # sender's watchdog on the ejection link restores it.
        lost = faults.drop_credits(0, port, vc=0, count=1)
        for source in (1, 2):
            tb.random_packet(source, port, beats=8)
        await tb.drain(limit=3000)
        assert lost.changed == 1, "no credit was dropped"
        await tb.cycles(4 * watchdog)
        value = await tb.read(name)
        irq = await tb.read("IRQ_STATUS")
        fault = await port_fault(tb, port)
        bypass = await tb.read("STAGE0_BYPASS")
        tb.log.info(f"after {event} lost credits: {name} {value:#x}, IRQ_STATUS {irq:#x}, port fault {fault}, "
                    f"STAGE0_BYPASS {bypass:#x}")
        assert value & EJECTION_WATCHDOG, f"{name} = {value:#x}: no ejection watchdog after {event} lost credits"
        assert value == EJECTION_WATCHDOG, f"{name} = {value:#x}, only the ejection watchdog expected"
        assert irq & IRQ_LINK_EVENT, f"IRQ_STATUS {irq:#x}: no link event interrupt"
        assert fault == int(event >= threshold), f"PORT_FAULT bit {fault} after {event} expiries, threshold {threshold}"
        assert bool(irq & IRQ_PORT_FAULT) == (event >= threshold), f"IRQ_STATUS {irq:#x} after {event} expiries"
        await tb.write(name, 0xF0F)
    for source in (1, 2, 40):
        tb.random_packet(source, port, beats=4)
    await tb.drain(limit=3000)


# LABELS CLEARED AND SET UNDER TRAFFIC
# Stage-1 links 0, 2, ... 14: every even source sends to ports 0-15 on the secondary path
# while the labels are held, and the even ports among 0-15 answer some of them there. No two
# labels fail the criterion.
SWITCH_LABELS = [Label(stage=1, link=link) for link in range(0, 16, 2)]
SWITCH_SOURCES = list(range(0, 64, 2))
SWITCH_DESTS = range(16)
SWITCH_ROUNDS = 6
SWITCH_PHASE = 250
SWITCH_RATE = 0.05  # short packets per cycle from each labelled source, so its link is often idle


class SecondaryTraffic:
    """Short packets between the labelled sources and ports 0-15 at random times.

    Data from those sources to 0-15 and some acknowledgments back take the exchange path
    while the labels are held, so a data head or an acknowledgment can be routed there in
    any cycle, including the one in which the labels are cleared. The injection links are
    idle often enough for the boxes to leave.
    """

    def __init__(self, tb, sources, rate):
        self.tb = tb
        self.sources = list(sources)
        self.rate = rate
        tb.cycle_hooks.append(self.tick)

    def tick(self, cycle):
        tb = self.tb
        draw = tb.random.random
        for source in self.sources:
            if draw() < self.rate and len(tb.queues[source]) < 2:
                tb.random_packet(source, tb.random.choice(SWITCH_DESTS), beats=tb.random.randint(1, 2))
        for source in SWITCH_DESTS:
            if draw() < self.rate and len(tb.queues[source]) < 2:
                tb.random_packet(source, tb.random.choice(self.sources), beats=1)

    def stop(self):
        if self.tick in self.tb.cycle_hooks:
            self.tb.cycle_hooks.remove(self.tick)


async def wait_published(tb, slots, limit):
    """Wait until LABEL holds exactly the committed slots; an automatic label never matches."""
    start = tb.cycle
    while True:
        published = await published_labels(tb)
        status = await tb.read("FAULT_STATUS")
        if published == slots and not status:
            return tb.cycle - start
        if tb.cycle - start > limit:
            raise TestFailure(
                f"cycle watchdog: LABEL {published}, FAULT_STATUS {status:#x} after {limit} cycles, "
                f"committed {slots}"
            )
        await tb.cycles(8)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr11_labels_toggled_under_traffic(dut):
    tb = await fault_setup(dut, seed=436)
    # Labels set under traffic cut the worms on their links, which are resent. A healthy box
    # that leaves cuts nothing, so no error copy may arrive while the labels are cleared.
    tb.board.allow_error_copies = True
    # With a threshold of one, a single event on a healthy link publishes a label.
    await configure(tb, threshold=1)
    assert not any(criterion_fails(a, b, 6) for a in SWITCH_LABELS for b in SWITCH_LABELS if a != b)
    load = UniformLoad(tb, 0.2)
    busy = SecondaryTraffic(tb, SWITCH_SOURCES, SWITCH_RATE)

    # A head with the path bit set leaves a stage-m box in the path on link source ^ 1. One
    # seen on its source's own level-m link has passed a box that was out of the path, and
    # stage m-1 drops it as a misroute.
    bypassed = []
    exchanged = [0]

    def watch(key, value, cycle):
        if is_valid(value) and bit(value, FLIT_HEAD):
            header = head_header(value)
            if header.path and key[1] == header.source:
                bypassed.append((cycle, header.source, header.dest, "ack" if header.ack else "data"))
            elif header.path:
                exchanged[0] += 1

    probe = Probe(tb, {(LEVEL_M, link): tb.link_flit(LEVEL_M, link) for link in range(tb.num_ports)}, watch)
    await tb.cycles(200)
    cleared = []  # (first, last) cycles of the phases with no labels
    for round_index in range(SWITCH_ROUNDS):
        for labels in (SWITCH_LABELS, []):
            slots = list(labels) + [None] * (8 - len(labels))
            for index, label in enumerate(slots):
                await tb.write(f"SW_LABEL{index}", label.to_register() if label else 0)
            await tb.write("FAULT_COMMIT", 1)
            tb.config.labels = slots
            start = tb.cycle
            waited = await wait_published(tb, slots, limit=2000)
            await tb.cycles(SWITCH_PHASE)
            active = await tb.read("STAGEM_ACTIVE")
            tb.log.info(f"round {round_index}, {len(labels)} labels published after {waited} cycles, "
                        f"STAGEM_ACTIVE {active:#x}")
            if not labels:
                cleared.append((start, tb.cycle))
    busy.stop()
    load.stop()
    await tb.drain(limit=10000)
    probe.stop()
    tb.log.info(f"{exchanged[0]} heads exchanged at stage m, and these passed a box out of the path: {bypassed[:8]}")
    assert exchanged[0] > 0, "no head took the exchange path, so nothing was tested"
    assert not bypassed, (
        f"{len(bypassed)} heads routed to the exchange reached stage m-1 after their box left "
        f"(cycle, source, dest, kind): {bypassed[:5]}")
    await wait_published(tb, [None] * 8, limit=100)
    ports = (await tb.read("LINK_EVENT_PORTS_LO"), await tb.read("LINK_EVENT_PORTS_HI"))
    assert ports == (0, 0), f"port link events on healthy links: LINK_EVENT_PORTS {ports[0]:#x} {ports[1]:#x}"
    in_clear = [entry for entry in tb.board.errored_copies
                if any(first <= entry[2] <= last for first, last in cleared)]
    tb.log.info(f"{tb.board.good_copies} copies delivered, {len(tb.board.errored_copies)} error copies "
                f"after label sets, {len(in_clear)} while the labels were cleared")
    assert not in_clear, f"error-flagged copies while healthy boxes left the path: {in_clear[:5]}"


# EXCHANGE HEADS SWEPT ACROSS A LABEL CLEAR
# While SWITCH_LABELS are held, data from the even sources 16-62 to the odd ports 1-15 and
# acknowledgments from the even ports 0-14 to the odd sources 1-15 take the exchange path,
# and nothing else does. Each sweep packet starts, and each held consumer is released, at
# its own offset from the edge that completes the clearing FAULT_COMMIT. At zero load a
# port commits a head a fixed number of cycles after it starts, so some head is committed
# in every cycle around the one in which the ports and the fabric see the enables fall.
SWEEP_ROUNDS = 8
SWEEP_DATA_SOURCES = list(range(16, 64, 2))  # stage-m boxes 8-31
SWEEP_ACK_PAIRS = [(2 * index + 1, 14 - 2 * index) for index in range(8)]  # stage-m boxes 0-7
SWEEP_ACK_DESTS = {dest for _, dest in SWEEP_ACK_PAIRS}
SWEEP_BEATS = 4
SWEEP_SPAN = 40  # cycles after the commit that cover every offset
SWEEP_LEAD = 12  # cycles from the end of the shadow writes to the clearing commit


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_exchange_heads_swept_across_label_clear(dut):
    tb = await fault_setup(dut, seed=439)
    apb = ApbPort(tb)
    commit_address = tb.registers["FAULT_COMMIT"].address
    data_first = {}  # (round, source) -> path bit of the first data head at level m
    ack_first = {}  # (round, dest) -> path bit of the first acknowledgment head from dest
    bypassed = []
    current = [None]

    def watch(key, value, cycle):
        if not (is_valid(value) and bit(value, FLIT_HEAD)):
            return
        header = head_header(value)
        if header.path and key[1] == header.source:
            bypassed.append((cycle, header.source, header.dest, "ack" if header.ack else "data"))
        if current[0] is None:
            return
        if header.ack and header.source in SWEEP_ACK_DESTS:
            ack_first.setdefault((current[0], header.source), header.path)
        elif not header.ack and header.source in SWEEP_DATA_SOURCES:
            data_first.setdefault((current[0], header.source), header.path)

    probe = Probe(tb, {(LEVEL_M, link): tb.link_flit(LEVEL_M, link) for link in range(tb.num_ports)}, watch)
    held_mask = sum(1 << dest for dest in SWEEP_ACK_DESTS)
    data_offsets = {}  # (round, source) -> offset
    ack_offsets = {}  # (round, dest) -> offset
    for round_index in range(SWEEP_ROUNDS):
        # Labels in, and every stage-m box in the path.
        current[0] = None
        slots = list(SWITCH_LABELS)
        for index, label in enumerate(slots):
            await tb.write(f"SW_LABEL{index}", label.to_register())
        await tb.write("FAULT_COMMIT", 1)
        tb.config.labels = slots
        await wait_published(tb, slots, limit=2000)
        await wait_register(tb, "STAGEM_ACTIVE", lambda value: value == 0xFFFFFFFF, limit=2000)
        await tb.cycles(50)

        # One packet waits in front of each held consumer, so its acknowledgment leaves on
        # the release.
        tb.egress_hold |= held_mask
        for source, dest in SWEEP_ACK_PAIRS:
            tb.random_packet(source, dest, beats=SWEEP_BEATS)
        await tb.cycles(120)
        for index in range(8):
            await tb.write(f"SW_LABEL{index}", 0)

        # Offsets r to r + 23 for data, and 4i + r mod 4 for the acknowledgments.
        edge = tb.cycle + SWEEP_LEAD
        starts = {}
        for index, source in enumerate(SWEEP_DATA_SOURCES):
            offset = round_index + index
            data_offsets[(round_index, source)] = offset
            starts.setdefault(edge + offset, []).append(("data", source))
        for index, (source, dest) in enumerate(SWEEP_ACK_PAIRS):
            offset = 4 * index + round_index % 4
            ack_offsets[(round_index, dest)] = offset
            starts.setdefault(edge + offset, []).append(("release", dest))

        def start(cycle):
            for kind, port in starts.pop(cycle, []):
                if kind == "data":
                    tb.random_packet(port, 1 + 2 * (port // 2 % 8), beats=SWEEP_BEATS)
                else:
                    tb.egress_hold &= ~(1 << port)
            if not starts:
                tb.cycle_hooks.remove(start)

        tb.cycle_hooks.append(start)
        current[0] = round_index
        _, error, completed = await apb.access(commit_address, write=True, data=1, at=edge)
        assert not error and completed == edge, f"clearing commit at edge {completed}, error {error}"
        tb.config.labels = [None] * 8
        await tb.cycles(SWEEP_SPAN)
        assert not starts, f"sweep starts left over: {sorted(starts)}"
        await wait_published(tb, [None] * 8, limit=2000)
        await tb.drain(limit=5000)
        assert tb.egress_hold == 0
        await wait_register(tb, "STAGEM_ACTIVE", lambda value: value == 0, limit=3000)
        tb.log.info(f"round {round_index}: data paths by offset "
                    f"{sorted((data_offsets[(round_index, s)], data_first.get((round_index, s))) for s in SWEEP_DATA_SOURCES)}, "
                    f"acknowledgment paths by offset "
                    f"{sorted((ack_offsets[(round_index, d)], ack_first.get((round_index, d))) for d in SWEEP_ACK_DESTS)}")
    current[0] = None
    await tb.cycles(50)
    probe.stop()

    assert not bypassed, (
        f"{len(bypassed)} heads routed to the exchange reached stage m-1 after their box left "
        f"(cycle, source, dest, kind): {bypassed[:5]}")
    ports = (await tb.read("LINK_EVENT_PORTS_LO"), await tb.read("LINK_EVENT_PORTS_HI"))
    assert ports == (0, 0), f"port link events on healthy links: LINK_EVENT_PORTS {ports[0]:#x} {ports[1]:#x}"
    assert not tb.board.errored_copies, f"error-flagged copies: {tb.board.errored_copies[:5]}"

    # The sweep must straddle the clear in every round: each data head started at an offset
    # below the boundary took the exchange path, each one at or above it the primary path,
    # and the last exchange offset and the first primary offset are adjacent.
    missing = [key for key in data_offsets if key not in data_first]
    assert not missing, f"no data head seen at level m for (round, source) {missing[:5]}"
    for round_index in range(SWEEP_ROUNDS):
        paths = sorted((data_offsets[key], data_first[key]) for key in data_offsets if key[0] == round_index)
        exchanged = [offset for offset, path in paths if path]
        straight = [offset for offset, path in paths if not path]
        assert exchanged and straight, f"round {round_index}: the data sweep missed the clear, {paths}"
        assert max(exchanged) + 1 == min(straight), f"round {round_index}: data paths not split at one cycle, {paths}"
    missing = [key for key in ack_offsets if key not in ack_first]
    assert not missing, f"no acknowledgment head seen at level m for (round, dest) {missing[:5]}"
    # The clear is published a fixed number of edges after the commit, so the same split
    # holds for the acknowledgments over all rounds.
    ack_paths = sorted((ack_offsets[key], ack_first[key]) for key in ack_offsets)
    exchanged = [offset for offset, path in ack_paths if path]
    straight = [offset for offset, path in ack_paths if not path]
    assert exchanged and straight, f"the acknowledgment sweep missed the clear, {ack_paths}"
    assert max(exchanged) + 1 == min(straight), f"acknowledgment paths not split at one cycle, {ack_paths}"


# PARTITION COMMAND ABORTED BY SOFTWARE
WATCHED = range(0, 16)
ISOLATION_MASKS = [0x0F] * 32 + [0x1F] * 32  # P 0-15, Q 16-31, R 32-63
R_HALVES = [0x0F] * 64
STALLED_PORT = 50
ABORT_START = 40


def watched_schedule(seed, length):
    rng = random.Random(seed)
    schedule = []
    serial = 0
    for source in WATCHED:
        cycle = rng.randrange(16)
        for _ in range(length):
            beats = rng.randint(1, 16)
            serial += 1
            payload = [serial << 8 | source] + [rng.getrandbits(32) for _ in range(beats - 1)]
            schedule.append((cycle, source, rng.choice(WATCHED), payload))
            cycle += beats + rng.randrange(4, 64)
    return sorted(schedule, key=lambda entry: (entry[0], entry[1]))


class Scheduler:
    """Queues the watched packets from the ingress loop, so both runs offer them alike."""

    def __init__(self, tb, schedule):
        self.tb = tb
        self.schedule = schedule
        self.origin = None
        self.next = 0
        tb.cycle_hooks.append(self.sample)

    def start(self, origin):
        self.origin = origin
        self.next = 0

    def sample(self, cycle):
        if self.origin is None:
            return
        while self.next < len(self.schedule) and self.origin + self.schedule[self.next][0] <= cycle:
            _, source, dest, payload = self.schedule[self.next]
            self.tb.send(source, dest, payload)
            self.next += 1

    def done(self):
        return self.origin is not None and self.next == len(self.schedule)


async def abort_in_r(tb):
    """A split of R that cannot drain behind a held consumer, ended by software."""
    refused_idle = await write_refused(tb, "PART_CMD", part_abort())
    idle_status = await tb.read("PART_STATUS")
    rng = random.Random(812)
    tb.egress_hold = 1 << STALLED_PORT
    for source in range(32, 64):
        if source != STALLED_PORT:
            tb.random_packet(source, STALLED_PORT if source < 40 else rng.randrange(32, 64), beats=8)
    await tb.cycles(60)
    await tb.write("IRQ_STATUS", IRQ_PART_DONE | IRQ_PART_ERROR)
    await issue_command(tb, R_HALVES, base=32, region=0x1F)
    await tb.cycles(300)
    busy = await tb.read("PART_STATUS")
    refused = await write_refused(tb, "PART_CMD", part_abort())
    try:
        status = await wait_command(tb, 300)
    except TestFailure as error:
        tb.log.error(str(error))
        status = None
    tb.egress_hold = 0
    irq = await tb.read("IRQ_STATUS")
    masks = await read_active_masks(tb, (32, 40, 48, 63))
    if status is not None:
        # The old map holds: pairs across the would-be split are delivered.
        for source in (33, 49):
            tb.random_packet(source, source ^ 0x10, beats=3)
    return refused_idle, idle_status, busy, refused, status, irq, masks


async def watched_run(tb, scheduler, recorder, busy):
    await tb.reset(cycles=5, abandon=True)
    tb.config.free_mask = [0x3F] * 64
    tb.config.labels = [None] * 8
    await tb.cycles(5)
    await tb.set_partitions(ISOLATION_MASKS)
    origin = tb.reset_release_cycle + 400
    while tb.cycle < origin - ABORT_START:
        await tb.cycles(1)
    scheduler.start(origin)
    recorder.start(origin)
    outcome = None
    failure = None
    try:
        if busy:
            outcome = await abort_in_r(tb)
        while not scheduler.done():
            await tb.cycles(10)
        await tb.drain(limit=8000)
    except TestFailure as error:
        failure = error
    recorder.enabled = False
    scheduler.origin = None
    return outcome, failure


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_cr12_abort_waiting_command(dut):
    tb = await setup(dut, seed=437)
    schedule = watched_schedule(seed=438, length=8)
    scheduler = Scheduler(tb, schedule)
    recorder = EgressRecorder(tb, WATCHED)

    _, failure = await watched_run(tb, scheduler, recorder, busy=False)
    if failure:
        raise failure
    alone = (list(recorder.beats), list(recorder.accepted))
    outcome, failure = await watched_run(tb, scheduler, recorder, busy=True)
    beats, accepted = recorder.beats, recorder.accepted
    differ = sum(1 for first, second in zip(alone[0], beats) if first != second) + abs(len(alone[0]) - len(beats))
    tb.log.info(f"{len(alone[0])} egress beats of 0-15, {differ} moved; R outcome {outcome}")
    if outcome is None:
        raise failure
    refused_idle, idle_status, busy, refused, status, irq, masks = outcome
    assert not refused_idle and idle_status == 0x2, (
        f"abort while idle: PSLVERR {refused_idle}, PART_STATUS {idle_status:#x} (done of the setup expected)")
    assert busy & 1, f"PART_STATUS {busy:#x}: the command behind the held consumer is not waiting"
    assert not refused, "PART_CMD with the abort bit refused while busy"
    assert status is not None, "the command was still busy 300 cycles after the abort"
    assert command_result(status) == (False, True, PART_ERROR_ABORTED), f"after the abort: PART_STATUS {status:#x}"
    assert irq & IRQ_PART_ERROR and not irq & IRQ_PART_DONE, f"IRQ_STATUS {irq:#x}"
    assert masks == {32: 0x1F, 40: 0x1F, 48: 0x1F, 63: 0x1F}, f"active masks after the abort {masks}"
    assert alone[0], "the watched partition delivered nothing"
    assert differ == 0, f"{differ} egress beats of 0-15 moved while R's command waited and was aborted"
    assert alone[1] == accepted, "ingress acceptance of 0-15 moved"
    if failure:
        raise failure


# STAGE-M LABELS ON SATURATED SOURCES
LEVEL_M_LABELS = [Label(stage=6, link=link) for link in (0, 2, 4, 6, 8, 10)]


class SaturatedSources:
    """Keeps two packets queued at each given source, to random destinations."""

    def __init__(self, tb, sources):
        self.tb = tb
        self.sources = list(sources)
        tb.cycle_hooks.append(self.tick)

    def tick(self, cycle):
        for source in self.sources:
            if len(self.tb.queues[source]) < 2:
                self.tb.random_packet(source, self.tb.random.randrange(self.tb.num_ports),
                                      beats=self.tb.random.randint(4, 16))

    def stop(self):
        if self.tick in self.tb.cycle_hooks:
            self.tb.cycle_hooks.remove(self.tick)


# The fabric checker stops the simulator when it fails, so this test stays last in the module.
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_level_m_labels_toggled_saturated(dut):
    """Stage-m output labels on saturated sources, set while stage m is bypassed and cleared.

    Each phase lasts a fixed time, so a clear can come while the set before it still waits for
    the stage-m boxes, which the register map allows (both commits are applied in order).
    """
    tb = await fault_setup(dut, seed=436)
    tb.board.allow_error_copies = True  # each set cuts the worms on the injection links it labels
    await configure(tb, threshold=1)
    load = UniformLoad(tb, 0.3)
    busy = SaturatedSources(tb, [label.link for label in LEVEL_M_LABELS])
    await tb.cycles(200)
    for round_index in range(3):
        for labels in (LEVEL_M_LABELS, []):
            slots = list(labels) + [None] * (8 - len(labels))
            for index, label in enumerate(slots):
                await tb.write(f"SW_LABEL{index}", label.to_register() if label else 0)
            await tb.write("FAULT_COMMIT", 1)
            tb.config.labels = slots
            await tb.cycles(450)
            tb.log.info(f"round {round_index}, {len(labels)} stage-m labels committed, LABEL {await published_labels(tb)}")
    busy.stop()
    load.stop()
    await tb.drain(limit=10000)
    await wait_published(tb, [None] * 8, limit=3000)
    tb.log.info(f"{tb.board.good_copies} copies delivered, {len(tb.board.errored_copies)} error copies")
