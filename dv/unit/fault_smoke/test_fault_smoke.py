"""Smoke tests for uk_fault_mgr at 64 ports: counting, automatic labels, the update sequence,
generations, stage-m faults, purged links and partition commands.

Expected values come from the rules in the fault manager note and from the reference model
in dv/model (enables, bypasses, criterion), never from the design's own outputs.
"""

import os
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

sys.path.insert(0, os.environ.get("UK_MODEL_PATH", os.path.join(os.path.dirname(__file__),
                                                                "..", "..", "model")))
from uk_model import (  # noqa: E402
    SECONDARY, Config, Label, criterion_fail_bits, pair_reachable, select_path)
from uk_model.routing import path_clean, stage_link  # noqa: E402

NUM_PORTS = 64
M = 6
NUM_BOXES = 32
NUM_LABELS = 8
LABEL_BITS = 11
SETTLE = 80  # cycles from an event or commit to a finished update, with margin
STEP_ONE_EDGES = 6  # fault manager note, update sequence
STEP_TWO_EDGES = 8
AUTO_EXTRA_EDGES = 5
PUBLISHED_EDGES = 13  # from the edge that samples a switch pulse
SWITCH_BOUND = (1 << 14) - 1  # cycles after which a switch is taken as done

EVENT_BITS = {"parity": 8, "misroute": 4, "watchdog": 2, "overflow": 1}


# FIELDS
def value(handle):
    raw = handle.value
    return raw.to_unsigned() if hasattr(raw, "to_unsigned") else int(raw)


def pack_label(label):
    if label is None:
        return 0
    return (1 << 10) | (int(label.box) << 9) | (label.stage << 6) | label.link


def unpack_label(raw):
    if not raw >> 10 & 1:
        return None
    return Label(stage=raw >> 6 & 7, link=raw & 0x3F, box=bool(raw >> 9 & 1))


def normal(label):
    """Box labels compared with the don't-care bit cleared."""
    if label is None:
        return None
    free = label.dont_care_bit(M)
    link = label.link if free is None else label.link & ~(1 << free)
    return Label(stage=label.stage, link=link, box=label.box)


