"""Smoke tests for uk_fabric: delivery, latency, link switching, drain,
multicast and previous-generation presence, link events.

Expected values come from the link rules and the routing rules of the specification: a
head takes two cycles per box, a packet reaches the ports its tag names, and a drained
region holds no flit that the testbench has sent and not yet taken out of a port FIFO.
"""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_PORTS = int(os.environ.get("UK_FABRIC_PORTS", "64"))
LOG_PORTS = NUM_PORTS.bit_length() - 1
NUM_BOXES = NUM_PORTS // 2
FLIT_BITS = 39
RSP_BITS = 6
DEPTH = (4, 2)
VC_DATA, VC_ACK = 0, 1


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


def header(dest, source, bcast=0, path=0, ack=0, seq=0):
    return ((ack << 31) | (dest << 24) | (source << 18) | (bcast << 12) | (path << 11)
            | ((seq & 0x1FF) << 0 if ack else (seq & 0x7F) << 2))


def members(dest, bcast):
    return [d for d in range(NUM_PORTS) if (d & ~bcast) == (dest & ~bcast)]


def get_bits(handle):
    return int(handle.value)


# PORT MODELS
class PortTx:
    """Injection link sender that obeys credits, hold and resync."""

    def __init__(self, port):
        self.port = port
        self.credits = list(DEPTH)
        self.queue = {VC_DATA: deque(), VC_ACK: deque()}
        self.worm = {VC_DATA: None, VC_ACK: None}
        self.resync_last = 0
        self.turn = 0
        self.flit = 0
        self.sent_flits = 0
        self.tail_request = False

    def step(self, rsp, hold, resync, rng, idle_chance):
        """Takes the response seen this cycle, returns the flit for the next cycle."""
        if resync:
            self.credits = [0, 0]
        elif self.resync_last:
            self.credits = list(DEPTH)
        else:
            for vc in (VC_DATA, VC_ACK):
                self.credits[vc] += (rsp >> (4 + vc)) & 1
                assert self.credits[vc] <= DEPTH[vc], f"port {self.port} credit overflow"
        self.resync_last = resync
        self.flit = 0
        if resync:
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
            if self.credits[vc] == 0:
                continue
            if self.worm[vc] is None:
                if (hold >> vc) & 1 or not self.queue[vc]:
                    continue
                self.worm[vc] = deque(self.queue[vc].popleft())
            flit = self.worm[vc].popleft()
            if not self.worm[vc]:
                self.worm[vc] = None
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
        flit = unpack_flit(flit_value)
        if flit["valid"]:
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
        return sum(len(q) for q in self.fifo.values())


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
        self.next_seq = 0
        self.inject_cycle = {}
        self.arrive_cycle = {}
        self.straight_only = set()

    async def start(self, stagem_enable=0, stage0_bypass=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        dut.tx_fabric_flit_i.value = 0
        dut.rx_fabric_rsp_i.value = sum(0b001100 << (RSP_BITS * p) for p in range(NUM_PORTS))
        dut.part_fabric_forced_i.value = 0
        dut.fault_fabric_stagem_enable_i.value = stagem_enable
        dut.fault_fabric_stage0_bypass_i.value = stage0_bypass
        dut.fault_fabric_dead_i.value = 0
        dut.fault_fabric_stagem_fault_i.value = 0
        dut.fault_fabric_gen_i.value = 0
        dut.csr_fabric_watchdog_limit_i.value = 0
        dut.part_fabric_region_base_i.value = 0
        dut.part_fabric_region_mask_i.value = 0x3F
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    def packet(self, source, dest, length, bcast=0, path=0, ack=False, gen=None):
        seq = self.next_seq
        self.next_seq += 1
        vc = VC_ACK if ack else VC_DATA
        head = header(dest, source, bcast=0 if ack else bcast, path=path, ack=int(ack),
                      seq=seq)
        if gen is not None:
            head = (head & ~0x7FF) | ((seq & 0x1FF) << 2) | gen
        if ack:
            flits = [make_flit(vc, 1, 1, 0, head)]
        else:
            body = [((source << 29) | (seq << 5) | index) & 0xFFFFFFFF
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
            for monitor in self.monitors:
                monitor(self)
            flits = 0
            for port in range(NUM_PORTS):
                rsp = (rsp_all >> (RSP_BITS * port)) & 0x3F
                hold = (hold_all >> (2 * port)) & 3
                resync = (resync_all >> port) & 1
                flit = self.tx[port].step(rsp, hold, resync, self.rng, self.idle_chance)
                flits |= flit << (FLIT_BITS * port)
                eject = (rx_all >> (FLIT_BITS * port)) & ((1 << FLIT_BITS) - 1)
                fields = unpack_flit(eject)
                if fields["valid"] and fields["head"]:
                    self.arrive_cycle.setdefault((port, fields["data"]), self.cycle)
                self.rx[port].step(eject, self.rng,
                                   self.pop_override.get(port, self.pop_chance))
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            dut.tx_fabric_flit_i.value = flits
            for port in range(NUM_PORTS):
                fields = unpack_flit((flits >> (FLIT_BITS * port)) & ((1 << FLIT_BITS) - 1))
                if fields["valid"] and fields["head"]:
                    self.inject_cycle.setdefault(fields["data"], self.cycle)
            dut.rx_fabric_rsp_i.value = sum(self.rx[p].rsp() << (RSP_BITS * p)
                                            for p in range(NUM_PORTS))

    def busy(self):
        return (any(t.queue[0] or t.queue[1] or t.worm[0] or t.worm[1] for t in self.tx)
                or any(r.in_flight() for r in self.rx))

    async def settle(self, limit=3000):
        for _ in range(limit):
            await self.run(1)
            if not self.busy() and get_bits(self.dut.fabric_fault_switch_done_o):
                await self.run(40)
                return
        raise AssertionError("fabric did not settle")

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


# Every destination from port 0, and from every port its neighbour, its complement and
# two spread destinations, so every box is crossed with every straight and exchange.
LATENCY_PAIRS = sorted({(0, dest) for dest in range(NUM_PORTS)}
                       | {(source, dest) for source in range(NUM_PORTS)
                          for dest in (source ^ 1, source ^ (NUM_PORTS - 1),
                                       (source + 1) % NUM_PORTS, (5 * source + 3) % NUM_PORTS)})


def boxes_on_path(stagem_in_path):
    return LOG_PORTS + (1 if stagem_in_path else 0)


@cocotb.test()
async def zero_load_latency(dut):
    """One packet at a time over a set of pairs that crosses every box both ways: a head
    takes two cycles per box."""
    bench = Bench(dut, 1)
    await bench.start(stagem_enable=0)
    for enabled in (0, 1):
        if enabled:
            dut.fault_fabric_stagem_enable_i.value = (1 << NUM_BOXES) - 1
            await bench.settle()
            assert get_bits(dut.fabric_all_stagem_active_o) == (1 << NUM_BOXES) - 1
        for source, dest in LATENCY_PAIRS:
            if True:
                path = (source + dest) & 1 if enabled else 0
                words = bench.packet(source, dest, 4, path=path)
                await bench.settle()
                latency = (bench.arrive_cycle[(dest, words[0])] - bench.inject_cycle[words[0]])
                assert latency == 2 * boxes_on_path(enabled), (
                    f"{source}->{dest} path {path}: head took {latency} cycles")
    bench.check_delivery()


async def random_traffic(bench, cycles, load=0.3, ack_share=0.3):
    for _ in range(cycles):
        for source in range(NUM_PORTS):
            if bench.rng.random() < load / 6:
                dest = bench.rng.randrange(NUM_PORTS)
                active = (get_bits(bench.dut.fabric_all_stagem_active_o) >> (source // 2)) & 1
                enable = (get_bits(bench.dut.fault_fabric_stagem_enable_i) >> (source // 2)) & 1
                bypass = (get_bits(bench.dut.fault_fabric_stage0_bypass_i) >> (dest // 2)) & 1
                bypass |= 1 - ((get_bits(bench.dut.fabric_all_stage0_active_o) >> (dest // 2)) & 1)
                path = bench.rng.randrange(2) if (active and enable) else 0
                if source in bench.straight_only:
                    path = 0
                if bypass:
                    # Stage m must take over bit 0 ahead of the bypassed stage-0 box.
                    path = (source ^ dest) & 1
                    if path and not (active and enable):
                        continue
                ack = bench.rng.random() < ack_share
                bench.packet(source, dest, bench.rng.randint(1, 16), path=path, ack=ack)
        await bench.run(1)


@cocotb.test()
async def drained_switching_under_traffic(dut):
    """Stage-m enable and stage-0 re-enable switch at worm boundaries and lose nothing."""
    bench = Bench(dut, 2)
    bench.pop_chance = 0.7
    await bench.start(stagem_enable=0, stage0_bypass=0b0100)
    await random_traffic(bench, 300)
    dut.fault_fabric_stagem_enable_i.value = 0b1011
    await random_traffic(bench, 300)
    dut.fault_fabric_stage0_bypass_i.value = 0
    await random_traffic(bench, 300)
    await bench.settle()
    assert get_bits(dut.fabric_all_stagem_active_o) == 0b1011
    assert get_bits(dut.fabric_all_stage0_active_o) == 0b1111
    bench.check_delivery()
    assert sum(rx.aborted for rx in bench.rx) == 0, "aborted worm without a dead component"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"


@cocotb.test()
async def dead_box_bypass_under_traffic(dut):
    """A bypassed stage-0 box and a disabled stage-m box are left as dead: cut worms end
    aborted, receivers never overflow, and traffic afterwards is delivered whole."""
    bench = Bench(dut, 3)
    bench.pop_chance = 0.5
    await bench.start(stagem_enable=0b1111, stage0_bypass=0)
    await random_traffic(bench, 400, load=0.6)
    dut.fault_fabric_stage0_bypass_i.value = 0b0010
    dut.fault_fabric_stagem_enable_i.value = 0b1101
    dut.fault_fabric_stagem_fault_i.value = 0b0010
    await random_traffic(bench, 400, load=0.6)
    await bench.settle()
    assert get_bits(dut.fabric_all_stage0_active_o) == 0b1101
    assert get_bits(dut.fabric_all_stagem_active_o) == 0b1101
    bench.check_delivery(allow_loss=True)
    bench.sent = {}
    for rx in bench.rx:
        rx.packets = []
    await random_traffic(bench, 300)
    await bench.settle()
    bench.check_delivery()


@cocotb.test()
async def dead_stage0_with_full_receiver(dut):
    """A stage-0 box is bypassed while the ports behind it hold full FIFOs that came
    through it. The new sender must not send until those FIFOs are empty."""
    bench = Bench(dut, 5)
    await bench.start(stagem_enable=0b1111, stage0_bypass=0)
    bench.pop_override = {2: 0.0, 3: 0.0}
    for _ in range(6):
        for source in range(8):
            bench.packet(source, 2 + (source & 1), 12, path=(source ^ (2 + (source & 1))) & 1)
            bench.packet(source, 2 + (source & 1), 1, path=(source ^ (2 + (source & 1))) & 1,
                         ack=True)
    await bench.run(120)
    dut.fault_fabric_stage0_bypass_i.value = 0b0010
    await bench.run(60)
    assert get_bits(dut.fabric_all_stage0_active_o) == 0b1101
    assert get_bits(dut.fabric_fault_switch_done_o) == 0, "switched before the FIFOs drained"
    bench.pop_override = {2: 0.2, 3: 0.2}
    await bench.settle(limit=20000)
    assert sum(bench.rx[p].aborted for p in (2, 3)) > 0, "cut worm not closed as aborted"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    bench.check_delivery(allow_loss=True)


@cocotb.test()
async def drain_and_multicast_presence(dut):
    """Drained never reads high while a flit of the region is in flight; multicast
    presence covers a multicast worm from injection to the last port FIFO."""
    bench = Bench(dut, 4)
    bench.pop_chance = 0.6
    await bench.start(stagem_enable=0)
    history = deque(maxlen=8)
    violations = []

    def monitor(bench):
        sent = sum(bench.tx[p].sent_flits for p in range(4, 8))
        popped = sum(bench.rx[p].popped_flits for p in range(4, 8))
        history.append(sent > popped)
        drained = get_bits(bench.dut.fabric_part_drained_o)
        if drained and len(history) >= 5 and (history[-4] or history[-5]):
            violations.append(bench.cycle)

    # Region {4..7} (base 4, mask 3) with traffic only inside it
    dut.part_fabric_region_base_i.value = 4
    dut.part_fabric_region_mask_i.value = 3
    bench.monitors.append(monitor)
    busy_cycles = 0
    for _ in range(600):
        if bench.rng.random() < 0.1:
            bench.packet(bench.rng.randrange(4, 8), bench.rng.randrange(4, 8),
                         bench.rng.randint(1, 16))
        await bench.run(1)
        busy_cycles += 1 - get_bits(dut.fabric_part_drained_o)
    await bench.settle()
    assert get_bits(dut.fabric_part_drained_o) == 1, "idle region not drained"
    assert busy_cycles > 100, "region never read busy under traffic"
    bench.check_delivery()

    # The idle half {0..3} reads drained throughout traffic in {4..7}.
    bench.monitors.clear()
    dut.part_fabric_region_base_i.value = 0
    await bench.run(6)
    for _ in range(200):
        if bench.rng.random() < 0.2:
            bench.packet(bench.rng.randrange(4, 8), bench.rng.randrange(4, 8), 8)
        await bench.run(1)
        assert get_bits(dut.fabric_part_drained_o) == 1, "idle region read busy"
    await bench.settle()

    # Multicast from 5 to the subcube {4..7}. While a member still waits for a flit that
    # port 5 has put on its injection link, and that has not reached the member's ejection
    # link, presence must read high in the next cycle.
    words = bench.packet(5, 4, 10, bcast=0b011)
    sent_base = bench.tx[5].sent_flits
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
                      + ((eject >> (FLIT_BITS * p + 38)) & 1) for p in range(4, 8))
        state["in_fabric"] = bench.tx[5].sent_flits - sent_base > arrived

    bench.monitors.append(presence_monitor)
    await bench.run(80)
    bench.monitors.clear()
    await bench.settle()
    delivered = bench.delivered()
    assert sorted(delivered.get(words, [])) == [4, 5, 6, 7], "multicast not delivered"
    assert state["seen"] > 0, "multicast presence never seen"
    assert not missed, f"multicast in the fabric but not present at cycles {missed[:5]}"
    assert get_bits(dut.fabric_part_mcast_present_o) == 0, "presence stuck after delivery"
    assert not violations, f"drained read high with flits in flight at cycles {violations[:5]}"


@cocotb.test()
async def forced_link_reaches_firewall(dut):
    """A head forced onto a public link signal reaches the next box: an exchange head
    forced into a forced stage-1 box is dropped and reported once."""
    bench = Bench(dut, 6)
    await bench.start(stagem_enable=0)
    dut.u_fabric_chk.credit_check_enable.value = 0
    # Stage-1 box 0 pairs labels 0 and 2, forced straight.
    dut.part_fabric_forced_i.value = 1 << NUM_BOXES
    await bench.run(4)
    # Head on stage-2 output link 0 (label 0 carries d2 = 0, s1 = 0, s0 = 0) from source 0
    # to destination 2, which needs the stage-1 exchange.
    flit = make_flit(VC_DATA, 1, 1, 0, header(2, 0))
    await FallingEdge(dut.clk_i)
    dut.g_tap[2].g_link[0].tap_flit.value = Force(flit)
    await FallingEdge(dut.clk_i)
    dut.g_tap[2].g_link[0].tap_flit.value = Release()
    pulses = 0
    for _ in range(10):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        firewall = get_bits(dut.fabric_csr_firewall_o)
        pulses += bin(firewall).count("1")
        if firewall:
            assert firewall == 1 << (2 * NUM_BOXES), f"firewall bits {firewall:#x}"
    assert pulses == 1, f"{pulses} firewall pulses"
    assert all(not rx.fifo[VC_DATA] for rx in bench.rx), "forced head passed the firewall"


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
            level_flit = unpack_flit(get_bits(dut.link_flit[LOG_PORTS][port]))
            port_rsp = field(rsp_all, port, RSP_BITS)
            inject = unpack_flit(field(inject_all, port, FLIT_BITS))
            self.quiet[port].append(((level_rsp >> 2) & 3) == 3 and not level_flit["valid"]
                                    and ((port_rsp >> 2) & 3) == 3 and not inject["valid"])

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
    await bench.start(stagem_enable=0b1110, stage0_bypass=0)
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
            queue_worms(bench, sent_order, sources, (4, 5, 6, 7), 3, lambda s, d: 0)
            await run_until_worm_open(bench, 0)
            await bench.run(offset)
            dut.fault_fabric_stagem_enable_i.value = 0b1111
            await bench.settle()
            assert get_bits(dut.fabric_all_stagem_active_o) == 0b1111, "stage-m box 0 not in"
            dut.fault_fabric_stagem_enable_i.value = 0b1110
            await bench.settle()
            assert get_bits(dut.fabric_all_stagem_active_o) == 0b1110, "stage-m box 0 not out"

    # Stage-0 box 2 (ports 4 and 5) returns, stage m takes over bit 0 while it is out
    bench.idle_chance = 0.4
    bench.pop_chance = 0.6
    dut.fault_fabric_stagem_enable_i.value = 0b1111
    await bench.settle()
    for offset in phases:
        dut.fault_fabric_stage0_bypass_i.value = 0b0100
        await bench.settle()
        assert get_bits(dut.fabric_all_stage0_active_o) == 0b1011, "stage-0 box 2 in"
        queue_worms(bench, sent_order, (0, 3, 6), (4, 5), 3, lambda s, d: (s ^ d) & 1)
        await run_until_worm_open(bench, 0)
        await bench.run(offset)
        dut.fault_fabric_stage0_bypass_i.value = 0
        await bench.settle()
        assert get_bits(dut.fabric_all_stage0_active_o) == 0b1111, "stage-0 box 2 not back"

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
    await bench.start(stagem_enable=0b1111, stage0_bypass=0)
    monitor = ResyncReleaseMonitor(dut)
    bench.monitors.append(monitor)
    sent_order = {}
    for offset in range(0, 20, 3):
        queue_worms(bench, sent_order, (2, 3), (0, 1, 6, 7), 2, lambda s, d: 0)
        await run_until_worm_open(bench, 2)
        await bench.run(offset)
        dut.fault_fabric_stagem_enable_i.value = 0b1101
        dut.fault_fabric_stagem_fault_i.value = 0b0010
        await bench.settle()
        assert get_bits(dut.fabric_all_stagem_active_o) == 0b1101, "stage-m box 1 not out"
        dut.fault_fabric_stagem_enable_i.value = 0b1111
        dut.fault_fabric_stagem_fault_i.value = 0
        await bench.settle()
        assert get_bits(dut.fabric_all_stagem_active_o) == 0b1111, "stage-m box 1 not in"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    bench.check_delivery(allow_loss=True)
    check_order(bench, sent_order)
    monitor.check()

    bench.sent = {}
    for rx in bench.rx:
        rx.packets = []
    sent_order = {}
    queue_worms(bench, sent_order, (2, 3), (0, 1, 6, 7), 2, lambda s, d: 0)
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
        inject = unpack_flit(get_bits(bench.dut.tx_fabric_flit_i) & ((1 << FLIT_BITS) - 1))
        level = unpack_flit(get_bits(bench.dut.link_flit[LOG_PORTS][0]))
        if resync and not state["resync_last"] and inject["valid"]:
            state["hits"] += 1
            if level["valid"]:
                state["leaks"].append(bench.cycle)
        state["resync_last"] = resync

    bench.monitors.append(monitor)
    for delay in range(12):
        dut.fault_fabric_stagem_enable_i.value = 0b0001
        await bench.run(delay)
        bench.tx[0].tail_request = True
        await bench.settle()
        assert get_bits(dut.fabric_all_stagem_active_o) == 0b0001, "stage-m box 0 not in"
        dut.fault_fabric_stagem_enable_i.value = 0
        await bench.settle()
    assert state["hits"] > 0, "no tail met the first resync cycle, the cut was not exercised"
    assert not state["leaks"], f"flit crossed the cut at cycles {state['leaks']}"

    words = bench.packet(0, 5, 16)
    dut.fault_fabric_stagem_enable_i.value = 0b0001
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


@cocotb.test()
async def healthy_stagem_leave_under_traffic(dut):
    """Stage-m boxes whose enable falls with no fault declared leave the path at a worm
    boundary: random traffic and 16-beat worms through them arrive whole, once and in
    order, no worm is aborted and every resync ends after two quiet cycles. A fault that
    is declared while such a box still drains behind stalled receivers cuts it at once."""
    bench = Bench(dut, 10)
    bench.pop_chance = 0.7
    await bench.start(stagem_enable=0b1111, stage0_bypass=0)
    monitor = ResyncReleaseMonitor(dut)
    bench.monitors.append(monitor)
    sent_order = {}

    # Random traffic over both paths, then boxes 1 and 2 leave
    await random_traffic(bench, 300, load=0.5)
    bench.straight_only = {2, 3, 4, 5}
    while exchange_queued(bench, bench.straight_only):
        await random_traffic(bench, 1, load=0.5)
    dut.fault_fabric_stagem_enable_i.value = 0b1001
    await random_traffic(bench, 400, load=0.5)
    await bench.settle()
    assert get_bits(dut.fabric_all_stagem_active_o) == 0b1001, "boxes 1 and 2 not out"
    dut.fault_fabric_stagem_enable_i.value = 0b1111
    await random_traffic(bench, 200, load=0.5)
    await bench.settle()
    assert get_bits(dut.fabric_all_stagem_active_o) == 0b1111, "boxes 1 and 2 not back"

    # Box 1 leaves at every phase of a 16-beat worm, with gaps and back-pressure
    bench.idle_chance = 0.3
    bench.pop_chance = 0.6
    for offset in range(0, 20, 2):
        queue_worms(bench, sent_order, (2, 3), (0, 1, 6, 7), 2, lambda s, d: 0)
        await run_until_worm_open(bench, 2)
        await bench.run(offset)
        dut.fault_fabric_stagem_enable_i.value = 0b1101
        await bench.settle()
        assert get_bits(dut.fabric_all_stagem_active_o) == 0b1101, "box 1 not out"
        dut.fault_fabric_stagem_enable_i.value = 0b1111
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
    dut.fault_fabric_stagem_enable_i.value = 0b1101
    await bench.run(40)
    assert get_bits(dut.fabric_all_stagem_active_o) == 0b1111, "box left before draining"
    assert get_bits(dut.fabric_tx_hold_o) & 0xF0 == 0x50, "ports 2 and 3 not held on data"
    dut.fault_fabric_stagem_fault_i.value = 0b0010
    await bench.run(3)
    assert get_bits(dut.fabric_all_stagem_active_o) == 0b1101, "declared fault did not cut"
    bench.pop_override = {}
    await bench.settle()
    assert sum(bench.rx[p].aborted for p in (0, 1)) > 0, "cut worm not closed as aborted"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"
    bench.check_delivery(allow_loss=True)


# PREVIOUS-GENERATION PRESENCE
@cocotb.test()
async def previous_generation_presence(dut):
    """Ports 0-3 and 4-7 run as two partitions with their own generations, the other
    ports stay idle at generation 0. A head that
    carries the generation before its partition's own must be reported from the cycle
    after it is put on the injection link until it has left the ejection link, also
    when a bump makes the heads in flight stale, and no bit may read high more than
    four cycles after the last such head has left or later than three cycles after a
    generation change."""
    bench = Bench(dut, 11)
    bench.pop_chance = 0.5
    await bench.start(stagem_enable=0b1111, stage0_bypass=0)
    gens = [2, 1]
    dut.fault_fabric_gen_i.value = sum(gens[p // 4] << (2 * p) for p in range(8))
    heads = {}
    gen_changed = {"cycle": 0}
    misses = []
    spurious = []
    seen = {"high": 0, "checked_low": 0}

    def monitor(bench):
        stale = get_bits(bench.dut.fabric_fault_stale_o)
        gen_all = get_bits(bench.dut.fault_fabric_gen_i)
        t = bench.cycle
        for part in (0, 1):
            current = (gen_all >> (8 * part)) & 3
            previous = (current - 1) & 3
            bits = (stale >> (4 * part)) & 0xF
            must = False
            may = False
            for data, (source, dest, gen) in heads.items():
                if source // 4 != part or gen != previous or data not in bench.inject_cycle:
                    continue
                injected = bench.inject_cycle[data]
                arrived = bench.arrive_cycle.get((dest, data))
                if injected <= t - 1 and arrived is None:
                    must = True
                if injected <= t and (arrived is None or arrived >= t - 4):
                    may = True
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
            for source in range(8):
                if bench.rng.random() < 0.06:
                    part = source // 4
                    dest = 4 * part + bench.rng.randrange(4)
                    gen = gens[part]
                    if part == 0 and bench.rng.random() < stale_share:
                        gen = (gen - 1) & 3
                    ack = bench.rng.random() < 0.3
                    words = bench.packet(source, dest, bench.rng.randint(1, 16),
                                         path=bench.rng.randrange(2), ack=ack, gen=gen)
                    heads[words[0]] = (source, dest, gen)
            await bench.run(1)

    await traffic(400, 0.3)
    # Bump partition 0 with current heads in flight, they become the stale ones
    gens[0] = 3
    dut.fault_fabric_gen_i.value = sum(gens[p // 4] << (2 * p) for p in range(8))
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
    dut.u_fabric_chk.credit_check_enable.value = 0
    bench.pop_override = {0: 0.0}
    words = bench.packet(0, 0, 16)
    await bench.run(80)
    # Port 0 stalls, so the worm fills every data FIFO on its path. Stage-2 output link 0
    # feeds input 0 of stage-1 box 0.
    await FallingEdge(dut.clk_i)
    dut.g_tap[2].g_link[0].tap_flit.value = Force(make_flit(VC_DATA, 0, 0, 0, 0x5A5A5A5A))
    await FallingEdge(dut.clk_i)
    dut.g_tap[2].g_link[0].tap_flit.value = Release()
    events = []
    statuses = []
    for _ in range(6):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        event_all = get_bits(dut.fabric_fault_event_o)
        for level in range(LOG_PORTS + 1):
            for label in range(NUM_PORTS):
                if (event_all >> (4 * (level * NUM_PORTS + label))) & 1:
                    events.append((level, label))
        status = get_bits(dut.fabric_csr_overflow_o)
        if status:
            statuses.append(status)
    assert events == [(2, 0)], f"overflow events {events}"
    assert statuses == [1 << (2 * NUM_BOXES)], f"overflow status {statuses}"
    await RisingEdge(dut.clk_i)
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
    await bench.start(stagem_enable=0b1111, stage0_bypass=0)
    dead_label = 0b000
    crossing = set()

    def level2_label(source, dest, path):
        return (dest & ~0b011 & (NUM_PORTS - 1)) | (source & 0b010) | ((source ^ path) & 1)

    async def traffic(cycles, avoid):
        for _ in range(cycles):
            for source in range(NUM_PORTS):
                if bench.rng.random() < 0.05:
                    dest = bench.rng.randrange(NUM_PORTS)
                    path = bench.rng.randrange(2)
                    if avoid and level2_label(source, dest, path) == dead_label:
                        continue
                    ack = bench.rng.random() < 0.3
                    words = bench.packet(source, dest, bench.rng.randint(1, 16), path=path,
                                         ack=ack)
                    if level2_label(source, dest, path) == dead_label:
                        crossing.add(words)
            await bench.run(1)

    await traffic(300, avoid=False)
    # A worm from 0 to a stalled port 1 fills the receiving FIFO and is open on the link
    # when the mark rises, so the flush and the purge both cost the sender credits.
    bench.pop_override = {1: 0.0}
    crossing.add(bench.packet(0, 1, 16))
    await run_until_worm_open(bench, 0)
    await bench.run(30)
    dut.fault_fabric_dead_i.value = 1 << (2 * NUM_PORTS + dead_label)
    await bench.run(20)
    bench.pop_override = {}
    await traffic(300, avoid=True)
    await bench.settle()
    missing = bench.check_delivery(allow_loss=True)
    assert set(missing) <= crossing, "a packet that avoids the dead link was lost"
    assert sum(rx.misrouted for rx in bench.rx) == 0, "misrouted packet"

    # The mark clears, traffic over the link again
    bench.sent = {}
    for rx in bench.rx:
        rx.packets = []
    dut.fault_fabric_dead_i.value = 0
    crossing.clear()
    await traffic(400, avoid=False)
    await bench.settle()
    assert crossing, "no traffic crossed the returned link"
    bench.check_delivery()
    assert sum(rx.aborted for rx in bench.rx) == 0, "aborted worm on a live fabric"
