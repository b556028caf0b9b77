"""Smoke tests for uk_fabric: delivery, latency, link switching, drain,
multicast and previous-generation presence, link events.

Expected values come from the link rules and the routing rules of the specification and
from the reference model in dv/model: a head takes two cycles per box, a packet reaches
the ports its tag names over the links of its path, and a drained region holds no flit
that the testbench has sent and not yet taken out of a port FIFO.
"""

import os
import random
import sys
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, os.environ.get("UK_MODEL_PATH", os.path.join(os.path.dirname(__file__),
                                                                "..", "..", "model")))
from uk_model.latency import BOX  # noqa: E402
from uk_model.routing import stage_link  # noqa: E402

NUM_PORTS = int(os.environ.get("UK_FABRIC_PORTS", "64"))
LOG_PORTS = NUM_PORTS.bit_length() - 1
NUM_BOXES = NUM_PORTS // 2
ALL_BOXES = (1 << NUM_BOXES) - 1
FLIT_BITS = 39
FLIT_MASK = (1 << FLIT_BITS) - 1
RSP_BITS = 6
EVENT_BITS = 4
DEPTH = (4, 2)
TIMER_BITS = 16
LIMIT_BOXES = min(NUM_BOXES, 16)
LIMIT_COPIES = (LOG_PORTS + 1) * (NUM_BOXES // LIMIT_BOXES)
VC_DATA, VC_ACK = 0, 1
VALID_BIT, HEAD_BIT = 38, 36


def boxes(*numbers):
    return sum(1 << number for number in numbers)


def all_boxes_but(*numbers):
    return ALL_BOXES & ~boxes(*numbers)


def top_ports(count):
    return tuple(range(NUM_PORTS - count, NUM_PORTS))


def limit_vector(limit, step=0):
    """The fabric's watchdog limit input, one copy per stage and group of LIMIT_BOXES
    boxes, copy k set to limit + k * step."""
    return sum((limit + copy * step) << (TIMER_BITS * copy) for copy in range(LIMIT_COPIES))


def limit_copy(stage, box):
    return stage * (NUM_BOXES // LIMIT_BOXES) + box // LIMIT_BOXES


# FLITS
def odd_parity(value):
    return 1 ^ (bin(value).count("1") & 1)


def make_flit(vc, head, tail, poison, data):
    frame = 1 ^ (vc ^ head ^ tail ^ poison)
    return ((1 << 38) | (vc << 37) | (head << 36) | (tail << 35) | (poison << 34)
            | (frame << 33) | (data << 1) | odd_parity(data))


def unpack_flit(value):
    return {
        "valid": (value >> 38) & 1, "vc": (value >> 37) & 1, "head": (value >> 36) & 1,
        "tail": (value >> 35) & 1, "poison": (value >> 34) & 1,
        "data": (value >> 1) & 0xFFFFFFFF,
    }


def header(dest, source, bcast=0, path=0, ack=0, tag=0, gen=0):
    """Header word. An acknowledgment is one flit, so its tag is spread over every field
    that no box reads (number, flags, CRC and space) to keep it unique."""
    word = ((ack << 31) | (dest << 24) | (source << 18) | (path << 11) | ((tag & 0x7F) << 2)
            | gen)
    if ack:
        return (word | (((tag >> 7) & 0x3F) << 12) | (((tag >> 13) & 3) << 9)
                | (((tag >> 15) & 1) << 30))
    return word | (bcast << 12)


def members(dest, bcast):
    return [d for d in range(NUM_PORTS) if (d & ~bcast) == (dest & ~bcast)]


def get_bits(handle):
    return int(handle.value)


def scope(handle, *names):
    """Generate scope by its full name. Verilator names each scope of a generate loop with
    its index (``g_tap[2]``), which cocotb does not reach by indexing."""
    for name in names:
        handle = handle[name]
    return handle


def tap_flit(dut, level, link):
    return scope(dut, f"g_tap[{level}]", f"g_link[{link}]").tap_flit


def mark_forced(dut, level, link, forced=True):
    """Exempt a forced link's flit from the checker's credit checks; the checker keeps the
    exemption after the release until the link's credits are home."""
    vector = get_bits(dut.u_fabric_chk.forced_flit)
    vector = vector | 1 << (level * NUM_PORTS + link) if forced else vector & ~(1 << (level * NUM_PORTS + link))
    dut.u_fabric_chk.forced_flit.value = vector


# PORT MODELS
class PortTx:
    """Injection link sender that obeys credits, hold and resync. A worm is committed when
    it leaves the queue, and the exchange flag is high from then until its tail is sent if
    its head has the path bit. A test can delay the head of the next committed worm; the
    head then still waits for credit and for the hold to fall. Raw flits go out first,
    past credits and hold."""

    def __init__(self, port):
        self.port = port
        self.credits = list(DEPTH)
        self.queue = {VC_DATA: deque(), VC_ACK: deque()}
        self.worm = {VC_DATA: None, VC_ACK: None}
        self.head_wait = {VC_DATA: 0, VC_ACK: 0}
        self.head_delay = {}
        self.exchange = {VC_DATA: False, VC_ACK: False}
        self.raw = deque()
        self.resync_last = 0
        self.turn = 0
        self.flit = 0
        self.sent_flits = 0
        self.tail_request = False

    def idle(self):
        return not (self.queue[VC_DATA] or self.queue[VC_ACK] or self.worm[VC_DATA]
                    or self.worm[VC_ACK] or self.tail_request or self.raw)

    def exchange_flag(self):
        return int(self.exchange[VC_DATA] or self.exchange[VC_ACK])

    def step(self, rsp, hold, resync, rng, idle_chance):
        """Takes the response seen this cycle, returns the flit for the next cycle."""
        if resync:
            self.credits = [0, 0]
        elif self.resync_last:
            self.credits = list(DEPTH)
        elif rsp & 0x30:
            for vc in (VC_DATA, VC_ACK):
                self.credits[vc] += (rsp >> (4 + vc)) & 1
                assert self.credits[vc] <= DEPTH[vc], f"port {self.port} credit overflow"
        self.resync_last = resync
        self.flit = 0
        if self.raw:
            self.flit = self.raw.popleft()
            return self.flit
        if resync or self.idle():
            return 0
        if self.tail_request and self.worm[VC_DATA] is None and self.credits[VC_DATA]:
            # A watchdog tail goes out between worms whatever the hold.
            self.tail_request = False
            self.credits[VC_DATA] -= 1
            self.flit = make_flit(VC_DATA, 0, 1, 1, 0)
            return self.flit
        if rng.random() < idle_chance:
            return 0
        order = (VC_DATA, VC_ACK) if self.turn == 0 else (VC_ACK, VC_DATA)
        self.turn ^= 1
        for vc in order:
            if self.worm[vc] is None:
                if self.credits[vc] == 0 or (hold >> vc) & 1 or not self.queue[vc]:
                    continue
                self.worm[vc] = deque(self.queue[vc].popleft())
                self.exchange[vc] = bool((unpack_flit(self.worm[vc][0])["data"] >> 11) & 1)
                self.head_wait[vc] = self.head_delay.pop(vc, 0)
            if self.head_wait[vc]:
                self.head_wait[vc] -= 1
                continue
            if self.credits[vc] == 0:
                continue
            if (self.worm[vc][0] >> HEAD_BIT) & 1 and (hold >> vc) & 1:
                continue
            flit = self.worm[vc].popleft()
            if not self.worm[vc]:
                self.worm[vc] = None
                self.exchange[vc] = False
            self.credits[vc] -= 1
            self.sent_flits += 1
            self.flit = flit
            return flit
        return 0


class PortRx:
    """Ejection link receiver with one FIFO per VC and registered credit pulses."""

    def __init__(self, port):
        self.port = port
        self.fifo = {VC_DATA: deque(), VC_ACK: deque()}
        self.credit_next = 0
        self.open = {VC_DATA: None, VC_ACK: None}
        self.packets = []
        self.aborted = 0
        self.popped_flits = 0
        self.pushed_flits = 0
        self.misrouted = 0

    def rsp(self):
        empty = sum((1 << vc) for vc in (VC_DATA, VC_ACK) if not self.fifo[vc])
        return (self.credit_next << 4) | (empty << 2)

    def step(self, flit_value, rng, pop_chance):
        credit = 0
        for vc in (VC_DATA, VC_ACK):
            if self.fifo[vc] and rng.random() < pop_chance:
                self.take(vc, self.fifo[vc].popleft())
                self.popped_flits += 1
                credit |= 1 << vc
        if (flit_value >> VALID_BIT) & 1:
            flit = unpack_flit(flit_value)
            vc = flit["vc"]
            assert len(self.fifo[vc]) < DEPTH[vc], f"port {self.port} vc {vc} FIFO overflow"
            self.fifo[vc].append(flit)
            self.pushed_flits += 1
        self.credit_next = credit

    def take(self, vc, flit):
        if flit["head"]:
            if self.open[vc] is not None:
                self.aborted += 1
            self.open[vc] = [flit]
        elif self.open[vc] is None:
            return
        else:
            self.open[vc].append(flit)
        if flit["tail"]:
            worm = self.open[vc]
            self.open[vc] = None
            head = worm[0]["data"]
            dest, bcast = (head >> 24) & 0x3F, (head >> 12) & 0x3F
            if head >> 31:
                bcast = 0
            if worm[-1]["poison"]:
                self.aborted += 1
            elif self.port not in members(dest, bcast):
                self.misrouted += 1
            else:
                self.packets.append(tuple(f["data"] for f in worm))

    def in_flight(self):
        return len(self.fifo[VC_DATA]) + len(self.fifo[VC_ACK])


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tx = [PortTx(p) for p in range(NUM_PORTS)]
        self.rx = [PortRx(p) for p in range(NUM_PORTS)]
        self.cycle = 0
        self.sent = {}
        self.idle_chance = 0.0
        self.pop_chance = 1.0
        self.pop_override = {}
        self.monitors = []
        self.next_tag = 0
        self.inject_cycle = {}
        self.arrive_cycle = {}
        self.straight_only = set()
        self.flits_driven = 0
        self.rsp_driven = 0
        self.exchange_driven = 0
        # In the block the ports read the stage-m flags through the group register, so a
        # port model sees the flags of the previous cycle beside the current enables.
        self.stagem_active_last = 0
        self.port_stagem_active = 0

    async def start(self, stagem_enable=0, stage0_bypass=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.rsp_driven = sum(0b001100 << (RSP_BITS * p) for p in range(NUM_PORTS))
        dut.rst_ni.value = 0
        dut.tx_fabric_flit_i.value = 0
        dut.tx_fabric_exchange_i.value = 0
        dut.rx_fabric_rsp_i.value = self.rsp_driven
        dut.part_fabric_forced_i.value = 0
        dut.fault_fabric_stagem_enable_i.value = stagem_enable
        dut.fault_fabric_stage0_bypass_i.value = stage0_bypass
        dut.fault_fabric_dead_i.value = 0
        dut.fault_fabric_stagem_fault_i.value = 0
        dut.fault_fabric_gen_i.value = 0
        dut.csr_fabric_watchdog_limit_i.value = limit_vector(0)
        dut.part_fabric_region_base_i.value = 0
        dut.part_fabric_region_mask_i.value = NUM_PORTS - 1
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    def packet(self, source, dest, length, bcast=0, path=0, ack=False, gen=0):
        tag = self.next_tag
        self.next_tag += 1
        vc = VC_ACK if ack else VC_DATA
        head = header(dest, source, bcast=0 if ack else bcast, path=path, ack=int(ack),
                      tag=tag, gen=gen)
        if ack:
            flits = [make_flit(vc, 1, 1, 0, head)]
        else:
            body = [((source << 29) | (tag << 5) | index) & 0xFFFFFFFF
                    for index in range(length)]
            flits = ([make_flit(vc, 1, 0, 0, head)]
                     + [make_flit(vc, 0, 0, 0, word) for word in body[:-1]]
                     + [make_flit(vc, 0, 1, 0, body[-1])])
        self.tx[source].queue[vc].append(flits)
        words = tuple(unpack_flit(f)["data"] for f in flits)
        targets = members(dest, bcast) if (bcast and not ack) else [dest]
        assert words not in self.sent, "testbench reused a packet"
        self.sent[words] = targets
        return words

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await ReadOnly()
            rsp_all = get_bits(dut.fabric_tx_rsp_o)
            hold_all = get_bits(dut.fabric_tx_hold_o)
            resync_all = get_bits(dut.fabric_tx_resync_o)
            rx_all = get_bits(dut.fabric_rx_flit_o)
            self.port_stagem_active = self.stagem_active_last
            self.stagem_active_last = get_bits(dut.fabric_all_stagem_active_o)
            for monitor in self.monitors:
                monitor(self)
            flits = 0
            heads = []
            rsp_next = 0
            exchange = 0
            for port in range(NUM_PORTS):
                rsp = (rsp_all >> (RSP_BITS * port)) & 0x3F
                hold = (hold_all >> (2 * port)) & 3
                resync = (resync_all >> port) & 1
                flit = self.tx[port].step(rsp, hold, resync, self.rng, self.idle_chance)
                exchange |= self.tx[port].exchange_flag() << port
                if flit:
                    flits |= flit << (FLIT_BITS * port)
                    if (flit >> HEAD_BIT) & 1:
                        heads.append((flit >> 1) & 0xFFFFFFFF)
                eject = (rx_all >> (FLIT_BITS * port)) & FLIT_MASK
                if (eject >> VALID_BIT) & 1 and (eject >> HEAD_BIT) & 1:
                    self.arrive_cycle.setdefault((port, (eject >> 1) & 0xFFFFFFFF), self.cycle)
                rx = self.rx[port]
                rx.step(eject, self.rng, self.pop_override.get(port, self.pop_chance))
                rsp_next |= rx.rsp() << (RSP_BITS * port)
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            # Both buses are wide, so they are written only when they change.
            if flits != self.flits_driven:
                dut.tx_fabric_flit_i.value = flits
                self.flits_driven = flits
            for data in heads:
                self.inject_cycle.setdefault(data, self.cycle)
            if rsp_next != self.rsp_driven:
                dut.rx_fabric_rsp_i.value = rsp_next
                self.rsp_driven = rsp_next
            if exchange != self.exchange_driven:
                dut.tx_fabric_exchange_i.value = exchange
                self.exchange_driven = exchange

    def busy(self):
        return (any(not t.idle() for t in self.tx)
                or any(r.in_flight() for r in self.rx))

    def boxes_at_targets(self):
        """Switch done leaves out a healthy stage-m box that is still leaving, so the
        bench also waits for every box to be where the enables and bypasses ask."""
        dut = self.dut
        return (get_bits(dut.fabric_all_stagem_active_o)
                == get_bits(dut.fault_fabric_stagem_enable_i)
                and get_bits(dut.fabric_all_stage0_active_o)
                == ALL_BOXES & ~get_bits(dut.fault_fabric_stage0_bypass_i))

    async def settle(self, limit=3000, quiet=40):
        """Runs until the port models are idle, every switch is done and every box is at
        its target for `quiet` cycles in a row. A flit still inside the fabric reaches a
        port FIFO within that time unless something hangs."""
        idle = 0
        for _ in range(limit):
            await self.run(1)
            if (self.busy() or not get_bits(self.dut.fabric_fault_switch_done_o)
                    or not self.boxes_at_targets()):
                idle = 0
            else:
                idle += 1
                if idle == quiet:
                    return
        raise AssertionError("fabric did not settle")

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.run(1)
        raise AssertionError(f"cycle watchdog: {what} after {limit} cycles")

    def delivered(self):
        result = {}
        for rx in self.rx:
            for packet in rx.packets:
                result.setdefault(packet, []).append(rx.port)
        return result

    def check_delivery(self, allow_loss=False):
        delivered = self.delivered()
        for words, ports in delivered.items():
            assert words in self.sent, f"unknown packet delivered to {ports}"
            assert len(ports) == len(set(ports)), f"duplicate delivery to {ports}"
            assert set(ports) <= set(self.sent[words]), (
                f"packet for {self.sent[words]} delivered to {ports}")
        missing = [w for w, targets in self.sent.items()
                   if sorted(delivered.get(w, [])) != sorted(targets)]
        if not allow_loss:
            assert not missing, f"{len(missing)} packets not delivered"
        return missing

    def forget_delivered(self):
        self.sent = {}
        for rx in self.rx:
            rx.packets = []

# ZERO-LOAD LATENCY
# Every destination from port 0, and from every port its neighbour, its complement and
# two spread destinations. With stage m in the path, the path bit follows destination
# bit 1, so both paths are taken from every source.
LATENCY_PAIRS = sorted({(0, dest) for dest in range(NUM_PORTS)}
                       | {(source, dest) for source in range(NUM_PORTS)
                          for dest in (source ^ 1, source ^ (NUM_PORTS - 1),
                                       (source + 1) % NUM_PORTS, (5 * source + 3) % NUM_PORTS)})


def latency_path(source, dest, stagem_in_path):
    return (dest >> 1) & 1 if stagem_in_path else 0


def box_of(stage, label):
    """Box that carries `label` at `stage`, by the labelling rule of the fabric note."""
    if stage == LOG_PORTS:
        return label >> 1
    return ((label >> (stage + 1)) << stage) | (label & ((1 << stage) - 1))


def box_crossings(pairs, stagem_in_path):
    """(stage, box, exchange) for every box crossed by the pairs, from the model's links."""
    crossings = set()
    top = LOG_PORTS if stagem_in_path else LOG_PORTS - 1
    for source, dest in pairs:
        secondary = bool(latency_path(source, dest, stagem_in_path))
        for stage in range(top, -1, -1):
            link_in = source if stage == LOG_PORTS else stage_link(
                source, dest, stage + 1, LOG_PORTS, secondary)
            link_out = stage_link(source, dest, stage, LOG_PORTS, secondary)
            crossings.add((stage, box_of(stage, link_in), link_in != link_out))
    return crossings


@cocotb.test()
async def zero_load_latency(dut):
    """One packet at a time over a set of pairs that crosses every box both ways: a head
    takes two cycles per box."""
    bench = Bench(dut, 1)
    await bench.start(stagem_enable=0)
    for enabled in (0, 1):
        stages = LOG_PORTS + enabled
        expected = {(stage, box, exchange) for stage in range(stages)
                    for box in range(NUM_BOXES) for exchange in (False, True)}
        assert box_crossings(LATENCY_PAIRS, enabled) == expected, "pair set misses a box"
        if enabled:
            dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
            await bench.settle()
            assert get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES
        for source, dest in LATENCY_PAIRS:
            path = latency_path(source, dest, enabled)
            words = bench.packet(source, dest, 4, path=path)
            await bench.run_until(lambda: words in bench.rx[dest].packets, 200,
                                  f"{source}->{dest} not delivered")
            # Credits are home a few cycles after the last pop, so a short quiet time
            # keeps every head at zero load.
            await bench.settle(quiet=6)
            latency = bench.arrive_cycle[(dest, words[0])] - bench.inject_cycle[words[0]]
            assert latency == BOX * stages, (
                f"{source}->{dest} path {path}: head took {latency} cycles")
    bench.check_delivery()


async def random_traffic(bench, cycles, load=0.3, ack_share=0.3, ports=None):
    """Random packets from every port, or from and to `ports` only."""
    dut = bench.dut
    sources = range(NUM_PORTS) if ports is None else ports
    dests = range(NUM_PORTS) if ports is None else ports
    for _ in range(cycles):
        # Packets queued here are committed in the next cycle, whose port view holds the
        # flags read in the last one.
        stagem_active = bench.stagem_active_last
        stagem_enable = get_bits(dut.fault_fabric_stagem_enable_i)
        stage0_bypass = (get_bits(dut.fault_fabric_stage0_bypass_i)
                         | (ALL_BOXES & ~get_bits(dut.fabric_all_stage0_active_o)))
        for source in sources:
            if bench.rng.random() < load / 6:
                dest = bench.rng.choice(dests)
                exchange = ((stagem_active & stagem_enable) >> (source // 2)) & 1
                path = bench.rng.randrange(2) if exchange else 0
                if source in bench.straight_only:
                    path = 0
                if (stage0_bypass >> (dest // 2)) & 1:
                    # Stage m must take over bit 0 ahead of the bypassed stage-0 box.
                    path = (source ^ dest) & 1
                    if path and not exchange:
                        continue
                ack = bench.rng.random() < ack_share
                bench.packet(source, dest, bench.rng.randint(1, 16), path=path, ack=ack)
        await bench.run(1)


# SWITCHING UNDER RANDOM TRAFFIC
@cocotb.test()
async def drained_switching_under_traffic(dut):
    """Stage-m enable and stage-0 re-enable switch at worm boundaries and lose nothing."""
    bench = Bench(dut, 2)
    bench.pop_chance = 0.7
    await bench.start(stagem_enable=0, stage0_bypass=boxes(2))
    await random_traffic(bench, 300)
    dut.fault_fabric_stagem_enable_i.value = all_boxes_but(2)
    await random_traffic(bench, 300)
    dut.fault_fabric_stage0_bypass_i.value = 0
    await random_traffic(bench, 300)
    await bench.settle()
    assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(2)
    assert get_bits(dut.fabric_all_stage0_active_o) == ALL_BOXES
    bench.check_delivery()
    assert sum(rx.aborted for rx in bench.rx) == 0, "aborted worm without a dead component"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"


@cocotb.test()
async def dead_box_bypass_under_traffic(dut):
    """A bypassed stage-0 box and a disabled stage-m box are left as dead: cut worms end
    aborted, receivers never overflow, and traffic afterwards is delivered whole."""
    bench = Bench(dut, 3)
    bench.pop_chance = 0.5
    await bench.start(stagem_enable=ALL_BOXES, stage0_bypass=0)
    await random_traffic(bench, 400, load=0.6)
    dut.fault_fabric_stage0_bypass_i.value = boxes(1)
    dut.fault_fabric_stagem_enable_i.value = all_boxes_but(1)
    dut.fault_fabric_stagem_fault_i.value = boxes(1)
    await random_traffic(bench, 400, load=0.6)
    await bench.settle()
    assert get_bits(dut.fabric_all_stage0_active_o) == all_boxes_but(1)
    assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(1)
    # Only worms that start at stage-m box 1 or end at stage-0 box 1 may be lost.
    lost = [words for words in bench.check_delivery(allow_loss=True)
            if not ({2, 3} & {(words[0] >> 18) & 0x3F, (words[0] >> 24) & 0x3F})]
    assert not lost, f"{len(lost)} packets lost away from the dead boxes"
    bench.forget_delivered()
    await random_traffic(bench, 300)
    await bench.settle()
    bench.check_delivery()


@cocotb.test()
async def dead_stage0_with_full_receiver(dut):
    """A stage-0 box is bypassed while the ports behind it hold full FIFOs that came
    through it. The new sender must not send until those FIFOs are empty. Every port
    sends 12-beat packets and acknowledgments into the two stalled ports."""
    bench = Bench(dut, 5)
    await bench.start(stagem_enable=ALL_BOXES, stage0_bypass=0)
    bench.pop_override = {2: 0.0, 3: 0.0}
    # At least 48 data packets, so the FIFOs on both paths are full.
    for _ in range(max(1, 48 // NUM_PORTS)):
        for source in range(NUM_PORTS):
            dest = 2 + (source & 1)
            bench.packet(source, dest, 12, path=(source ^ dest) & 1)
            bench.packet(source, dest, 1, path=(source ^ dest) & 1, ack=True)
    await bench.run(120)
    dut.fault_fabric_stage0_bypass_i.value = boxes(1)
    await bench.run(60)
    assert get_bits(dut.fabric_all_stage0_active_o) == all_boxes_but(1)
    assert get_bits(dut.fabric_fault_switch_done_o) == 0, "switched before the FIFOs drained"
    bench.pop_override = {2: 0.2, 3: 0.2}
    await bench.settle(limit=20000)
    assert sum(bench.rx[p].aborted for p in (2, 3)) > 0, "cut worm not closed as aborted"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    bench.check_delivery(allow_loss=True)


# DRAIN AND MULTICAST PRESENCE
REGION_BASE = NUM_PORTS // 2
REGION_MASK = NUM_PORTS // 2 - 1
REGION = range(REGION_BASE, NUM_PORTS)


@cocotb.test()
async def drain_and_multicast_presence(dut):
    """Drained never reads high while a flit of the region (the upper half) is in flight,
    and the idle lower half reads drained throughout. Multicast presence covers a
    multicast to the whole upper half from injection to the last port FIFO."""
    bench = Bench(dut, 4)
    bench.pop_chance = 0.6
    await bench.start(stagem_enable=0)
    history = deque(maxlen=8)
    violations = []

    def monitor(bench):
        sent = sum(bench.tx[p].sent_flits for p in REGION)
        popped = sum(bench.rx[p].popped_flits for p in REGION)
        history.append(sent > popped)
        drained = get_bits(bench.dut.fabric_part_drained_o)
        if drained and len(history) >= 5 and (history[-4] or history[-5]):
            violations.append(bench.cycle)

    # Traffic only inside the region, one packet every ten cycles on average
    dut.part_fabric_region_base_i.value = REGION_BASE
    dut.part_fabric_region_mask_i.value = REGION_MASK
    bench.monitors.append(monitor)
    busy_cycles = 0
    for _ in range(600):
        if bench.rng.random() < 0.1:
            bench.packet(bench.rng.choice(REGION), bench.rng.choice(REGION),
                         bench.rng.randint(1, 16))
        await bench.run(1)
        busy_cycles += 1 - get_bits(dut.fabric_part_drained_o)
    await bench.settle()
    assert get_bits(dut.fabric_part_drained_o) == 1, "idle region not drained"
    assert 100 < busy_cycles < 600, f"region read busy for {busy_cycles} of 600 cycles"
    bench.check_delivery()

    # The idle lower half reads drained throughout traffic in the upper half
    bench.monitors.clear()
    dut.part_fabric_region_base_i.value = 0
    await bench.run(6)
    for _ in range(200):
        if bench.rng.random() < 0.2:
            bench.packet(bench.rng.choice(REGION), bench.rng.choice(REGION), 8)
        await bench.run(1)
        assert get_bits(dut.fabric_part_drained_o) == 1, "idle region read busy"
    await bench.settle()

    # Multicast from the second port of the region to all of it. While a member still
    # waits for a flit that the source has put on its injection link, and that has not
    # reached the member's ejection link, presence must read high in the next cycle.
    source = REGION_BASE + 1
    words = bench.packet(source, REGION_BASE, 10, bcast=REGION_MASK)
    sent_base = bench.tx[source].sent_flits
    pushed_base = [bench.rx[p].pushed_flits for p in range(NUM_PORTS)]
    state = {"in_fabric": False, "seen": 0}
    missed = []

    def presence_monitor(bench):
        present = get_bits(bench.dut.fabric_part_mcast_present_o)
        if state["in_fabric"] and not present:
            missed.append(bench.cycle)
        state["seen"] += 1 if present else 0
        eject = get_bits(bench.dut.fabric_rx_flit_o)
        arrived = min(bench.rx[p].pushed_flits - pushed_base[p]
                      + ((eject >> (FLIT_BITS * p + VALID_BIT)) & 1) for p in REGION)
        state["in_fabric"] = bench.tx[source].sent_flits - sent_base > arrived

    bench.monitors.append(presence_monitor)
    await bench.run(80)
    bench.monitors.clear()
    await bench.settle()
    delivered = bench.delivered()
    assert sorted(delivered.get(words, [])) == list(REGION), "multicast not delivered"
    assert state["seen"] > 0, "multicast presence never seen"
    assert not missed, f"multicast in the fabric but not present at cycles {missed[:5]}"
    assert get_bits(dut.fabric_part_mcast_present_o) == 0, "presence stuck after delivery"
    assert not violations, f"drained read high with flits in flight at cycles {violations[:5]}"


# FIREWALL
@cocotb.test()
async def forced_link_reaches_firewall(dut):
    """A head forced onto a public link signal reaches the next box: an exchange head
    forced into a forced stage-1 box is dropped and reported once."""
    bench = Bench(dut, 6)
    await bench.start(stagem_enable=0)
    # Stage-1 box 0 pairs labels 0 and 2, forced straight.
    dut.part_fabric_forced_i.value = 1 << NUM_BOXES
    await bench.run(4)
    # Head on stage-2 output link 0 (label 0 carries d2 = 0, s1 = 0, s0 = 0) from source 0
    # to destination 2, which needs the stage-1 exchange.
    link = tap_flit(dut, 2, 0)
    pulses = []

    def monitor(bench):
        firewall = get_bits(bench.dut.fabric_csr_firewall_o)
        if firewall:
            pulses.append(firewall)

    bench.monitors.append(monitor)
    await FallingEdge(dut.clk_i)
    mark_forced(dut, 2, 0)
    link.value = Force(make_flit(VC_DATA, 1, 1, 0, header(2, 0)))
    await FallingEdge(dut.clk_i)
    link.value = Release()
    mark_forced(dut, 2, 0, forced=False)
    await bench.run(12)
    assert pulses == [1 << (2 * NUM_BOXES)], f"firewall bits {[hex(p) for p in pulses]}"
    assert sum(rx.pushed_flits for rx in bench.rx) == 0, "forced head passed the firewall"


# LINK SWITCHING UNDER LONG WORMS
def field(value, index, width):
    return (value >> (width * index)) & ((1 << width) - 1)


class ResyncReleaseMonitor:
    """A port leaves resync only after its receiver, and the level-m link behind it, have
    reported both FIFOs empty with no flit on the link for the two cycles before."""

    def __init__(self, dut):
        self.dut = dut
        self.quiet = [deque([False, False], maxlen=2) for _ in range(NUM_PORTS)]
        self.resync_last = [0] * NUM_PORTS
        self.releases = 0
        self.violations = []

    def __call__(self, bench):
        dut = self.dut
        resync_all = get_bits(dut.fabric_tx_resync_o)
        rsp_all = get_bits(dut.fabric_tx_rsp_o)
        inject_all = get_bits(dut.tx_fabric_flit_i)
        for port in range(NUM_PORTS):
            resync = (resync_all >> port) & 1
            if self.resync_last[port] and not resync:
                self.releases += 1
                if not all(self.quiet[port]):
                    self.violations.append((bench.cycle, port))
            self.resync_last[port] = resync
            level_rsp = get_bits(dut.link_rsp[LOG_PORTS][port])
            level_flit = get_bits(dut.link_flit[LOG_PORTS][port])
            port_rsp = field(rsp_all, port, RSP_BITS)
            inject = field(inject_all, port, FLIT_BITS)
            self.quiet[port].append(((level_rsp >> 2) & 3) == 3
                                    and not (level_flit >> VALID_BIT) & 1
                                    and ((port_rsp >> 2) & 3) == 3
                                    and not (inject >> VALID_BIT) & 1)

    def check(self):
        assert self.releases > 0, "no port left resync, the rule was never exercised"
        assert not self.violations, (
            f"resync released without two quiet cycles at (cycle, port) {self.violations[:5]}")


def check_order(bench, sent_order):
    """Per source, destination and VC, packets arrive in the order they were queued."""
    for (source, dest, vc), queued in sent_order.items():
        received = [w for w in bench.rx[dest].packets if w in set(queued)]
        expected = [w for w in queued if w in set(received)]
        assert received == expected, f"{source}->{dest} vc {vc} delivered out of order"


def queue_worms(bench, sent_order, sources, dests, worms, path_of):
    for index in range(worms):
        for source in sources:
            dest = dests[(index + source) % len(dests)]
            words = bench.packet(source, dest, 16, path=path_of(source, dest))
            sent_order.setdefault((source, dest, VC_DATA), []).append(words)
            ack = bench.packet(source, dest, 1, path=path_of(source, dest), ack=True)
            sent_order.setdefault((source, dest, VC_ACK), []).append(ack)


async def run_until_worm_open(bench, source, limit=200):
    for _ in range(limit):
        if bench.tx[source].worm[VC_DATA] is not None:
            return
        await bench.run(1)
    raise AssertionError(f"port {source} never started a worm")


@cocotb.test()
async def switch_in_at_every_worm_phase(dut):
    """A stage-m box enters the path, and a bypassed stage-0 box returns, while 16-beat
    worms with idle gaps stream through the links on both VCs under back-pressure. The
    target changes at every phase of the worm. Every packet arrives once, whole, at its
    destination and in order per pair and VC, and every resync ends after two quiet
    cycles."""
    bench = Bench(dut, 7)
    bench.idle_chance = 0.4
    bench.pop_chance = 0.6
    await bench.start(stagem_enable=all_boxes_but(0), stage0_bypass=0)
    monitor = ResyncReleaseMonitor(dut)
    bench.monitors.append(monitor)
    sent_order = {}
    phases = range(0, 20, 2)

    # Stage-m box 0 (ports 0 and 1) enters, primary paths only while it is bypassed. The
    # second pass has one sender with long idle gaps and receivers that never stall, so a
    # worm often pauses with its link empty and its credits home.
    for sources, idle, pop in (((0, 1), 0.4, 0.6), ((0,), 0.6, 1.0)):
        bench.idle_chance = idle
        bench.pop_chance = pop
        for offset in phases:
            queue_worms(bench, sent_order, sources, top_ports(4), 3, lambda s, d: 0)
            await run_until_worm_open(bench, 0)
            await bench.run(offset)
            dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
            await bench.settle()
            assert get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES, "stage-m box 0 not in"
            dut.fault_fabric_stagem_enable_i.value = all_boxes_but(0)
            await bench.settle()
            assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(0), (
                "stage-m box 0 not out")

    # Stage-0 box 2 (ports 4 and 5) returns, stage m takes over bit 0 while it is out
    bench.idle_chance = 0.4
    bench.pop_chance = 0.6
    dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
    await bench.settle()
    for offset in phases:
        dut.fault_fabric_stage0_bypass_i.value = boxes(2)
        await bench.settle()
        assert get_bits(dut.fabric_all_stage0_active_o) == all_boxes_but(2), "stage-0 box 2 in"
        queue_worms(bench, sent_order, (0, 3, 6), (4, 5), 3, lambda s, d: (s ^ d) & 1)
        await run_until_worm_open(bench, 0)
        await bench.run(offset)
        dut.fault_fabric_stage0_bypass_i.value = 0
        await bench.settle()
        assert get_bits(dut.fabric_all_stage0_active_o) == ALL_BOXES, "stage-0 box 2 not back"

    bench.check_delivery()
    check_order(bench, sent_order)
    assert sum(rx.aborted for rx in bench.rx) == 0, "aborted worm without a dead component"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    monitor.check()


@cocotb.test()
async def dead_stagem_resync_release(dut):
    """A stage-m box leaves the path as dead while 16-beat worms stream through it, at
    several phases. Its ports stay in resync until the links behind the bypass have been
    quiet for two cycles, receivers never overflow, and later traffic arrives whole."""
    bench = Bench(dut, 8)
    bench.idle_chance = 0.2
    bench.pop_chance = 0.7
    await bench.start(stagem_enable=ALL_BOXES, stage0_bypass=0)
    monitor = ResyncReleaseMonitor(dut)
    bench.monitors.append(monitor)
    sent_order = {}
    dests = (0, 1) + top_ports(2)
    for offset in range(0, 20, 3):
        queue_worms(bench, sent_order, (2, 3), dests, 2, lambda s, d: 0)
        await run_until_worm_open(bench, 2)
        await bench.run(offset)
        dut.fault_fabric_stagem_enable_i.value = all_boxes_but(1)
        dut.fault_fabric_stagem_fault_i.value = boxes(1)
        await bench.settle()
        assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(1), (
            "stage-m box 1 not out")
        dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
        dut.fault_fabric_stagem_fault_i.value = 0
        await bench.settle()
        assert get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES, "stage-m box 1 not in"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    bench.check_delivery(allow_loss=True)
    check_order(bench, sent_order)
    monitor.check()

    bench.forget_delivered()
    sent_order = {}
    queue_worms(bench, sent_order, (2, 3), dests, 2, lambda s, d: 0)
    await bench.settle()
    bench.check_delivery()
    check_order(bench, sent_order)


@cocotb.test()
async def switch_cycle_cuts_both_paths(dut):
    """A port's credit watchdog may put an aborted tail on its link between worms while
    the port is held. A tail that is on the link in the first cycle of the port's resync
    was launched before the resync was seen, so the cut must keep it off the level-m link.
    The tail is swept over the cycles around the switch of stage-m box 0."""
    bench = Bench(dut, 9)
    await bench.start(stagem_enable=0)
    state = {"resync_last": 0, "hits": 0, "leaks": []}

    def monitor(bench):
        resync = get_bits(bench.dut.fabric_tx_resync_o) & 1
        inject = get_bits(bench.dut.tx_fabric_flit_i) & FLIT_MASK
        level = get_bits(bench.dut.link_flit[LOG_PORTS][0])
        if resync and not state["resync_last"] and (inject >> VALID_BIT) & 1:
            state["hits"] += 1
            if (level >> VALID_BIT) & 1:
                state["leaks"].append(bench.cycle)
        state["resync_last"] = resync

    bench.monitors.append(monitor)
    for delay in range(12):
        dut.fault_fabric_stagem_enable_i.value = boxes(0)
        await bench.run(delay)
        bench.tx[0].tail_request = True
        await bench.settle()
        assert get_bits(dut.fabric_all_stagem_active_o) == boxes(0), "stage-m box 0 not in"
        dut.fault_fabric_stagem_enable_i.value = 0
        await bench.settle()
    assert state["hits"] > 0, "no tail met the first resync cycle, the cut was not exercised"
    assert not state["leaks"], f"flit crossed the cut at cycles {state['leaks']}"

    words = bench.packet(0, 5, 16)
    dut.fault_fabric_stagem_enable_i.value = boxes(0)
    await bench.settle()
    assert words in bench.delivered(), "packet after the sweep not delivered"
    bench.check_delivery()
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"


# HEALTHY STAGE-M BOXES LEAVING THE PATH
def exchange_queued(bench, ports):
    """True while a port still queues an exchange-path data head it has not started."""
    for port in ports:
        for packet in bench.tx[port].queue[VC_DATA]:
            if (unpack_flit(packet[0])["data"] >> 11) & 1:
                return True
    return False


def hold_bits(ports, vcs):
    return sum(1 << (2 * port + vc) for port in ports for vc in vcs)


@cocotb.test()
async def healthy_stagem_leave_under_traffic(dut):
    """Stage-m boxes whose enable falls with no fault declared leave the path at a worm
    boundary: random traffic and 16-beat worms through them arrive whole, once and in
    order, no worm is aborted and every resync ends after two quiet cycles. A fault that
    is declared while such a box still drains behind stalled receivers cuts it at once."""
    bench = Bench(dut, 10)
    bench.pop_chance = 0.7
    await bench.start(stagem_enable=ALL_BOXES, stage0_bypass=0)
    monitor = ResyncReleaseMonitor(dut)
    bench.monitors.append(monitor)
    sent_order = {}
    dests = (0, 1) + top_ports(2)

    # Random traffic over both paths, then boxes 1 and 2 leave
    await random_traffic(bench, 300, load=0.5)
    bench.straight_only = {2, 3, 4, 5}
    while exchange_queued(bench, bench.straight_only):
        await random_traffic(bench, 1, load=0.5)
    dut.fault_fabric_stagem_enable_i.value = all_boxes_but(1, 2)
    await random_traffic(bench, 400, load=0.5)
    await bench.settle()
    assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(1, 2), (
        "boxes 1 and 2 not out")
    dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
    await random_traffic(bench, 200, load=0.5)
    await bench.settle()
    assert get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES, "boxes 1 and 2 not back"

    # Box 1 leaves at every phase of a 16-beat worm, with gaps and back-pressure
    bench.idle_chance = 0.3
    bench.pop_chance = 0.6
    for offset in range(0, 20, 2):
        queue_worms(bench, sent_order, (2, 3), dests, 2, lambda s, d: 0)
        await run_until_worm_open(bench, 2)
        await bench.run(offset)
        dut.fault_fabric_stagem_enable_i.value = all_boxes_but(1)
        await bench.settle()
        assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(1), "box 1 not out"
        dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
        await bench.settle()
    bench.check_delivery()
    check_order(bench, sent_order)
    assert sum(rx.aborted for rx in bench.rx) == 0, "healthy box left with an aborted worm"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    monitor.check()

    # A fault declared during the drain cuts the box
    bench.idle_chance = 0.0
    bench.pop_override = {0: 0.0, 1: 0.0}
    queue_worms(bench, sent_order, (2, 3), (0, 1), 3, lambda s, d: 0)
    await bench.run(60)
    dut.fault_fabric_stagem_enable_i.value = all_boxes_but(1)
    await bench.run(40)
    assert get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES, "box left before draining"
    held = get_bits(dut.fabric_tx_hold_o) & hold_bits((2, 3), (VC_DATA, VC_ACK))
    assert held == hold_bits((2, 3), (VC_DATA,)), "ports 2 and 3 not held on data"
    dut.fault_fabric_stagem_fault_i.value = boxes(1)
    await bench.run(3)
    assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(1), (
        "declared fault did not cut")
    bench.pop_override = {}
    await bench.settle()
    assert sum(bench.rx[p].aborted for p in (0, 1)) > 0, "cut worm not closed as aborted"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    bench.check_delivery(allow_loss=True)


# PREVIOUS-GENERATION PRESENCE
PART_PORTS = NUM_PORTS // 2
PART_BITS = (1 << PART_PORTS) - 1


def gen_vector(gens):
    return sum(gens[port // PART_PORTS] << (2 * port) for port in range(NUM_PORTS))


@cocotb.test()
async def previous_generation_presence(dut):
    """The two halves of the fabric run as two partitions with their own generations. A
    head that carries the generation before its partition's own must be reported from the
    cycle after it is put on the injection link until it has left the ejection link, also
    when a bump makes the heads in flight stale, and no bit may read high more than four
    cycles after the last such head has left or later than three cycles after a
    generation change."""
    bench = Bench(dut, 11)
    bench.pop_chance = 0.5
    await bench.start(stagem_enable=ALL_BOXES, stage0_bypass=0)
    gens = [2, 1]
    dut.fault_fabric_gen_i.value = gen_vector(gens)
    heads = ({}, {})
    gen_changed = {"cycle": 0}
    misses = []
    spurious = []
    seen = {"high": 0, "checked_low": 0}

    def monitor(bench):
        stale = get_bits(bench.dut.fabric_fault_stale_o)
        gen_all = get_bits(bench.dut.fault_fabric_gen_i)
        t = bench.cycle
        for part in (0, 1):
            current = (gen_all >> (2 * PART_PORTS * part)) & 3
            previous = (current - 1) & 3
            bits = (stale >> (PART_PORTS * part)) & PART_BITS
            must = False
            may = False
            done = []
            for data, (dest, gen) in heads[part].items():
                injected = bench.inject_cycle.get(data)
                if injected is None:
                    continue
                arrived = bench.arrive_cycle.get((dest, data))
                if arrived is not None and arrived < t - 4:
                    done.append(data)
                    continue
                if gen != previous:
                    continue
                if injected <= t - 1 and arrived is None:
                    must = True
                if injected <= t:
                    may = True
            # A head that left more than four cycles ago cannot make the bit read high.
            for data in done:
                del heads[part][data]
            if must:
                seen["high"] += 1
                if not bits:
                    misses.append((t, part))
            if not may and t - gen_changed["cycle"] > 3:
                seen["checked_low"] += 1
                if bits:
                    spurious.append((t, part))

    bench.monitors.append(monitor)

    async def traffic(cycles, stale_share):
        for _ in range(cycles):
            for source in range(NUM_PORTS):
                if bench.rng.random() < 0.06:
                    part = source // PART_PORTS
                    dest = PART_PORTS * part + bench.rng.randrange(PART_PORTS)
                    gen = gens[part]
                    if part == 0 and bench.rng.random() < stale_share:
                        gen = (gen - 1) & 3
                    ack = bench.rng.random() < 0.3
                    words = bench.packet(source, dest, bench.rng.randint(1, 16),
                                         path=bench.rng.randrange(2), ack=ack, gen=gen)
                    heads[part][words[0]] = (dest, gen)
            await bench.run(1)

    await traffic(400, 0.3)
    # Bump partition 0 with current heads in flight, they become the stale ones
    gens[0] = 3
    dut.fault_fabric_gen_i.value = gen_vector(gens)
    gen_changed["cycle"] = bench.cycle + 1
    await traffic(300, 0.0)
    await bench.settle()
    bench.check_delivery()
    assert seen["high"] > 50, "too few cycles with a previous-generation head in flight"
    assert seen["checked_low"] > 50, "too few cycles checked for a clear bit"
    assert not misses, f"previous-generation head not reported at (cycle, partition) {misses[:5]}"
    assert not spurious, f"bit high with no such head at (cycle, partition) {spurious[:5]}"


# OVERFLOW EVENTS
@cocotb.test()
async def overflow_event_on_full_fifo(dut):
    """A flit forced onto a link whose receiving box FIFO is full is dropped and reported
    once, both as an overflow event of that link and in the per-box overflow status."""
    bench = Bench(dut, 12)
    await bench.start(stagem_enable=0)
    bench.pop_override = {0: 0.0}
    words = bench.packet(0, 0, 16)
    await bench.run(80)
    # Port 0 stalls, so the worm fills every data FIFO from the port back to stage 2 at
    # least. Stage-2 output link 0 feeds input 0 of stage-1 box 0.
    fifo_count = get_bits(scope(dut, "g_stage[1]", "g_box[0]").in_fifo_count)
    assert fifo_count & 0x7 == DEPTH[VC_DATA], f"stage-1 box 0 input FIFO holds {fifo_count}"
    link = tap_flit(dut, 2, 0)
    events = []
    statuses = []

    def monitor(bench):
        event_all = get_bits(bench.dut.fabric_fault_event_o)
        for level in range(LOG_PORTS + 1):
            for label in range(NUM_PORTS):
                if (event_all >> (EVENT_BITS * (level * NUM_PORTS + label))) & 1:
                    events.append((level, label))
        status = get_bits(bench.dut.fabric_csr_overflow_o)
        if status:
            statuses.append(status)

    bench.monitors.append(monitor)
    await FallingEdge(dut.clk_i)
    mark_forced(dut, 2, 0)
    link.value = Force(make_flit(VC_DATA, 0, 0, 0, 0x5A5A5A5A))
    await FallingEdge(dut.clk_i)
    link.value = Release()
    mark_forced(dut, 2, 0, forced=False)
    await bench.run(8)
    assert events == [(2, 0)], f"overflow events {events}"
    assert statuses == [1 << (2 * NUM_BOXES)], f"overflow status {statuses}"
    bench.monitors.clear()
    bench.pop_override = {}
    await bench.settle()
    assert words in bench.delivered(), "worm behind the dropped flit not delivered"


# DEAD LINK MARKS
@cocotb.test()
async def dead_link_purge_and_return(dut):
    """A stage-2 output link is marked dead under traffic: worms routed to it are purged
    at its sender and cut at its receiver, every packet that avoids it arrives whole, and
    no FIFO overflows. When the mark clears the link returns with its sender's counters
    full, checked by the credit-conservation assertions, and carries traffic again."""
    bench = Bench(dut, 13)
    bench.pop_chance = 0.7
    await bench.start(stagem_enable=ALL_BOXES, stage0_bypass=0)
    dead_level, dead_label = 2, 0
    crossing = set()

    def crosses(source, dest, path):
        return stage_link(source, dest, dead_level, LOG_PORTS, bool(path)) == dead_label

    async def traffic(cycles, avoid):
        for _ in range(cycles):
            for source in range(NUM_PORTS):
                if bench.rng.random() < 0.05:
                    dest = bench.rng.randrange(NUM_PORTS)
                    path = bench.rng.randrange(2)
                    if avoid and crosses(source, dest, path):
                        continue
                    ack = bench.rng.random() < 0.3
                    words = bench.packet(source, dest, bench.rng.randint(1, 16), path=path,
                                         ack=ack)
                    if crosses(source, dest, path):
                        crossing.add(words)
            await bench.run(1)

    await traffic(300, avoid=False)
    # A worm from 0 to a stalled port 1 fills the receiving FIFO and is open on the link
    # when the mark rises, so the flush and the purge both cost the sender credits.
    bench.pop_override = {1: 0.0}
    crossing.add(bench.packet(0, 1, 16))
    await run_until_worm_open(bench, 0)
    await bench.run(30)
    dut.fault_fabric_dead_i.value = 1 << (dead_level * NUM_PORTS + dead_label)
    await bench.run(20)
    bench.pop_override = {}
    await traffic(300, avoid=True)
    await bench.settle()
    missing = bench.check_delivery(allow_loss=True)
    lost = [words for words in missing if words not in crossing]
    assert not lost, (f"{len(lost)} packets that avoid the dead link were lost, "
                      f"heads {[hex(words[0]) for words in lost[:5]]}")
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"

    # The mark clears, traffic over the link again
    bench.forget_delivered()
    dut.fault_fabric_dead_i.value = 0
    crossing.clear()
    await traffic(400, avoid=False)
    await bench.settle()
    assert crossing, "no traffic crossed the returned link"
    bench.check_delivery()
    assert sum(rx.aborted for rx in bench.rx) == 0, "aborted worm on a live fabric"


@cocotb.test()
async def dead_level_m_link_behind_bypass(dut):
    """Level-m link 0 is marked dead while stage-m box 0 is bypassed and port 0 has flits
    in the stage m-1 input that the link feeds. The mark clears while port 0 still streams
    into the purge, so a flit or its credit is lost at the fall. The port must be in resync
    from the cycle after the fall until that input has been quiet for two cycles, and must
    then carry traffic again with every counter full. Other traffic is never disturbed."""
    bench = Bench(dut, 16)
    bench.pop_chance = 0.7
    await bench.start(stagem_enable=0, stage0_bypass=0)
    monitor = ResyncReleaseMonitor(dut)
    bench.monitors.append(monitor)
    resync_seen = {}
    bench.monitors.append(
        lambda b: resync_seen.__setitem__(b.cycle, get_bits(dut.fabric_tx_resync_o) & 1))
    dead_bit = 1 << (LOG_PORTS * NUM_PORTS)
    stalled = 1
    cut = set()

    async def traffic(cycles):
        # Sources other than port 0, into every port but the stalled one
        for _ in range(cycles):
            for source in range(1, NUM_PORTS):
                if bench.rng.random() < 0.04:
                    dest = bench.rng.choice([d for d in range(NUM_PORTS) if d != stalled])
                    bench.packet(source, dest, bench.rng.randint(1, 16),
                                 ack=bench.rng.random() < 0.3)
            await bench.run(1)

    # Port 0 streams into a stalled port until its stage m-1 input holds flits
    await traffic(200)
    bench.pop_override = {stalled: 0.0}
    for _ in range(5):
        cut.add(bench.packet(0, stalled, 16))
    await run_until_worm_open(bench, 0)
    for _ in range(200):
        if get_bits(dut.box_in_count[LOG_PORTS - 1][0]) & 0x7 == DEPTH[VC_DATA]:
            break
        await traffic(1)
    else:
        raise AssertionError("stage m-1 input 0 never filled")

    dut.fault_fabric_dead_i.value = dead_bit
    await traffic(40)
    assert bench.tx[0].worm[VC_DATA] is not None, (
        "port 0 no longer streams into the purge, so the case is not exercised")
    assert get_bits(dut.box_in_count[LOG_PORTS - 1][0]) == 0, "dead input not flushed"

    # The mark clears with the port's counter short
    dut.fault_fabric_dead_i.value = 0
    fall = bench.cycle
    bench.pop_override = {}
    await traffic(3)
    seen = [resync_seen[fall + index] for index in range(3)]
    assert seen[1], f"port 0 not in resync the cycle after the mark fell, seen {seen}"
    await traffic(200)
    await bench.settle()
    missing = bench.check_delivery(allow_loss=True)
    lost = [words for words in missing if words not in cut]
    assert not lost, f"{len(lost)} packets that avoid the dead link were lost"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    monitor.check()

    # Port 0 sends over the returned link again, to every port
    bench.forget_delivered()
    aborted = sum(rx.aborted for rx in bench.rx)
    for dest in range(NUM_PORTS):
        bench.packet(0, dest, 16)
        bench.packet(0, dest, 1, ack=True)
    await traffic(300)
    await bench.settle()
    bench.check_delivery()
    assert sum(rx.aborted for rx in bench.rx) == aborted, "aborted worm on a live fabric"


@cocotb.test()
async def inject_into_dead_level_m_link(dut):
    """A level-m link is marked dead under traffic while its stage-m box is bypassed, with
    the port inside a worm and its flits filling the stage m-1 input behind the link. The
    port is in resync from the cycle after the mark until that input is flushed, and then
    every flit it sends is dropped with its credit returned, so its worms end at once and
    its counters are full when it is idle. First the box is enabled with the mark and
    switches in within a few cycles, then (on the other port of the box) it stays
    bypassed. Only the port's own purged worms are lost and no link reports an event."""
    bench = Bench(dut, 21)
    bench.pop_chance = 0.7
    await bench.start(stagem_enable=0, stage0_bypass=0)
    monitor = ResyncReleaseMonitor(dut)
    events = EventMonitor()
    bench.monitors += [monitor, events]
    resync_seen = {}
    bench.monitors.append(
        lambda b: resync_seen.__setitem__(b.cycle, get_bits(dut.fabric_tx_resync_o)))
    stalled = NUM_PORTS - 1

    async def traffic(cycles, skip):
        # Other sources, straight through box 0, into every port but the stalled one. The
        # load is light, so the other port of box 0 reaches a worm boundary soon and the
        # switch-in time is set by the purge.
        for _ in range(cycles):
            for source in range(NUM_PORTS):
                if source != skip and bench.rng.random() < 0.01:
                    dest = bench.rng.choice([d for d in range(NUM_PORTS) if d != stalled])
                    bench.packet(source, dest, bench.rng.randint(1, 16),
                                 ack=bench.rng.random() < 0.3)
            await bench.run(1)

    async def traffic_until(condition, limit, what, skip):
        for _ in range(limit):
            if condition():
                return
            await traffic(1, skip)
        raise AssertionError(f"cycle watchdog: {what} after {limit} cycles")

    for port, enable in ((0, True), (1, False)):
        cut = set()
        await traffic(100, port)
        bench.pop_override = {stalled: 0.0}
        for _ in range(3):
            cut.add(bench.packet(port, stalled, 16))
        await run_until_worm_open(bench, port)
        await traffic_until(
            lambda: get_bits(dut.box_in_count[LOG_PORTS - 1][port]) & 0x7 == DEPTH[VC_DATA],
            200, f"stage m-1 input {port} not filled", port)
        events.take()

        # Mark, with the fault manager's stage-m enable in the same cycle or without it
        dut.fault_fabric_dead_i.value = 1 << (LOG_PORTS * NUM_PORTS + port)
        if enable:
            dut.fault_fabric_stagem_enable_i.value = boxes(0)
        mark = bench.cycle
        bench.pop_override = {}
        if enable:
            await traffic_until(lambda: get_bits(dut.fabric_all_stagem_active_o) & 1, 64,
                                "stage-m box 0 not switched in", port)
        await traffic_until(lambda: bench.tx[port].idle(), 120,
                            f"port {port} worms not ended", port)
        assert (resync_seen[mark + 1] >> port) & 1, (
            f"port {port} not in resync the cycle after the mark")
        await traffic(4, port)
        assert bench.tx[port].credits == list(DEPTH), (
            f"port {port} idle with credits {bench.tx[port].credits}")

        # More worms from the port: over the box's live link, or purged behind the bypass
        later = set()
        for dest in range(0, NUM_PORTS, 5):
            later.add(bench.packet(port, dest, 16, path=int(enable)))
            later.add(bench.packet(port, dest, 1, path=int(enable), ack=True))
        await traffic_until(lambda: bench.tx[port].idle(), 600,
                            f"port {port} later worms not sent", port)
        await traffic(4, port)
        assert bench.tx[port].credits == list(DEPTH), (
            f"port {port} idle with credits {bench.tx[port].credits}")
        await traffic(200, port)
        await bench.settle()
        missing = set(bench.check_delivery(allow_loss=True))
        lost = missing - cut - later
        assert not lost, f"{len(lost)} packets of other ports lost"
        if enable:
            assert not later & missing, f"port {port} lost worms over the live link"
        else:
            assert later <= missing, f"port {port} delivered worms over its dead link"
        assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
        assert not events.take(), "link event while a level-m link was dead"

        # The mark clears and the box leaves, then the port sends to every port
        dut.fault_fabric_dead_i.value = 0
        dut.fault_fabric_stagem_enable_i.value = 0
        await traffic(50, port)
        await bench.settle()
        bench.forget_delivered()
        aborted = sum(rx.aborted for rx in bench.rx)
        for dest in range(NUM_PORTS):
            bench.packet(port, dest, 16)
            bench.packet(port, dest, 1, ack=True)
        await traffic(300, port)
        await bench.settle()
        bench.check_delivery()
        assert sum(rx.aborted for rx in bench.rx) == aborted, "aborted worm on a live fabric"
        assert not events.take(), "link event on a live fabric"
        bench.forget_delivered()
    monitor.check()


# PORT LINK EVENTS
def event_bits(value, index):
    """(parity, misroute, watchdog, overflow) of one uk_link_event_t in a packed vector."""
    bits = (value >> (EVENT_BITS * index)) & 0xF
    return ((bits >> 3) & 1, (bits >> 2) & 1, (bits >> 1) & 1, bits & 1)


EVENT_NAMES = ("parity", "misroute", "watchdog", "overflow")


class EventMonitor:
    """Records every set bit of the port link events and the link events of level m,
    level 1 and level 0 as (cycle, kind, index, name)."""

    def __init__(self):
        self.events = []

    def __call__(self, bench):
        dut = bench.dut
        inject = get_bits(dut.fabric_fault_inject_event_o)
        eject = get_bits(dut.fabric_fault_eject_event_o)
        links = get_bits(dut.fabric_fault_event_o)
        if not (inject or eject or links):
            return
        for port in range(NUM_PORTS):
            for kind, value, index in (("inject", inject, port), ("eject", eject, port),
                                       ("level0", links, port),
                                       ("level1", links, NUM_PORTS + port),
                                       ("levelm", links, LOG_PORTS * NUM_PORTS + port)):
                for name, bit in zip(EVENT_NAMES, event_bits(value, index)):
                    if bit:
                        self.events.append((bench.cycle, kind, port, name))
        for level in range(2, LOG_PORTS):
            for label in range(NUM_PORTS):
                if any(event_bits(links, level * NUM_PORTS + label)):
                    self.events.append((bench.cycle, f"level{level}", label, "any"))

    def take(self):
        events, self.events = self.events, []
        return events


def bad_parity_head(dest, source, tag):
    """Single-flit data worm whose data parity bit is wrong."""
    return make_flit(VC_DATA, 1, 1, 0, header(dest, source, tag=tag)) ^ 1


@cocotb.test()
async def port_link_events(dut):
    """Receiver events of the injection links come from the stage-m box input while the
    box is in the path and from the stage m-1 input behind a bypassed box, two cycles
    after the flit, on fabric_fault_inject_event_o and never on the level-m link. The
    ejection link's watchdog comes from the stage-0 box, or from stage 1 behind a bypassed
    stage-0 box, every watchdog limit while the port holds its credits, on
    fabric_fault_eject_event_o. Each copy of the limit gets its own value, so the period
    also shows that each box reads the copy of its stage and group."""
    bench = Bench(dut, 14)
    await bench.start(stagem_enable=all_boxes_but(2), stage0_bypass=0)
    monitor = EventMonitor()
    bench.monitors.append(monitor)
    port = 4  # stage-m box 2 when enabled
    far = NUM_PORTS - 4

    for enabled in (False, True):
        if enabled:
            dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
            await bench.settle()
            assert get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES
        monitor.take()

        # Parity, a bad head is dropped with its credit returned
        pushed = sum(rx.pushed_flits for rx in bench.rx)
        flit = bad_parity_head(far, port, tag=100 + enabled)
        bench.tx[port].queue[VC_DATA].append([flit])
        await bench.settle(quiet=10)
        events = monitor.take()
        assert [(k, p, n) for _, k, p, n in events] == [("inject", port, "parity")], (
            f"box {'in' if enabled else 'out'}: parity events {events}")
        sent = bench.inject_cycle[(flit >> 1) & 0xFFFFFFFF]
        assert events[0][0] - sent == 2, f"parity event at {events[0][0]}, head at {sent}"

        # Misroute: a wrong source at the stage-m input, the exchange bit behind a bypass
        if enabled:
            flit = make_flit(VC_DATA, 1, 1, 0, header(far, port ^ 1, tag=102))
        else:
            flit = make_flit(VC_DATA, 1, 1, 0, header(far, port, path=1, tag=103))
        bench.tx[port].queue[VC_DATA].append([flit])
        await bench.settle(quiet=10)
        events = monitor.take()
        assert [(k, p, n) for _, k, p, n in events] == [("inject", port, "misroute")], (
            f"box {'in' if enabled else 'out'}: misroute events {events}")
        assert events[0][0] - bench.inject_cycle[(flit >> 1) & 0xFFFFFFFF] == 2
        assert sum(rx.pushed_flits for rx in bench.rx) == pushed, "dropped head reached a port"

        # Overflow: the receiver's data FIFO is full behind a stopped port. The bench's own
        # transmitter sends beyond its credits, which no link tap marks, so the whole credit
        # check is off until the port has drained.
        dut.u_fabric_chk.credit_check_enable.value = 0
        bench.pop_override = {far: 0.0}
        words = [bench.packet(port, far, 16) for _ in range(3)]
        await bench.run(120)
        assert bench.tx[port].credits[VC_DATA] == 0, "injection link receiver not full"
        monitor.take()
        bench.tx[port].raw.append(make_flit(VC_DATA, 0, 0, 0, 0x5A5A5A5A))
        await bench.run(6)
        events = monitor.take()
        assert [(k, p, n) for _, k, p, n in events] == [("inject", port, "overflow")], (
            f"box {'in' if enabled else 'out'}: overflow events {events}")
        bench.pop_override = {}
        await bench.settle()
        dut.u_fabric_chk.credit_check_enable.value = 1
        assert all(w in bench.rx[far].packets for w in words), (
            "worm behind the dropped flit not delivered")

    # Ejection link watchdog, stage-0 box 5 in the path and then bypassed
    base = 16
    dut.csr_fabric_watchdog_limit_i.value = limit_vector(base, step=1)
    target = 10
    for bypassed in (False, True):
        if bypassed:
            dut.fault_fabric_stage0_bypass_i.value = boxes(target // 2)
            await bench.settle()
            assert get_bits(dut.fabric_all_stage0_active_o) == all_boxes_but(target // 2)
        monitor.take()
        bench.pop_override = {target: 0.0}
        words = bench.packet(0, target, 16)
        await bench.run(150)
        events = monitor.take()
        bench.pop_override = {}
        await bench.settle()
        assert words in bench.rx[target].packets, "worm to the stopped port not delivered"
        sender = "level1" if bypassed else "level0"
        stage = 1 if bypassed else 0
        limit = base + limit_copy(stage, box_of(stage, target))
        eject = [c for c, k, p, n in events if (k, p, n) == ("eject", target, "watchdog")]
        own = [c for c, k, p, n in events if (k, p, n) == (sender, target, "watchdog")]
        others = [e for e in events if (e[1], e[2]) not in (("eject", target), (sender, target))]
        assert len(eject) >= 5, f"stage-0 {'bypassed' if bypassed else 'in'}: eject {events}"
        assert all(b - a == limit for a, b in zip(eject, eject[1:])), (
            f"watchdog events not every {limit} cycles: {eject}")
        assert eject == own, f"eject events {eject} against sender events {own}"
        assert not others, f"unexpected events {others}"
    bench.check_delivery()


# EXCHANGE HEADS AROUND A HEALTHY LEAVE
@cocotb.test()
async def exchange_head_around_healthy_leave(dut):
    """A port commits a head to the exchange path of stage-m box 1 in one of the cycles up
    to the one before the fabric sees the box's enable fall, and puts it on its link up
    to seven cycles later, waiting for the hold like any head. The box must stay in the
    path until that worm has passed, so every such packet is delivered and no misroute is
    reported anywhere. While the box waits it holds neither its ports nor switch done, and
    a fault declared then cuts it at once."""
    bench = Bench(dut, 15)
    await bench.start(stagem_enable=ALL_BOXES, stage0_bypass=0)
    monitor = EventMonitor()
    bench.monitors.append(monitor)
    dest = NUM_PORTS - 3
    cases = 0
    for vc in (VC_DATA, VC_ACK):
        for early in range(3):
            for delay in (0, 1, 2, 3, 5, 7):
                source = 2 + (cases & 1)
                monitor.take()
                bench.tx[source].head_delay[vc] = delay
                words = bench.packet(source, dest, 8, path=1, ack=(vc == VC_ACK))
                # Committed in this cycle, so the flag is seen from the next one
                await bench.run(1 + early)
                fall = bench.cycle
                dut.fault_fabric_stagem_enable_i.value = all_boxes_but(1)
                await bench.run(2)
                assert get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES, "box left at once"
                await bench.settle()
                assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(1), (
                    "box 1 not out")
                head_at = bench.inject_cycle[words[0]]
                assert words in bench.rx[dest].packets, (
                    f"vc {vc}, commit {early + 1} cycles before the fall, head on the link "
                    f"{head_at - fall} cycles after it: not delivered")
                misroutes = [e for e in monitor.take() if e[3] in ("misroute", "any")]
                assert not misroutes, f"events {misroutes}"
                dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
                await bench.settle()
                cases += 1
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    assert sum(rx.aborted for rx in bench.rx) == 0, "aborted worm"
    bench.check_delivery()

    # The box waits without holding its ports, and a declared fault cuts it
    bench.tx[2].head_delay[VC_DATA] = 40
    words = bench.packet(2, dest, 8, path=1)
    await bench.run(1)
    dut.fault_fabric_stagem_enable_i.value = all_boxes_but(1)
    await bench.run(20)
    assert get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES, "box left with a head due"
    assert get_bits(dut.fabric_tx_hold_o) & hold_bits((2, 3), (VC_DATA, VC_ACK)) == 0, (
        "ports held while a committed exchange head waits")
    assert get_bits(dut.fabric_fault_switch_done_o), "waiting healthy box held switch done"
    dut.fault_fabric_stagem_fault_i.value = boxes(1)
    await bench.run(3)
    assert get_bits(dut.fabric_all_stagem_active_o) == all_boxes_but(1), (
        "declared fault did not cut")


# HEALTHY LEAVES AND SWITCH DONE
def half_boxes(upper):
    half = NUM_BOXES // 2
    return ((1 << half) - 1) << (half if upper else 0)


@cocotb.test()
async def healthy_leave_keeps_switch_done(dut):
    """The upper half clears its last label, so its stage-m enables fall, while its
    consumer at one port has stopped. One box waits for a port's exchange flag and one for
    a worm on its injection link. Switch done stays high throughout, the lower half's
    stage-m boxes enter the path under traffic and switch done rises for them, all while
    the two boxes still wait. Once the consumer resumes, the boxes leave and every packet
    arrives whole and once."""
    bench = Bench(dut, 16)
    bench.pop_chance = 0.7
    upper = half_boxes(True)
    lower = half_boxes(False)
    await bench.start(stagem_enable=upper, stage0_bypass=0)
    events = EventMonitor()
    bench.monitors.append(events)
    lower_ports = tuple(range(NUM_PORTS // 2))
    flag_box = NUM_BOXES // 2 + NUM_BOXES // 8
    drain_box = flag_box + 1
    flag_port, drain_port = 2 * flag_box, 2 * drain_box
    dest = flag_port + 5
    fillers = [p for p in range(NUM_PORTS // 2, NUM_PORTS)
               if p // 2 not in (flag_box, drain_box) and p != dest][:6]

    # The consumer at dest stops and other senders fill the FIFOs in front of it
    bench.pop_override = {dest: 0.0}
    for source in fillers:
        for _ in range(2):
            bench.packet(source, dest, 16)
    await random_traffic(bench, 150, load=0.5, ports=lower_ports)
    flag_words = bench.packet(flag_port, dest, 16, path=1)
    drain_words = bench.packet(drain_port, dest, 16, path=0)
    await random_traffic(bench, 100, load=0.5, ports=lower_ports)
    assert bench.tx[flag_port].exchange_flag(), "exchange worm not committed"
    assert bench.tx[flag_port].worm[VC_DATA] is not None, "exchange worm not stalled"
    assert bench.tx[drain_port].worm[VC_DATA] is not None, "straight worm not stalled"

    # The upper half's enables fall. Both boxes stay in the path, switch done stays high.
    dut.fault_fabric_stagem_enable_i.value = 0
    for _ in range(60):
        await random_traffic(bench, 1, load=0.5, ports=lower_ports)
        assert get_bits(dut.fabric_fault_switch_done_o), "healthy leave held switch done"
    active = get_bits(dut.fabric_all_stagem_active_o)
    assert (active >> flag_box) & 1, "box left under a committed exchange worm"
    assert (active >> drain_box) & 1, "box left inside a worm"
    hold = get_bits(dut.fabric_tx_hold_o)
    assert hold & hold_bits((flag_port,), (VC_DATA, VC_ACK)) == 0, "flagged port held"
    assert hold & hold_bits((drain_port,), (VC_DATA,)), "draining port not held"

    # The lower half's boxes enter the path while the upper two still wait
    dut.fault_fabric_stagem_enable_i.value = lower
    # Switch done is registered, so it falls in the second cycle of the new enables.
    await random_traffic(bench, 2, load=0.5, ports=lower_ports)
    assert not get_bits(dut.fabric_fault_switch_done_o), "switch done before boxes entered"
    start = bench.cycle
    while not get_bits(dut.fabric_fault_switch_done_o):
        assert bench.cycle - start < 1500, "cycle watchdog: lower half not in"
        await random_traffic(bench, 1, load=0.5, ports=lower_ports)
    dut._log.info("lower half in the path %d cycles after its enables rose",
                  bench.cycle - start)
    active = get_bits(dut.fabric_all_stagem_active_o)
    assert active & lower == lower, "switch done with a lower box out"
    assert (active >> flag_box) & 1 and (active >> drain_box) & 1, "waiting boxes left early"
    assert bench.tx[flag_port].exchange_flag(), "exchange worm finished, case not held"
    await random_traffic(bench, 100, load=0.5, ports=lower_ports)

    # The consumer resumes and the upper boxes leave
    bench.pop_override = {}
    await random_traffic(bench, 200, load=0.5, ports=lower_ports)
    await bench.settle()
    assert get_bits(dut.fabric_all_stagem_active_o) == lower, "upper boxes not out"
    assert flag_words in bench.rx[dest].packets and drain_words in bench.rx[dest].packets
    bench.check_delivery()
    assert sum(rx.aborted for rx in bench.rx) == 0, "aborted worm"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    misroutes = [e for e in events.take() if e[3] in ("misroute", "any")]
    assert not misroutes, f"events {misroutes[:5]}"


class ExchangeSource:
    """Ports that commit an exchange-path worm whenever their stage-m box is enabled and
    its flag of the previous cycle is high, as a port of the block does, and stop when
    told. Also checks that switch done, which describes the previous cycle, never reads
    high for a cycle with the enable high and the box out."""

    def __init__(self, box, dests):
        self.box = box
        self.ports = (2 * box, 2 * box + 1)
        self.dests = dests
        self.on = True
        self.order = {}
        self.done_while_out = []
        self.enable_in_switch_cycle = 0
        self.left_and_returned = 0
        self.in_path_last = 1
        self.out_last = False
        self.commits_on_stale_flag = 0

    def __call__(self, bench):
        dut = bench.dut
        enable = (get_bits(dut.fault_fabric_stagem_enable_i) >> self.box) & 1
        flag = (get_bits(dut.fabric_all_stagem_active_o) >> self.box) & 1
        active = (bench.port_stagem_active >> self.box) & 1
        in_path = (get_bits(dut.stagem_in_path) >> self.box) & 1
        connect = (get_bits(dut.stagem_connect) >> self.box) & 1
        if get_bits(dut.fabric_fault_switch_done_o) and self.out_last:
            self.done_while_out.append(bench.cycle)
        self.out_last = bool(enable and not (flag and in_path))
        if enable and in_path and not connect:
            self.enable_in_switch_cycle += 1
        if in_path and not self.in_path_last:
            self.left_and_returned += 1
        self.in_path_last = in_path
        if not (self.on and enable and active):
            return
        if not flag:
            self.commits_on_stale_flag += 1
        for port in self.ports:
            tx = bench.tx[port]
            if tx.queue[VC_DATA] or tx.worm[VC_DATA] is not None:
                continue
            dest = self.dests[bench.rng.randrange(len(self.dests))]
            words = bench.packet(port, dest, 8, path=1)
            self.order.setdefault((port, dest, VC_DATA), []).append(words)


@cocotb.test()
async def reenable_during_healthy_leave(dut):
    """The enable of stage-m box 1 falls and rises again 1 to 12 cycles later, which hits
    every step of its leave, also the switch cycle. Its ports commit exchange worms
    whenever the box is enabled and reported active. The box stays or comes back in the
    path before switch done rises, and every exchange worm arrives whole, once and in
    order with no misroute."""
    bench = Bench(dut, 17)
    bench.pop_chance = 0.8
    await bench.start(stagem_enable=ALL_BOXES, stage0_bypass=0)
    events = EventMonitor()
    bench.monitors.append(events)
    source = ExchangeSource(1, top_ports(3))
    bench.monitors.append(source)
    await bench.run(80)
    returns = []
    for delay in range(1, 13):
        source.on = False
        await bench.settle(quiet=10)
        left_before = source.left_and_returned
        source.on = True
        dut.fault_fabric_stagem_enable_i.value = all_boxes_but(1)
        await bench.run(delay)
        dut.fault_fabric_stagem_enable_i.value = ALL_BOXES
        await bench.run_until(
            lambda: (get_bits(dut.fabric_fault_switch_done_o)
                     and get_bits(dut.fabric_all_stagem_active_o) == ALL_BOXES), 300,
            f"box 1 not back after a re-enable {delay} cycles after the fall")
        returns.append(source.left_and_returned - left_before)
        await bench.run(40)
    source.on = False
    await bench.settle()
    dut._log.info("re-enable delays 1 to 12: box left and returned %s, %d commits on a flag "
                  "that had fallen", returns, source.commits_on_stale_flag)
    assert not source.done_while_out, f"switch done with box 1 out at {source.done_while_out}"
    assert source.enable_in_switch_cycle > 0, "no re-enable hit the switch cycle"
    assert 0 in returns and 1 in returns, "sweep missed staying or returning"
    assert sum(len(w) for w in source.order.values()) > 24, "too few exchange worms"
    bench.check_delivery()
    check_order(bench, source.order)
    assert sum(rx.aborted for rx in bench.rx) == 0, "aborted worm"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    misroutes = [e for e in events.take() if e[3] in ("misroute", "any")]
    assert not misroutes, f"events {misroutes[:5]}"