def cfg_word(threshold, leak, watchdog=512):
    return (watchdog << 44) | (1024 << 28) | (threshold << 16) | leak


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.switch_delay = 6
        self.switch_hold = False
        self.sw_labels = [None] * NUM_LABELS
        self.sw_stagem = 0
        self.sw_stage0 = 0
        self.force = 0
        self.cycle = 0
        self.pulses = []  # cycles with the published pulse high

    async def start(self, threshold=4, leak=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for name in ("csr_fault_commit_i", "csr_fault_labels_i", "csr_fault_stagem_box_fault_i",
                     "csr_fault_stage0_box_fault_i", "csr_fault_stagem_force_i",
                     "part_fault_region_valid_i", "part_fault_region_base_i",
                     "part_fault_region_mask_i", "part_fault_switch_i", "fabric_fault_event_i",
                     "rx_fault_event_i", "tx_fault_event_i", "fabric_fault_stale_i",
                     "tx_fault_stale_i", "rx_fault_stale_i", "fabric_fault_stagem_active_i"):
            getattr(dut, name).value = 0
        dut.fabric_fault_switch_done_i.value = 1
        dut.csr_fault_cfg_i.value = cfg_word(threshold, leak)
        self.set_masks([0x3F] * NUM_PORTS)
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.switch_model())
        cocotb.start_soon(self.pulse_monitor())
        await ClockCycles(dut.clk_i, 2)

    def set_masks(self, masks):
        self.masks = list(masks)
        word = 0
        for port, mask in enumerate(masks):
            word |= mask << (6 * port)
        self.dut.part_fault_free_mask_i.value = word

    async def pulse_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            await ReadOnly()
            if value(dut.fault_part_published_o):
                self.pulses.append(self.cycle)

    async def switch_model(self):
        """Fabric stand-in: switch done drops for a while after any change of the fabric's
        enables, stage-m faults or bypasses. Like the fabric behind its register stage, it
        sees a change one cycle late. A stage-m flag rises once the box has been enabled
        for the switch delay and falls in the cycle after the fabric sees the enable fall,
        from a register as in the fabric."""
        dut = self.dut
        last = None
        low = 0
        enabled_for = [0] * NUM_BOXES
        flags = [0, 0]  # flags seen by the fabric's register, one cycle apart
        while True:
            await RisingEdge(dut.clk_i)
            dut.fabric_fault_switch_done_i.value = int(low == 0 and not self.switch_hold)
            dut.fabric_fault_stagem_active_i.value = flags[0]
            await ReadOnly()
            enables = value(dut.fault_fabric_stagem_enable_o)
            targets = (enables, value(dut.fault_fabric_stagem_fault_o),
                       value(dut.fault_all_stage0_bypass_o))
            if last is not None and targets != last:
                low = self.switch_delay
            elif low:
                low -= 1
            last = targets
            next_flags = 0
            for box in range(NUM_BOXES):
                enabled_for[box] = enabled_for[box] + 1 if enables >> box & 1 else 0
                if enabled_for[box] > self.switch_delay:
                    next_flags |= 1 << box
            flags = [flags[1], next_flags]

    # STIMULUS
    async def events(self, links, kind="parity", signal="fabric_fault_event_i"):
        """One event on each (level, link), or on each port for the port event inputs."""
        word = 0
        for item in links:
            index = item[0] * NUM_PORTS + item[1] if isinstance(item, tuple) else item
            word |= EVENT_BITS[kind] << (4 * index)
        await RisingEdge(self.dut.clk_i)
        getattr(self.dut, signal).value = word
        await RisingEdge(self.dut.clk_i)
        getattr(self.dut, signal).value = 0

    async def burst(self, links, count, gap=3, **kwargs):
        for _ in range(count):
            await self.events(links, **kwargs)
            await ClockCycles(self.dut.clk_i, gap)

    async def commit(self):
        dut = self.dut
        word = 0
        for slot, label in enumerate(self.sw_labels):
            word |= pack_label(label) << (LABEL_BITS * slot)
        await RisingEdge(dut.clk_i)
        dut.csr_fault_labels_i.value = word
        dut.csr_fault_stagem_box_fault_i.value = self.sw_stagem
        dut.csr_fault_stage0_box_fault_i.value = self.sw_stage0
        dut.csr_fault_stagem_force_i.value = self.force
        dut.csr_fault_commit_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.csr_fault_commit_i.value = 0

    async def switch(self, base, mask, masks):
        """Partition switch over a region: the pulse comes with the new masks."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.part_fault_region_base_i.value = base
        dut.part_fault_region_mask_i.value = mask
        dut.part_fault_switch_i.value = 1
        self.set_masks(masks)
        await RisingEdge(dut.clk_i)
        dut.part_fault_switch_i.value = 0
        return self.cycle

    async def drive(self, name, data):
        await RisingEdge(self.dut.clk_i)
        getattr(self.dut, name).value = data

    async def settle(self, cycles=SETTLE):
        await ClockCycles(self.dut.clk_i, cycles)
        await ReadOnly()

    # OBSERVATION
    def labels(self):
        raw = value(self.dut.fault_all_labels_o)
        return [unpack_label(raw >> (LABEL_BITS * slot) & 0x7FF) for slot in range(NUM_LABELS)]

    def gens(self):
        raw = value(self.dut.fault_all_gen_o)
        return [raw >> (2 * port) & 3 for port in range(NUM_PORTS)]

    def dead(self):
        return self.links(self.dut.fault_fabric_dead_o)

    def purged(self):
        return self.links(self.dut.fault_all_purged_o)

    @staticmethod
    def links(handle):
        raw = value(handle)
        return {(level, link) for level in range(M + 1) for link in range(NUM_PORTS)
                if raw >> (level * NUM_PORTS + link) & 1}

    def enables(self):
        return value(self.dut.fault_all_stagem_enable_o)

    def fabric_enables(self):
        return value(self.dut.fault_fabric_stagem_enable_o)

    def port_flags(self):
        return value(self.dut.fault_all_stagem_active_o)

    def bypasses(self):
        return value(self.dut.fault_all_stage0_bypass_o)

    def stagem_faults(self):
        return value(self.dut.fault_fabric_stagem_fault_o)

    def port_faults(self):
        raw = value(self.dut.fault_csr_port_fault_o)
        return {(port, side) for port in range(NUM_PORTS) for side in (0, 1)
                if raw >> (2 * port + side) & 1}


# EXPECTED STATE FROM THE RULES
def model_config(labels, stagem=0, stage0=0, masks=None, force=False):
    return Config(num_ports=NUM_PORTS, free_mask=list(masks) if masks else None,
                  labels=list(labels), stagem_force=force, stagem_box_fault=stagem,
                  stage0_box_fault=stage0)


def expected_dead(labels):
    return {(label.stage, link) for label in labels if label is not None
            for link in label.links(M)}


def bumped_ports(before, after):
    """Ports whose partition saw a label, enable or bypass change (slot by slot)."""
    result = set()
    for members in after.partitions():
        changed = False
        for old, new in zip(before.labels, after.labels):
            if old != new and any(
                    label is not None and after.label_in_partition(label, members)
                    for label in (old, new)):
                changed = True
        for port in members:
            box = port >> 1
            if before.stagem_enable(box) != after.stagem_enable(box):
                changed = True
            if before.stage0_bypass(box) != after.stage0_bypass(box):
                changed = True
        if changed:
            result |= set(members)
    return result


def expected_enables(config, purged=()):
    """The model's enables, and the boxes of every partition that holds a purged link.
    The reference model has no purged links, so the purge rule of the fault manager note
    is applied here."""
    result = config.stagem_enable_mask()
    for members in config.partitions():
        if any(link in members for _, link in purged):
            for port in members:
                if not config.stagem_box_fault >> (port >> 1) & 1:
                    result |= 1 << (port >> 1)
    return result


def check_published(bench, config, gens=None, purged=()):
    labels = bench.labels()
    assert [normal(label) for label in labels] == [normal(label) for label in config.labels], \
        f"labels {labels} expected {config.labels}"
    enables = expected_enables(config, purged)
    assert bench.enables() == enables, \
        f"enables {bench.enables():08x} expected {enables:08x}"
    assert bench.fabric_enables() == enables, \
        f"fabric enables {bench.fabric_enables():08x} expected {enables:08x}"
    assert bench.bypasses() == config.stage0_bypass_mask(), \
        f"bypasses {bench.bypasses():08x} expected {config.stage0_bypass_mask():08x}"
    assert bench.stagem_faults() == config.stagem_box_fault
    assert value(bench.dut.fault_csr_cube0_lost_o) == int(config.cube0_lost())
    if gens is not None:
        assert bench.gens() == gens, f"generations {bench.gens()} expected {gens}"


def port_view(labels, enables, flags, bypasses, source, dest):
    """What the ingress of a source does with a unicast under the state that its port sees,
    by the Routing and Ingress rules of the interface note: "send", "wait" while a clean
    path in either direction needs an enabled stage-m box that is not in the path, or
    "refuse". Also returns the stage-m boxes whose exchange a sent pair takes."""
    held = [label for label in labels if label is not None]

    def direction(start, end):
        for secondary in (False, True):
            if bypasses >> (end >> 1) & 1 and stage_link(start, end, 1, M, secondary) != end:
                continue
            if not path_clean(start, end, M, held, secondary):
                continue
            if not secondary:
                return "primary"
            if enables >> (start >> 1) & 1:
                return "secondary" if flags >> (start >> 1) & 1 else "wait"
        return None

    ways = ((source, direction(source, dest)), (dest, direction(dest, source)))
    if any(way is None for _, way in ways):
        return "refuse", set()
    if any(way == "wait" for _, way in ways):
        return "wait", set()
    return "send", {start >> 1 for start, way in ways if way == "secondary"}


# TESTS
@cocotb.test()
async def test_reset_values(dut):
    """Every output is zero after reset, with generation 0 on every port."""
    bench = Bench(dut)
    await bench.start()
    await bench.settle(10)
    assert bench.labels() == [None] * NUM_LABELS
    assert bench.gens() == [0] * NUM_PORTS
    assert bench.dead() == set() and bench.purged() == set()
    assert bench.enables() == 0 and bench.bypasses() == 0 and bench.stagem_faults() == 0
    assert bench.port_faults() == set()
    for name in ("fault_csr_criterion_fail_o", "fault_csr_cube0_lost_o", "fault_csr_overflow_o",
                 "fault_csr_label_event_o", "fault_part_abort_o", "fault_part_published_o"):
        assert value(getattr(dut, name)) == 0, name


@cocotb.test()
async def test_threshold_and_leak(dut):
    """Isolated upsets leak away, a burst at the threshold makes one link label."""
    bench = Bench(dut)
    await bench.start(threshold=4, leak=100)
    link = (3, 21)

    # three events, one short of the threshold
    await bench.burst([link], 3)
    await bench.settle()
    assert bench.labels() == [None] * NUM_LABELS

    # the leak removes one count per 100 cycles, so events 150 cycles apart never add up
    await bench.settle(400)
    for _ in range(8):
        await bench.events([link])
        await ClockCycles(dut.clk_i, 150)
    await bench.settle()
    assert bench.labels() == [None] * NUM_LABELS and bench.gens() == [0] * NUM_PORTS

    # four events inside one leak period, with the leak timer restarted first
    await bench.settle(300)
    await bench.drive("csr_fault_cfg_i", cfg_word(4, 0))
    await bench.drive("csr_fault_cfg_i", cfg_word(4, 1000))
    label_events = 0
    await bench.burst([link], 4, kind="watchdog")
    for _ in range(SETTLE):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        label_events += value(dut.fault_csr_label_event_o)
    expected = model_config([Label(3, 21)])
    check_published(bench, expected, gens=[1] * NUM_PORTS)
    assert bench.dead() == {(3, 21)}
    assert label_events == 1

    # threshold 0 turns automatic labels off
    await bench.drive("csr_fault_cfg_i", cfg_word(0, 0))
    await bench.burst([(2, 7)], 20, kind="misroute")
    await bench.settle()
    check_published(bench, expected, gens=[1] * NUM_PORTS)


@cocotb.test()
async def test_box_inference(dut):
    """Both outputs of a box give one box label; stage-m and stage-0 boxes are bypassed."""
    bench = Bench(dut)
    await bench.start(threshold=2)

    # stage-2 box: links 5 and 1 differ in bit 2
    await bench.burst([(2, 5)], 2)
    await bench.settle()
    check_published(bench, model_config([Label(2, 5)]), gens=[1] * NUM_PORTS)
    await bench.burst([(2, 1)], 2)
    await bench.settle()
    check_published(bench, model_config([Label(2, 1, box=True)]), gens=[2] * NUM_PORTS)
    assert bench.dead() == {(2, 1), (2, 5)}

    # stage-m box 6: level-m links 12 and 13 become a bypass and free their slot
    await bench.burst([(M, 12)], 2)
    await bench.settle()
    check_published(bench, model_config([Label(2, 1, box=True), Label(M, 12)]),
                    gens=[3] * NUM_PORTS)
    await bench.burst([(M, 13)], 2)
    await bench.settle()
    expected = model_config([Label(2, 1, box=True)], stagem=1 << 6)
    check_published(bench, expected, gens=[4 % 4] * NUM_PORTS)
    assert bench.stagem_faults() == 1 << 6

    # a stage-0 box output link (level 0) bypasses stage-0 box 4
    await bench.burst([(0, 9)], 2, kind="watchdog")
    await bench.settle()
    expected = model_config([Label(2, 1, box=True)], stagem=1 << 6, stage0=1 << 4)
    check_published(bench, expected, gens=[1] * NUM_PORTS)

    # both inputs of stage-0 box 10 (stage-1 links 20 and 21)
    await bench.burst([(1, 20)], 2)
    await bench.settle()
    await bench.burst([(1, 21)], 2)
    await bench.settle()
    expected = model_config([Label(2, 1, box=True)], stagem=1 << 6,
                            stage0=(1 << 4) | (1 << 10))
    check_published(bench, expected, gens=[3] * NUM_PORTS)
    assert value(dut.fault_csr_cube0_lost_o) == 1  # one partition, faulty stage-m and stage-0


@cocotb.test()
async def test_many_links_at_once(dut):
    """Links on several levels cross the threshold in one cycle; none is lost."""
    bench = Bench(dut)
    await bench.start(threshold=3)
    links = [(1, 0), (2, 40), (3, 9), (4, 2), (5, 63)]
    await bench.burst(links, 3)
    await bench.settle(150)
    held = {normal(label) for label in bench.labels() if label is not None}
    assert held == {Label(level, link) for level, link in links}
    assert bench.dead() == set(links)


@cocotb.test()
async def test_ninth_label(dut):
    """A ninth label is not held: its link is purged and the overflow is raised."""
    bench = Bench(dut)
    await bench.start(threshold=1)
    links = [(4, link) for link in range(8)]
    for link in links:
        await bench.events([link])
        await ClockCycles(dut.clk_i, 12)
    await bench.settle()
    expected = model_config([Label(level, link) for level, link in links])
    check_published(bench, expected)

    overflow = 0
    await bench.events([(4, 8)])
    for _ in range(SETTLE):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        overflow += value(dut.fault_csr_overflow_o)
    assert overflow == 1
    check_published(bench, expected)
    assert bench.dead() == set(links) | {(4, 8)}
    assert bench.purged() == {(4, 8)}

    # software takes slot 0 over; the purged link is picked again and overflows again
    bench.sw_labels[0] = Label(4, 0)
    await bench.commit()
    for _ in range(SETTLE):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        overflow += value(dut.fault_csr_overflow_o)
    assert overflow == 2
    check_published(bench, expected)

    # software clears slot 0: link (4, 0) returns and (4, 8) takes the slot
    bench.sw_labels[0] = None
    await bench.commit()
    await bench.settle()
    expected.labels[0] = Label(4, 8)
    check_published(bench, expected)
    assert bench.dead() == set(links[1:]) | {(4, 8)}
    assert bench.purged() == set()


@cocotb.test()
async def test_update_order(dut):
    """Dead links and new enables go out before labels, and labels wait for switch done."""
    bench = Bench(dut)
    await bench.start()
    bench.switch_hold = True
    bench.sw_labels[2] = Label(3, 17)
    await bench.commit()
    await bench.settle(40)
    assert bench.dead() == {(3, 17)}
    assert bench.enables() == (1 << NUM_BOXES) - 1
    assert bench.labels() == [None] * NUM_LABELS and bench.gens() == [0] * NUM_PORTS
    bench.switch_hold = False
    await bench.settle()
    check_published(bench, model_config([None, None, Label(3, 17)]), gens=[1] * NUM_PORTS)

    # a clear returns the link first, the label and the enables follow after switch done
    bench.switch_hold = True
    bench.sw_labels[2] = None
    await bench.commit()
    await bench.settle(40)
    assert bench.dead() == set()
    assert bench.labels()[2] == Label(3, 17) and bench.gens() == [1] * NUM_PORTS
    assert bench.enables() == (1 << NUM_BOXES) - 1
    bench.switch_hold = False
    await bench.settle()
    check_published(bench, model_config([]), gens=[2] * NUM_PORTS)


@cocotb.test()
async def test_port_links(dut):
    """Injection and ejection links are counted and reported, and make no label."""
    bench = Bench(dut)
    await bench.start(threshold=4, leak=0)
    bench.dut.csr_fault_cfg_i.value = cfg_word(4, 1000)
    await bench.burst([7], 4, signal="tx_fault_event_i")
    await bench.burst([9], 4, kind="overflow", signal="rx_fault_event_i")
    await bench.burst([11], 3, signal="tx_fault_event_i")
    await bench.settle(20)
    assert bench.port_faults() == {(7, 0), (9, 1)}
    assert bench.labels() == [None] * NUM_LABELS and bench.dead() == set()
    assert bench.gens() == [0] * NUM_PORTS
    # one leak takes each count below the threshold
    await bench.settle(1000)
    assert bench.port_faults() == set()


@cocotb.test()
async def test_stale_defers_bump(dut):
    """A partition with a previous-generation head waits; the other partition does not."""
    bench = Bench(dut)
    await bench.start()
    masks = [0x1F] * NUM_PORTS  # two partitions of 32 ports
    await RisingEdge(dut.clk_i)
    bench.set_masks(masks)
    await bench.settle()
    assert bench.gens() == [0] * NUM_PORTS

    low = set(range(32))
    bench.sw_labels[0] = Label(2, 4)  # in the lower partition
    await bench.commit()
    await bench.settle()
    gens = [1 if port in low else 0 for port in range(NUM_PORTS)]
    check_published(bench, model_config([Label(2, 4)], masks=masks), gens=gens)

    # a head of generation 0 is still held for port 3, so the next lower bump waits
    await bench.drive("tx_fault_stale_i", 1 << 3)
    bench.sw_labels[1] = Label(1, 6)
    await bench.commit()
    await bench.settle(200)
    assert bench.gens() == gens
    assert bench.labels()[1] is None
    assert (1, 6) in bench.dead()  # step one still goes out

    await bench.drive("tx_fault_stale_i", 0)
    await bench.settle()
    gens = [2 if port in low else 0 for port in range(NUM_PORTS)]
    check_published(bench, model_config([Label(2, 4), Label(1, 6)], masks=masks), gens=gens)

    # a change in the upper partition is not held up by a stale port in the lower one
    await bench.drive("rx_fault_stale_i", 1 << 5)
    bench.sw_labels[2] = Label(4, 50)
    await bench.commit()
    await bench.settle()
    gens = [2 if port in low else 1 for port in range(NUM_PORTS)]
    check_published(bench, model_config([Label(2, 4), Label(1, 6), Label(4, 50)], masks=masks),
                    gens=gens)
    await bench.drive("rx_fault_stale_i", 0)


@cocotb.test()
async def test_stagem_fault_output(dut):
    """Only declared stage-m faults are cut; a box switched out after a clear is not."""
    bench = Bench(dut)
    await bench.start()
    bench.sw_stagem = 1 << 3
    await bench.commit()
    await bench.settle()
    check_published(bench, model_config([], stagem=1 << 3), gens=[0] * NUM_PORTS)
    assert bench.stagem_faults() == 1 << 3

    bench.sw_labels[0] = Label(2, 9)
    await bench.commit()
    await bench.settle()
    check_published(bench, model_config([Label(2, 9)], stagem=1 << 3), gens=[1] * NUM_PORTS)

    bench.sw_labels[0] = None
    await bench.commit()
    await bench.settle()
    check_published(bench, model_config([], stagem=1 << 3), gens=[2] * NUM_PORTS)
    assert bench.enables() == 0 and bench.stagem_faults() == 1 << 3


class PortWatch:
    """Follows the state that the ports see, cycle by cycle, for pairs reachable before and
    after an update, and notes refusals, waits and pairs sent through a cut stage-m box."""

    def __init__(self, bench, pairs, box):
        self.bench = bench
        self.pairs = pairs
        self.box = box
        self.refused = set()
        self.waiting = set()
        self.into_cut = set()
        self.cut_with_old_labels = False
        self.label_cycle = None
        self.enable_cycle = None
        self.last = None

    def sample(self):
        bench = self.bench
        state = (bench.labels(), bench.enables(), bench.port_flags(), bench.bypasses(),
                 bench.stagem_faults())
        if state == self.last:
            return
        if self.last is not None and state[0] != self.last[0]:
            self.label_cycle = bench.cycle
        if self.last is not None and (self.last[1] & ~state[1]) >> self.box & 1:
            self.enable_cycle = bench.cycle
        if state[4] >> self.box & 1 and state[1] >> self.box & 1:
            self.cut_with_old_labels = True
            assert not bench.fabric_enables() >> self.box & 1
        self.last = state
        labels, enables, flags, bypasses, cut = state
        for start, end in self.pairs:
            verdict, boxes = port_view(labels, enables, flags, bypasses, start, end)
            if verdict == "refuse":
                self.refused.add((start, end))
            elif verdict == "wait":
                self.waiting.add((start, end))
            elif any(cut >> through & 1 for through in boxes):
                self.into_cut.add((start, end))

    async def follow(self, cycles):
        """Sample the ports' state after each of the next cycles."""
        for _ in range(cycles):
            await RisingEdge(self.bench.dut.clk_i)
            await ReadOnly()
            self.sample()

    def check(self, pair):
        assert not self.refused, \
            f"{len(self.refused)} pairs refused, for example {sorted(self.refused)[:4]}"
        assert not self.into_cut, f"sent through the cut box: {sorted(self.into_cut)[:4]}"
        assert self.cut_with_old_labels, "the box was not cut while the ports kept its enable"
        assert pair in self.waiting
        assert self.label_cycle is not None and self.enable_cycle == self.label_cycle, \
            (self.label_cycle, self.enable_cycle)


def steady_pairs(before, after):
    """Pairs of one partition in both configurations, reachable in both."""
    return [(start, end) for start in range(NUM_PORTS) for end in range(NUM_PORTS)
            if before.same_partition(start, end) and after.same_partition(start, end)
            and pair_reachable(before, start, end) and pair_reachable(after, start, end)]


@cocotb.test()
async def test_cut_box_held_at_ports(dut):
    """A stage-m box declared faulty while a label sends pairs through it is cut by the
    fabric in step one, but keeps its enable at the ports, with its flag low, until the
    label goes in step two. No pair that is reachable before and after the commit is
    refused in between, and none is sent through the cut box."""
    bench = Bench(dut)
    await bench.start()
    source, dest = 34, 41
    box = source >> 1
    before = model_config([Label(3, 42)])  # stage-3 link of the primary path of 34 to 41
    after = model_config([], stagem=1 << box)
    assert select_path(before, source, dest) == SECONDARY
    watch = PortWatch(bench, steady_pairs(before, after), box)
    assert (source, dest) in watch.pairs

    bench.sw_labels[0] = Label(3, 42)
    await bench.commit()
    await bench.settle()
    check_published(bench, before, gens=[1] * NUM_PORTS)
    assert bench.port_flags() == bench.enables()

    bench.switch_hold = True
    bench.sw_labels[0] = None
    bench.sw_stagem = 1 << box
    await bench.commit()
    for cycle in range(SETTLE + 40):
        if cycle == 40:
            bench.switch_hold = False
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        watch.sample()
    watch.check((source, dest))
    check_published(bench, after, gens=[2] * NUM_PORTS)


@cocotb.test()
async def test_cut_box_kept_by_region_update(dut):
    """A table update that cuts a stage-m box and removes the label that sent pairs through
    it waits for a stale port of the other half. A switch of the box's own half meanwhile
    runs a region update, which keeps the cut box's enable at the ports, so its pairs wait
    until the table update publishes the new labels."""
    bench = Bench(dut)
    await bench.start()
    masks = [0x1F] * NUM_PORTS
    await RisingEdge(dut.clk_i)
    bench.set_masks(masks)
    await bench.settle()
    source, dest = 2, 9
    box = source >> 1
    before = model_config([Label(3, 10)], masks=masks)  # stage-3 link of the primary path
    after = model_config([None, Label(2, 45)], stagem=1 << box, masks=masks)
    assert select_path(before, source, dest) == SECONDARY
    watch = PortWatch(bench, steady_pairs(before, after), box)
    assert (source, dest) in watch.pairs

    bench.sw_labels[0] = Label(3, 10)
    await bench.commit()
    await bench.settle()
    check_published(bench, before, gens=[1] * 32 + [0] * 32)

    # the upper half gets a label too, and port 40 holds a head of its generation
    await bench.drive("rx_fault_stale_i", 1 << 40)
    bench.sw_labels[0] = None
    bench.sw_labels[1] = Label(2, 45)
    bench.sw_stagem = 1 << box
    await bench.commit()
    await watch.follow(40)
    assert bench.labels()[0] == Label(3, 10) and bench.stagem_faults() == 1 << box

    # same masks on the lower half: the region update is published on its own
    await bench.switch(0, 0x1F, masks)
    await watch.follow(SETTLE)
    assert len(bench.pulses) == 1
    assert bench.labels()[0] == Label(3, 10)
    assert bench.enables() >> box & 1, "the region update dropped the cut box at the ports"
    assert not bench.port_flags() >> box & 1

    await bench.drive("rx_fault_stale_i", 0)
    await watch.follow(SETTLE)
    watch.check((source, dest))
    check_published(bench, after, gens=[1] * NUM_PORTS)


@cocotb.test()
async def test_partition_commands(dut):
    """A label inside a waiting command's region aborts it; a switch realigns the region."""
    bench = Bench(dut)
    await bench.start()
    masks = [0x1F] * NUM_PORTS
    await RisingEdge(dut.clk_i)
    bench.set_masks(masks)
    await bench.settle()

    # command on the lower half waits to drain
    await RisingEdge(dut.clk_i)
    dut.part_fault_region_valid_i.value = 1
    dut.part_fault_region_base_i.value = 0
    dut.part_fault_region_mask_i.value = 0x1F
    aborts = 0
    bench.sw_labels[0] = Label(4, 40)  # upper half, outside the region
    await bench.commit()
    for _ in range(SETTLE):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        aborts += value(dut.fault_part_abort_o)
    assert aborts == 0
    bench.sw_labels[1] = Label(1, 2)  # inside the region
    await bench.commit()
    for _ in range(SETTLE):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        aborts += value(dut.fault_part_abort_o)
    assert aborts > 0
    await RisingEdge(dut.clk_i)
    dut.part_fault_region_valid_i.value = 0
    labels = [Label(4, 40), Label(1, 2)]
    check_published(bench, model_config(labels, masks=masks), gens=[1] * NUM_PORTS)

    # split the lower half into quarters by a switch over the lower half
    before = model_config(labels, masks=masks)
    new_masks = [0x0F if port < 32 else 0x1F for port in range(NUM_PORTS)]
    await RisingEdge(dut.clk_i)
    dut.part_fault_region_base_i.value = 0
    dut.part_fault_region_mask_i.value = 0x1F
    dut.part_fault_switch_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.part_fault_switch_i.value = 0
    bench.set_masks(new_masks)
    await ReadOnly()
    gens = [0 if port < 32 else 1 for port in range(NUM_PORTS)]
    assert bench.gens() == gens
    await bench.settle()
    # after the switch a new partition is bumped once when its enables changed
    after = model_config(labels, masks=new_masks)
    for members in after.partitions():
        if any(before.stagem_enable(port >> 1) != after.stagem_enable(port >> 1)
               for port in members):
            for port in members:
                gens[port] += 1
    assert gens[16] == 1 and gens[0] == 0
    check_published(bench, after, gens=gens)


@cocotb.test()
async def test_random_tables(dut):
    """Random software tables against the model: enables, bypasses, criterion and bumps."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    masks = [0x1F] * 32 + [0x0B] * 32  # one partition of 32, four of 8 (bits 2, 4, 5 fixed)
    await RisingEdge(dut.clk_i)
    bench.set_masks(masks)
    await bench.settle()
    before = model_config([], masks=masks)
    gens = [0] * NUM_PORTS
    for _ in range(25):
        labels = [None] * NUM_LABELS
        for slot in rng.sample(range(NUM_LABELS), rng.randint(0, 4)):
            stage = rng.randint(1, M)
            labels[slot] = Label(stage, rng.randrange(NUM_PORTS), box=rng.random() < 0.2)
        bench.sw_labels = labels
        bench.sw_stage0 = (1 << rng.randrange(NUM_BOXES)) if rng.random() < 0.3 else 0
        bench.sw_stagem = (1 << rng.randrange(NUM_BOXES)) if rng.random() < 0.3 else 0
        bench.force = int(rng.random() < 0.1)
        await bench.commit()
        await bench.settle()
        after = model_config(labels, stagem=bench.sw_stagem, stage0=bench.sw_stage0, masks=masks,
                             force=bool(bench.force))
        for port in bumped_ports(before, after):
            gens[port] = (gens[port] + 1) % 4
        check_published(bench, after, gens=gens)
        await ClockCycles(dut.clk_i, 4)
        await ReadOnly()
        assert value(dut.fault_csr_criterion_fail_o) == criterion_fail_bits(labels, M)
        assert bench.dead() == expected_dead(labels)
        before = after


@cocotb.test()
async def test_update_latency(dut):
    """Edges from the sampled commit or event to step one and step two, with switch done high."""
    bench = Bench(dut)
    await bench.start(threshold=1)
    bench.switch_delay = 0

    async def edges_until(check):
        count = 0
        while True:
            await RisingEdge(dut.clk_i)
            count += 1
            await ReadOnly()
            if check():
                return count

    bench.sw_labels[0] = Label(5, 33)
    word = pack_label(bench.sw_labels[0])
    await RisingEdge(dut.clk_i)
    dut.csr_fault_labels_i.value = word
    dut.csr_fault_commit_i.value = 1
    await RisingEdge(dut.clk_i)  # the edge that samples the commit
    dut.csr_fault_commit_i.value = 0
    step_one = 1 + await edges_until(lambda: (5, 33) in bench.dead())
    step_two = step_one + await edges_until(lambda: bench.labels()[0] is not None)
    assert (step_one, step_two) == (STEP_ONE_EDGES, STEP_ONE_EDGES + STEP_TWO_EDGES)

    await bench.settle(30)
    await RisingEdge(dut.clk_i)
    dut.fabric_fault_event_i.value = EVENT_BITS["parity"] << (4 * (2 * NUM_PORTS + 7))
    await RisingEdge(dut.clk_i)  # the edge that registers the event
    dut.fabric_fault_event_i.value = 0
    step_one = 1 + await edges_until(lambda: (2, 7) in bench.dead())
    assert step_one == STEP_ONE_EDGES + AUTO_EXTRA_EDGES

    # a switch with unchanged masks and nothing to publish still gets its pulse
    await bench.settle(40)
    assert bench.pulses == []
    await RisingEdge(dut.clk_i)
    dut.part_fault_region_base_i.value = 0
    dut.part_fault_region_mask_i.value = 0x3F
    dut.part_fault_switch_i.value = 1
    await RisingEdge(dut.clk_i)  # the edge that samples the switch
    dut.part_fault_switch_i.value = 0
    await ReadOnly()
    first = bench.cycle
    await bench.settle(20)
    assert [cycle - first + 1 for cycle in bench.pulses] == [PUBLISHED_EDGES]


@cocotb.test()
async def test_commit_keeps_automatic(dut):
    """A commit never drops an automatic label: left alone it stays, overwritten it moves."""
    bench = Bench(dut)
    await bench.start(threshold=1)
    await bench.events([(3, 4)])
    await bench.settle()
    check_published(bench, model_config([Label(3, 4)]), gens=[1] * NUM_PORTS)

    # a commit that leaves slot 0 invalid keeps the automatic label
    bench.sw_labels[3] = Label(5, 60)
    await bench.commit()
    await bench.settle()
    check_published(bench, model_config([Label(3, 4), None, None, Label(5, 60)]),
                    gens=[2] * NUM_PORTS)

    # software writes slot 0: the automatic label moves to the lowest free slot
    bench.sw_labels[0] = Label(6, 1)
    await bench.commit()
    await bench.settle()
    check_published(bench, model_config([Label(6, 1), Label(3, 4), None, Label(5, 60)]))
    assert bench.dead() == {(6, 1), (3, 4), (5, 60)}


@cocotb.test()
async def test_no_wrap_while_stale(dut):
    """Three changes while the partition is stale give one bump when the stale bit falls."""
    bench = Bench(dut)
    await bench.start(threshold=1)
    await bench.drive("fabric_fault_stale_i", 1 << 40)
    for step, link in enumerate(((1, 3), (2, 17), (4, 33))):
        await bench.events([link])
        await bench.settle()
        assert bench.gens() == [0] * NUM_PORTS, f"bump while stale at change {step}"
    await bench.drive("fabric_fault_stale_i", 0)
    await bench.settle()
    check_published(bench, model_config([Label(1, 3), Label(2, 17), Label(4, 33)]),
                    gens=[1] * NUM_PORTS)


@cocotb.test()
async def test_masks_move_mid_update(dut):
    """A partition switch while an update waits for switch done restarts it on the new masks."""
    bench = Bench(dut)
    await bench.start()
    bench.switch_hold = True
    bench.sw_labels[0] = Label(2, 8)
    await bench.commit()
    await bench.settle(30)
    assert bench.labels()[0] is None

    masks = [0x1F] * NUM_PORTS
    await RisingEdge(dut.clk_i)
    dut.part_fault_region_base_i.value = 0
    dut.part_fault_region_mask_i.value = 0x3F
    dut.part_fault_switch_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.part_fault_switch_i.value = 0
    bench.set_masks(masks)
    await bench.settle(30)
    bench.switch_hold = False
    await bench.settle()
    # the region was realigned to 0; only the lower half holds the label and is bumped
    gens = [1 if port < 32 else 0 for port in range(NUM_PORTS)]
    check_published(bench, model_config([Label(2, 8)], masks=masks), gens=gens)
    assert len(bench.pulses) == 1, f"published pulses {bench.pulses}"


@cocotb.test()
async def test_reset_mid_update(dut):
    """A reset while step one is out and step two waits clears every table and output."""
    bench = Bench(dut)
    await bench.start(threshold=1)
    bench.switch_hold = True
    await bench.events([(4, 4)])
    await bench.settle(40)
    assert (4, 4) in bench.dead()
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    dut.rst_ni.value = 1
    bench.switch_hold = False
    await bench.settle()
    assert bench.dead() == set() and bench.labels() == [None] * NUM_LABELS
    assert bench.enables() == 0 and bench.gens() == [0] * NUM_PORTS
    # the counters were cleared as well: one more event is needed for the label
    await bench.events([(4, 4)])
    await bench.settle()
    check_published(bench, model_config([Label(4, 4)]), gens=[1] * NUM_PORTS)


@cocotb.test()
async def test_switch_timeout(dut):
    """A switch that never finishes is taken as done after the bound, and updates go on."""
    bench = Bench(dut)
    await bench.start()
    bench.switch_hold = True
    bench.sw_labels[0] = Label(3, 30)
    await bench.commit()
    await bench.settle(SWITCH_BOUND - 200)
    assert bench.labels()[0] is None and (3, 30) in bench.dead()
    await bench.settle(400)
    check_published(bench, model_config([Label(3, 30)]), gens=[1] * NUM_PORTS)

    # the next update waits for the bound again in step one and in step two
    bench.sw_labels[1] = Label(4, 12)
    await bench.commit()
    await bench.settle(2 * SWITCH_BOUND + 600)
    check_published(bench, model_config([Label(3, 30), Label(4, 12)]), gens=[2] * NUM_PORTS)
    bench.switch_hold = False


@cocotb.test()
async def test_automatic_label_fails_criterion(dut):
    """An automatic label beside a software label fails the criterion: the label and one
    bump of every port go out together, the criterion bit follows, and the dead marks are
    the two labels' links."""
    bench = Bench(dut)
    await bench.start(threshold=4)
    software = Label(4, 0b010100)
    automatic = Label(2, 0b010101)
    bench.sw_labels[0] = software
    await bench.commit()
    await bench.settle()
    check_published(bench, model_config([software]), gens=[1] * NUM_PORTS)
    assert value(dut.fault_csr_criterion_fail_o) == 0

    changes = []

    async def watch():
        previous = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            now = (tuple(bench.labels()), tuple(bench.gens()))
            if previous is not None and now != previous:
                changes.append(now)
            previous = now

    watcher = cocotb.start_soon(watch())
    await bench.burst([(2, automatic.link)], 4)
    await bench.settle()
    watcher.cancel()
    expected = model_config([software, automatic])
    check_published(bench, expected, gens=[2] * NUM_PORTS)
    assert criterion_fail_bits(expected.labels, M) != 0
    assert value(dut.fault_csr_criterion_fail_o) == criterion_fail_bits(expected.labels, M)
    assert len(changes) == 1, f"{len(changes)} publications: {changes}"
    assert bench.dead() == expected_dead(expected.labels)


async def count_pulses(bench, cycles):
    start = len(bench.pulses)
    await bench.settle(cycles)
    return bench.pulses[start:]


@cocotb.test()
async def test_published_after_switch(dut):
    """Every switch gets one published pulse, in the cycle after step two reaches the outputs:
    with unchanged masks and nothing to change, after a split that changes enables, and
    after the switch bound."""
    bench = Bench(dut)
    await bench.start()
    bench.sw_labels[0] = Label(3, 17)  # lower half
    await bench.commit()
    await bench.settle()
    check_published(bench, model_config([Label(3, 17)]), gens=[1] * NUM_PORTS)
    assert bench.pulses == []

    # same masks, nothing to publish: generations restart at 0 and stay there
    await bench.switch(0, 0x3F, [0x3F] * NUM_PORTS)
    changes = []
    previous = bench.gens()
    for _ in range(SETTLE):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if bench.gens() != previous:
            changes.append(bench.cycle)
            previous = bench.gens()
    assert len(bench.pulses) == 1, f"published pulses {bench.pulses}"
    assert len(changes) == 1 and changes[0] < bench.pulses[0]
    check_published(bench, model_config([Label(3, 17)]), gens=[0] * NUM_PORTS)

    # split into halves: the upper half loses its enables in step two and is bumped once
    masks = [0x1F] * NUM_PORTS
    labels = [Label(3, 17)]
    enables_fell = []

    async def watch_enables():
        before = bench.enables()
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if bench.enables() != before:
                enables_fell.append(bench.cycle)
                before = bench.enables()

    watcher = cocotb.start_soon(watch_enables())
    await bench.switch(0, 0x3F, masks)
    pulses = await count_pulses(bench, SETTLE)
    watcher.cancel()
    after = model_config(labels, masks=masks)
    assert after.stagem_enable_mask() == (1 << 16) - 1
    gens = [0 if port < 32 else 1 for port in range(NUM_PORTS)]
    check_published(bench, after, gens=gens)
    assert len(pulses) == 1 and enables_fell == [pulses[0] - 1], (pulses, enables_fell)

    # a switch that never reports done: the pulse still comes, after the bound
    bench.switch_hold = True
    bench.sw_labels[1] = Label(2, 40)  # upper half, needs its enables back
    await bench.commit()
    await bench.settle(40)
    await bench.switch(32, 0x1F, masks)
    pulses = await count_pulses(bench, SWITCH_BOUND - 200)
    assert pulses == []
    pulses = await count_pulses(bench, SWITCH_BOUND + 400)
    assert len(pulses) == 1, f"published pulses {pulses}"
    bench.switch_hold = False
    await bench.settle()
    check_published(bench, model_config([Label(3, 17), Label(2, 40)], masks=masks),
                    gens=[0] * 32 + [1] * 32)


async def fill_then_purge(bench):
    """Eight labels in the lower half, then a ninth link in the upper half is purged."""
    dut = bench.dut
    masks = [0x1F] * NUM_PORTS
    await RisingEdge(dut.clk_i)
    bench.set_masks(masks)
    await bench.settle()
    links = [(4, link) for link in range(8)]
    for link in links:
        await bench.events([link])
        await ClockCycles(dut.clk_i, 12)
    await bench.settle()
    expected = model_config([Label(level, link) for level, link in links], masks=masks)
    check_published(bench, expected)
    lower = bench.gens()[0]
    assert bench.gens() == [lower] * 32 + [0] * 32
    return masks, links, expected, lower


async def fill_then_purge_lower(bench):
    """Eight labels in the lower half and a ninth link of the lower half purged, so the
    upper half holds neither."""
    masks, links, expected, lower = await fill_then_purge(bench)
    await bench.events([(4, 8)])
    await bench.settle()
    assert bench.purged() == {(4, 8)}
    lower = (lower + 1) % 4  # the purge bumps its own partition
    check_published(bench, expected, gens=[lower] * 32 + [0] * 32, purged={(4, 8)})
    return masks, links, expected, lower


@cocotb.test()
async def test_purge_published(dut):
    """A purged link is marked dead in step one and published with a bump of its own
    partition in step two, with no label and no label event."""
    bench = Bench(dut)
    await bench.start(threshold=1)
    masks, links, expected, lower = await fill_then_purge(bench)

    bench.switch_hold = True
    overflow = 0
    label_events = 0
    await bench.events([(4, 40)])
    for _ in range(40):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        overflow += value(dut.fault_csr_overflow_o)
    assert overflow == 1
    assert bench.dead() == set(links) | {(4, 40)}
    assert bench.purged() == set()
    # the upper half holds no label, and its stage-m boxes rise in step one for the purge
    upper_boxes = ((1 << 16) - 1) << 16
    assert expected.stagem_enable_mask() & upper_boxes == 0
    assert bench.enables() == expected.stagem_enable_mask() | upper_boxes
    assert bench.labels() == expected.labels and bench.gens() == [lower] * 32 + [0] * 32

    bench.switch_hold = False
    for _ in range(SETTLE):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        label_events += value(dut.fault_csr_label_event_o)
    assert bench.purged() == {(4, 40)}
    assert bench.dead() == set(links) | {(4, 40)}
    check_published(bench, expected, gens=[lower] * 32 + [1] * 32, purged={(4, 40)})
    assert bench.enables() == expected.stagem_enable_mask() | upper_boxes
    assert label_events == 0


@cocotb.test()
async def test_purge_released_on_commit(dut):
    """A commit releases the purged link. Picked again with the table still full, it is
    purged again in the same step two with no bump. Once software frees a slot it is
    labelled, and the release and the label give its partition one bump."""
    bench = Bench(dut)
    await bench.start(threshold=1)
    masks, links, expected, lower = await fill_then_purge(bench)
    await bench.events([(4, 40)])
    await bench.settle()
    assert bench.purged() == {(4, 40)}
    gens = [lower] * 32 + [1] * 32
    check_published(bench, expected, gens=gens, purged={(4, 40)})

    # software takes slot 0 with the same label: released, picked, purged again
    overflow = 0
    purged_seen = set()
    bench.sw_labels[0] = Label(4, 0)
    await bench.commit()
    for _ in range(SETTLE):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        overflow += value(dut.fault_csr_overflow_o)
        purged_seen.add(frozenset(bench.purged()))
    assert overflow == 1
    assert purged_seen == {frozenset({(4, 40)})}
    check_published(bench, expected, gens=gens, purged={(4, 40)})

    # software clears slot 0: link (4, 0) returns and (4, 40) is labelled in slot 0
    bench.sw_labels[0] = None
    await bench.commit()
    await bench.settle()
    expected = model_config([Label(4, 40)] + [Label(level, link) for level, link in links[1:]],
                            masks=masks)
    check_published(bench, expected, gens=[(lower + 1) % 4] * 32 + [2] * 32)
    assert bench.purged() == set()
    assert bench.dead() == set(links[1:]) | {(4, 40)}


@cocotb.test()
async def test_switch_pulse_ignores_other_partition(dut):
    """The pulse after a switch of the lower half does not wait for a stale port of the
    upper half, whose own update is pending behind it. The pending update's dead marks
    and stage-m cut stay as sent, the cut box keeps its enable at the ports, and the update
    is published once the stale head leaves."""
    bench = Bench(dut)
    await bench.start()
    masks = [0x1F] * NUM_PORTS
    await RisingEdge(dut.clk_i)
    bench.set_masks(masks)
    await bench.settle()

    # a label in the upper half: the upper half moves to generation 1
    bench.sw_labels[0] = Label(3, 40)
    await bench.commit()
    await bench.settle()
    first = model_config([Label(3, 40)], masks=masks)
    check_published(bench, first, gens=[0] * 32 + [1] * 32)

    # port 40 holds a generation-0 head, and a second change of the upper half waits for it
    await bench.drive("rx_fault_stale_i", 1 << 40)
    bench.sw_labels[1] = Label(2, 45)
    bench.sw_stagem = 1 << 20
    await bench.commit()
    await bench.settle()
    cut_enables = first.stagem_enable_mask() & ~(1 << 20)
    assert bench.dead() == expected_dead([Label(3, 40), Label(2, 45)])
    assert bench.stagem_faults() == 1 << 20 and bench.fabric_enables() == cut_enables
    assert bench.enables() == first.stagem_enable_mask()
    assert bench.labels() == [Label(3, 40)] + [None] * (NUM_LABELS - 1) and bench.gens() == [0] * 32 + [1] * 32

    # the lower half splits into quarters: its pulse comes as from an idle unit
    new_masks = [0x0F] * 32 + [0x1F] * 32
    await bench.switch(0, 0x1F, new_masks)  # returns on the edge that samples the switch
    await ReadOnly()
    sampled = bench.cycle
    await bench.settle(SETTLE)
    assert [cycle - sampled + 1 for cycle in bench.pulses] == [PUBLISHED_EDGES], bench.pulses
    assert bench.labels() == [Label(3, 40)] + [None] * (NUM_LABELS - 1) and bench.gens() == [0] * 32 + [1] * 32
    assert bench.dead() == expected_dead([Label(3, 40), Label(2, 45)])
    assert bench.stagem_faults() == 1 << 20 and bench.fabric_enables() == cut_enables
    assert bench.enables() == first.stagem_enable_mask()

    # the stale head leaves: the pending change goes out with one bump of the upper half
    await bench.drive("rx_fault_stale_i", 0)
    await bench.settle()
    labels = [Label(3, 40), Label(2, 45)]
    check_published(bench, model_config(labels, stagem=1 << 20, masks=new_masks),
                    gens=[0] * 32 + [2] * 32)
    assert bench.dead() == expected_dead(labels)
    assert len(bench.pulses) == 1



@cocotb.test()
async def test_enable_rise_and_fall_bumps(dut):
    """A stage-m enable raised in step one and dropped again by a restarted update's step
    two bumps its partition, although labels, purged links and the published enables end
    where they were."""
    bench = Bench(dut)
    await bench.start(threshold=1)
    masks, links, expected, lower = await fill_then_purge_lower(bench)
    upper_boxes = ((1 << 16) - 1) << 16
    assert bench.enables() & upper_boxes == 0

    # STAGEM_FORCE raises the upper half in step one while switch done is low
    bench.switch_hold = True
    bench.force = 1
    await bench.commit()
    await bench.settle(20)
    assert bench.enables() & upper_boxes == upper_boxes
    assert bench.gens() == [lower] * 32 + [0] * 32

    # the force goes again before step two, and step two drops the upper half
    bench.force = 0
    await bench.commit()
    await bench.settle(20)
    assert bench.enables() & upper_boxes == upper_boxes
    bench.switch_hold = False
    await bench.settle()
    assert bench.purged() == {(4, 8)}
    check_published(bench, expected, gens=[lower] * 32 + [1] * 32, purged={(4, 8)})


@cocotb.test()
async def test_enable_dip_bumps(dut):
    """An enable raised by one step one, whose box a later step one cuts for a stage-m
    fault, bumps its partition, although the box ends at its published value. The fabric
    drops the box in that step one and the ports in step two."""
    bench = Bench(dut)
    await bench.start()
    masks = [0x1F] * 32 + [0x01] * 32  # box 20 alone in partition {40, 41}
    await RisingEdge(dut.clk_i)
    bench.set_masks(masks)
    await bench.settle()
    check_published(bench, model_config([], masks=masks), gens=[0] * NUM_PORTS)

    bench.switch_hold = True
    bench.force = 1
    await bench.commit()
    await bench.settle(20)
    assert bench.enables() == (1 << NUM_BOXES) - 1

    bench.sw_stagem = 1 << 20
    await bench.commit()
    await bench.settle(20)
    assert bench.fabric_enables() == ((1 << NUM_BOXES) - 1) & ~(1 << 20)
    assert bench.enables() == (1 << NUM_BOXES) - 1
    assert bench.stagem_faults() == 1 << 20

    bench.force = 0
    await bench.commit()
    await bench.settle(20)
    bench.switch_hold = False
    await bench.settle()
    check_published(bench, model_config([], stagem=1 << 20, masks=masks), gens=[1] * NUM_PORTS)
