"""Smoke tests of one uk_box (NumPorts 64, stage 2, box 5) with the bound checker."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from box_link import (DEPTH, FLIT_BITS, RSP_BITS, VC_ACK, VC_DATA, Flit, Receiver, Sender,
                      ack_worm, data_worm, header, split_worms)

STAGE = 2
BOX_INDEX = 5
PKT_DATA = 0
PKT_ACK = 1


def input_label(side):
    low = BOX_INDEX & ((1 << STAGE) - 1)
    high = BOX_INDEX >> STAGE
    return (high << (STAGE + 1)) | (side << STAGE) | low


def legal_header(rng, side, out_bit, pkt_type=PKT_DATA, bcast=0):
    """A header whose tag can reach this input, asking for output out_bit at this stage."""
    label = input_label(side)
    dest = (label & 0b111000) | (out_bit << STAGE) | rng.randrange(4)
    if pkt_type == PKT_DATA:
        dest ^= (bcast & 0b111000) & rng.randrange(64)
    source = (rng.randrange(8) << 3) | (label & 0b110) | rng.randrange(2)
    path = (source & 1) ^ (label & 1)
    return header(pkt_type, dest, source, bcast, path, rng.randrange(128))


def expected_outputs(flits):
    """Routing rule of the stage, written from the link rules, not from the RTL."""
    hdr = flits[0].data
    pkt_type = hdr >> 31
    bcast = (hdr >> 12) & 0x3F if (pkt_type == PKT_DATA and flits[0].vc == VC_DATA) else 0
    if (bcast >> STAGE) & 1:
        return (0, 1)
    return ((hdr >> (24 + STAGE)) & 1,)


class Bench:
    def __init__(self, dut, seed, ready=(1.0, 1.0), idle=(0.0, 0.0)):
        self.dut = dut
        self.senders = [Sender(seed * 10 + side, idle[side]) for side in range(2)]
        self.receivers = [Receiver(seed * 10 + 5 + side, ready[side]) for side in range(2)]
        self.cycle = 0
        self.events = {name: [0, 0] for name in ("parity", "misroute", "overflow", "firewall",
                                                 "watchdog")}
        self.in_rsp_trace = [[], []]
        self.check_conservation = True
        self.in_stop = [False, False]

    async def reset(self, forced=0, limit=0):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.stage_i.value = int(os.environ.get("BOX_STAGE", STAGE))
        dut.box_index_i.value = int(os.environ.get("BOX_INDEX", BOX_INDEX))
        dut.in_flit_i.value = 0
        dut.out_rsp_i.value = (0b001100 << RSP_BITS) | 0b001100
        dut.forced_i.value = forced
        dut.in_dead_i.value = 0
        dut.out_dead_i.value = 0
        dut.out_hold_i.value = 0
        dut.out_resync_i.value = 0
        dut.watchdog_limit_i.value = limit
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def unpack_pairs(self, signal, width):
        value = int(signal.value)
        return [(value >> (side * width)) & ((1 << width) - 1) for side in range(2)]

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        out_bits = self.unpack_pairs(dut.out_flit_o, FLIT_BITS)
        in_rsp = self.unpack_pairs(dut.in_rsp_o, RSP_BITS)
        fifo_count = int(dut.fifo_count.value)
        credit_count = int(dut.credit_count.value)
        for name, signal in (("parity", dut.in_parity_error_o), ("misroute", dut.in_misroute_o),
                             ("overflow", dut.in_overflow_o),
                             ("firewall", dut.in_firewall_drop_o),
                             ("watchdog", dut.out_watchdog_o)):
            value = int(signal.value)
            for side in range(2):
                self.events[name][side] += (value >> side) & 1

        in_bits = 0
        for side in range(2):
            self.in_rsp_trace[side].append(in_rsp[side])
            sender = self.senders[side]
            flit_bits = 0 if self.in_stop[side] else sender.step(self.cycle, in_rsp[side] >> 4)
            in_bits |= flit_bits << (side * FLIT_BITS)
            if self.check_conservation:
                for vc in range(2):
                    count = (fifo_count >> ((side * 2 + vc) * 3)) & 7
                    driven = int(sender.driven is not None and sender.driven[0] == vc)
                    total = sender.credits[vc] + driven + count
                    assert total == DEPTH[vc], (
                        f"cycle {self.cycle}: input {side} VC {vc} credits {total} != {DEPTH[vc]}")
        dut.in_flit_i.value = in_bits

        rsp_bits = 0
        for side in range(2):
            receiver = self.receivers[side]
            flit = Flit.unpack(out_bits[side])
            if flit is not None:
                assert flit.good(), f"cycle {self.cycle}: bad parity on output {side}"
            if self.check_conservation:
                for vc in range(2):
                    count = (credit_count >> ((side * 2 + vc) * 3)) & 7
                    on_link = int(flit is not None and flit.vc == vc)
                    total = (count + on_link + receiver.occupancy(vc)
                             + ((receiver.credit_next >> vc) & 1))
                    assert total == DEPTH[vc], (
                        f"cycle {self.cycle}: output {side} VC {vc} credits {total} != {DEPTH[vc]}")
            rsp_bits |= receiver.step(self.cycle, out_bits[side]) << (side * RSP_BITS)
        dut.out_rsp_i.value = rsp_bits
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=5000, settle=12):
        quiet = 0
        for _ in range(limit):
            await self.step()
            busy = (not all(s.idle() or self.in_stop[i] for i, s in enumerate(self.senders))
                    or any(r.fifo[0] or r.fifo[1] for r in self.receivers)
                    or int(self.dut.fifo_count.value) != 0)
            quiet = 0 if busy else quiet + 1
            if quiet >= settle:
                return
        raise AssertionError("traffic did not drain")


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    bench = Bench(dut, seed, **kwargs)
    await bench.reset()
    return bench


def check_delivery(bench, sent):
    """Every worm arrives whole and unchanged on each output it routes to, in order per input."""
    check_delivery_to(bench, [(side, out, flits) for side, flits in sent
                              for out in expected_outputs(flits)])


def check_delivery_to(bench, expected_list):
    """Matches each output VC's worms against (input, output, worm) expectations."""
    expected = {(out, vc, side): [] for out in range(2) for vc in range(2) for side in range(2)}
    for side, out, flits in expected_list:
        expected[(out, flits[0].vc, side)].append(flits)
    for out in range(2):
        for vc in range(2):
            for status, worm in split_worms(bench.receivers[out].stream[vc]):
                assert status == "closed", f"output {out} VC {vc}: {status} worm {worm}"
                flits = [flit for _, flit in worm]
                matched = False
                for side in range(2):
                    queue = expected[(out, vc, side)]
                    if queue and queue[0] == flits:
                        queue.pop(0)
                        matched = True
                        break
                assert matched, f"output {out} VC {vc}: unexpected worm {flits[:2]}"
    for key, queue in expected.items():
        assert not queue, f"{key}: {len(queue)} worms never arrived"
    for side in range(2):
        for vc in range(2):
            assert bench.senders[side].credits[vc] == DEPTH[vc], "input credits not home"
    assert int(bench.dut.out_credits_home_o.value) == 0b1111, "output credits not home"
    assert all(r.overflow == 0 for r in bench.receivers)


@cocotb.test()
async def test_latency_and_line_rate(dut):
    """A lone flit crosses in two cycles and one input streams at one flit per cycle."""
    bench = await start(dut, 1)
    rng = random.Random(1)
    await bench.run(4)
    ack = ack_worm(legal_header(rng, 0, 1, PKT_ACK))
    bench.senders[0].push_worm(ack)
    await bench.run(6)
    sent_cycle = bench.senders[0].log[0][0]
    got_cycle, got = bench.receivers[1].stream[VC_ACK][0]
    assert got == ack[0] and got_cycle == sent_cycle + 2, f"latency {got_cycle - sent_cycle}"

    sent = [(0, ack)]
    worms = [data_worm(legal_header(rng, 0, 0), [rng.getrandbits(32) for _ in range(16)])
             for _ in range(6)]
    for worm in worms:
        bench.senders[0].push_worm(worm)
        sent.append((0, worm))
    await bench.drain()
    stream = bench.receivers[0].stream[VC_DATA]
    cycles = [cycle for cycle, _ in stream]
    assert cycles[-1] - cycles[0] + 1 == len(stream), "output did not run at line rate"
    check_delivery(bench, sent)


@cocotb.test()
async def test_unicast_backpressure(dut):
    """Random unicast data worms and acknowledgments from both inputs, slow receivers."""
    bench = await start(dut, 2, ready=(0.6, 0.8), idle=(0.2, 0.1))
    rng = random.Random(2)
    sent = []
    for _ in range(60):
        side = rng.randrange(2)
        if rng.random() < 0.35:
            worm = ack_worm(legal_header(rng, side, rng.randrange(2), PKT_ACK,
                                         bcast=rng.randrange(64)))
        else:
            worm = data_worm(legal_header(rng, side, rng.randrange(2)),
                             [rng.getrandbits(32) for _ in range(rng.randint(1, 16))])
        bench.senders[side].push_worm(worm)
        sent.append((side, worm))
    await bench.drain()
    check_delivery(bench, sent)
    assert bench.events == {name: [0, 0] for name in bench.events}


@cocotb.test()
async def test_broadcast(dut):
    """Broadcast worms leave on both outputs in the same cycles, mixed with unicast traffic."""
    bench = await start(dut, 3, ready=(0.7, 0.9))
    rng = random.Random(3)
    sent = []
    broadcasts = []
    for index in range(30):
        side = rng.randrange(2)
        bcast = (1 << STAGE) if index % 3 == 0 else 0
        worm = data_worm(legal_header(rng, side, rng.randrange(2), bcast=bcast),
                         [rng.getrandbits(32) for _ in range(rng.randint(1, 8))])
        if rng.random() < 0.3:
            ack = ack_worm(legal_header(rng, side, rng.randrange(2), PKT_ACK))
            bench.senders[side].push_worm(ack)
            sent.append((side, ack))
        bench.senders[side].push_worm(worm)
        sent.append((side, worm))
        if bcast:
            broadcasts.append(worm)
    await bench.drain()
    check_delivery(bench, sent)
    for worm in broadcasts:
        copies = []
        for out in range(2):
            stream = bench.receivers[out].stream[VC_DATA]
            start_index = next(i for i, (_, flit) in enumerate(stream) if flit == worm[0])
            copies.append([cycle for cycle, _ in stream[start_index:start_index + len(worm)]])
        assert copies[0] == copies[1], f"broadcast copies not in lockstep: {copies}"


async def forced_run(dut, seed, with_neighbour):
    bench = Bench(dut, seed, ready=(0.6, 0.6), idle=(0.15, 0.1))
    await bench.reset(forced=1)
    rng = random.Random(seed)
    own = []
    for _ in range(25):
        if rng.random() < 0.3:
            worm = ack_worm(legal_header(rng, 0, 0, PKT_ACK))
        else:
            worm = data_worm(legal_header(rng, 0, 0),
                             [rng.getrandbits(32) for _ in range(rng.randint(1, 16))])
        bench.senders[0].push_worm(worm)
        own.append((0, worm))
    other = random.Random(seed + 99)
    neighbour = []
    dropped = 0
    if with_neighbour:
        for _ in range(40):
            kind = other.randrange(4)
            if kind == 0:
                worm = data_worm(legal_header(other, 1, 1),
                                 [other.getrandbits(32) for _ in range(other.randint(1, 16))])
                neighbour.append((1, worm))
            elif kind == 1:
                worm = data_worm(legal_header(other, 1, 0),
                                 [other.getrandbits(32) for _ in range(other.randint(1, 16))])
                dropped += 1
            elif kind == 2:
                worm = data_worm(legal_header(other, 1, 1, bcast=1 << STAGE),
                                 [other.getrandbits(32) for _ in range(other.randint(1, 16))])
                dropped += 1
            else:
                worm = ack_worm(legal_header(other, 1, other.randrange(2), PKT_ACK))
                if expected_outputs(worm) == (1,):
                    neighbour.append((1, worm))
                else:
                    dropped += 1
            bench.senders[1].push_worm(worm)
    await bench.drain()
    return bench, own, neighbour, dropped


@cocotb.test()
async def test_forced_box(dut):
    """A forced box drops crossing worms, and the other half's traffic moves no cycle."""
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    alone, own, _, _ = await forced_run(dut, 4, with_neighbour=False)
    check_delivery(alone, own)
    busy, own_busy, neighbour, dropped = await forced_run(dut, 4, with_neighbour=True)
    check_delivery(busy, own_busy + neighbour)
    assert busy.events["firewall"] == [0, dropped], busy.events
    for vc in range(2):
        assert alone.receivers[0].stream[vc] == busy.receivers[0].stream[vc], (
            f"output 0 VC {vc} timing changed by the other half's traffic")
    trace_length = min(len(alone.in_rsp_trace[0]), len(busy.in_rsp_trace[0]))
    assert alone.in_rsp_trace[0][:trace_length] == busy.in_rsp_trace[0][:trace_length]


@cocotb.test()
async def test_link_errors(dut):
    """Body and head parity, framing parity, misroute, orphan body and a lost tail."""
    bench = await start(dut, 5)
    rng = random.Random(5)
    sender = bench.senders[0]

    good = data_worm(legal_header(rng, 0, 0), [rng.getrandbits(32) for _ in range(4)])
    flipped = list(good)
    body = flipped[2]
    flipped[2] = Flit(body.vc, body.head, body.tail, body.poison, body.data, body.fparity,
                      body.dparity ^ 1)
    sender.push_worm(flipped)
    expected = list(good)
    expected[2] = Flit.make(body.vc, 0, 0, 1, body.data)

    bad_head = data_worm(legal_header(rng, 0, 0), [1, 2, 3])
    head = bad_head[0]
    bad_head[0] = Flit(head.vc, 1, 0, 0, head.data, head.fparity, head.dparity ^ 1)
    sender.push_worm(bad_head)

    misrouted_header = legal_header(rng, 0, 0) ^ (1 << 19)  # source bit 1
    sender.push_worm(data_worm(misrouted_header, [4, 5]))

    sender.push_worm([Flit.make(VC_DATA, 0, 0, 0, 7), Flit.make(VC_DATA, 0, 1, 0, 8)])

    cut = data_worm(legal_header(rng, 0, 0), [9, 10, 11])[:3]
    sender.push_worm(cut)
    after = data_worm(legal_header(rng, 0, 0), [12, 13])
    sender.push_worm(after)
    await bench.drain()

    stream = [flit for _, flit in bench.receivers[0].stream[VC_DATA]]
    assert stream[:len(expected)] == expected, "poisoned worm differs"
    rest = stream[len(expected):]
    assert rest[:3] == cut, "worm before the lost tail differs"
    closing = rest[3]
    assert closing.tail and closing.poison and not closing.head, f"no aborted tail: {closing}"
    assert rest[4:] == after, "worm after the aborted tail differs"
    assert bench.events["parity"] == [2, 0] and bench.events["misroute"] == [1, 0]
    assert sender.credits == list(DEPTH)

    # A framing error is dropped without a credit, so the sender ends one short.
    bench.check_conservation = False
    ack = ack_worm(legal_header(rng, 0, 1, PKT_ACK))[0]
    sender.push_raw(VC_ACK, Flit(ack.vc, ack.head, ack.tail, ack.poison, ack.data,
                                 ack.fparity ^ 1, ack.dparity))
    await bench.drain()
    assert bench.events["parity"] == [3, 0]
    assert not bench.receivers[1].stream[VC_ACK]
    assert sender.credits == [DEPTH[0], DEPTH[1] - 1]


@cocotb.test()
async def test_watchdog(dut):
    """A credit lost downstream fires the watchdog once, reloads and sends an aborted tail."""
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    bench = Bench(dut, 6)
    await bench.reset(limit=16)
    bench.check_conservation = False
    rng = random.Random(6)
    bench.receivers[0].swallow_credit = 1 << VC_DATA
    worm = data_worm(legal_header(rng, 0, 0), [1, 2, 3])
    bench.senders[0].push_worm(worm)
    await bench.run(60)
    stream = [flit for _, flit in bench.receivers[0].stream[VC_DATA]]
    assert stream[:len(worm)] == worm
    assert len(stream) == len(worm) + 1, stream
    closing = stream[-1]
    assert closing.tail and closing.poison and not closing.head
    assert bench.events["watchdog"] == [1, 0], bench.events
    assert int(dut.out_credits_home_o.value) == 0b1111


@cocotb.test()
async def test_purge_and_dead_input(dut):
    """A dead output drops its flits with credit, a dead input closes its worm as aborted."""
    bench = await start(dut, 7, ready=(0.5, 1.0))
    rng = random.Random(7)
    long_worm = data_worm(legal_header(rng, 0, 0), [rng.getrandbits(32) for _ in range(16)])
    bench.senders[0].push_worm(long_worm)
    await bench.run(8)
    bench.dut.out_dead_i.value = 0b01
    later = data_worm(legal_header(rng, 0, 0), [1, 2])
    other = data_worm(legal_header(rng, 0, 1), [3, 4])
    bench.senders[0].push_worm(later)
    bench.senders[0].push_worm(other)
    bench.check_conservation = False
    await bench.drain()
    stream = [flit for _, flit in bench.receivers[0].stream[VC_DATA]]
    prefix = len(stream) - 1
    assert 0 < prefix < len(long_worm) and stream[:prefix] == long_worm[:prefix]
    assert stream[-1].tail and stream[-1].poison and not stream[-1].head
    assert [flit for _, flit in bench.receivers[1].stream[VC_DATA]] == other
    assert bench.senders[0].credits == list(DEPTH)
    bench.dut.out_dead_i.value = 0

    worm = data_worm(legal_header(rng, 1, 1), [rng.getrandbits(32) for _ in range(10)])
    bench.receivers[1].ready_chance = 0.3
    bench.senders[1].push_worm(worm)
    await bench.run(10)
    bench.dut.in_dead_i.value = 0b10
    bench.in_stop[1] = True
    await bench.drain()
    stream = [flit for _, flit in bench.receivers[1].stream[VC_DATA]][len(other):]
    assert stream[-1].tail and stream[-1].poison and not stream[-1].head
    assert stream[:-1] == worm[:len(stream) - 1]
    rsp = bench.in_rsp_trace[1][-1]
    assert rsp == 0b001100, f"dead input response {rsp:06b}"


@cocotb.test()
async def test_broadcast_reservation(dut):
    """A waiting broadcast head keeps the free data VC from a later unicast head."""
    bench = await start(dut, 8)
    rng = random.Random(8)
    # The broadcast comes from input 1, so the round-robin pointer alone would favour
    # the unicast head on input 0.
    bench.dut.out_hold_i.value = 1 << (1 * 2 + VC_DATA)
    broadcast = data_worm(legal_header(rng, 1, 1, bcast=1 << STAGE), [1, 2, 3])
    bench.senders[1].push_worm(broadcast)
    await bench.run(3)
    unicast = data_worm(legal_header(rng, 0, 0), [4, 5])
    bench.senders[0].push_worm(unicast)
    await bench.run(30)
    assert not bench.receivers[0].stream[VC_DATA], "unicast head took a reserved data VC"
    assert bench.in_rsp_trace[0][-1] & 1, "waiting unicast head not reported blocked"
    bench.dut.out_hold_i.value = 0
    await bench.drain()
    stream = [flit for _, flit in bench.receivers[0].stream[VC_DATA]]
    assert stream == broadcast + unicast
    assert [flit for _, flit in bench.receivers[1].stream[VC_DATA]] == broadcast


@cocotb.test()
async def test_broadcast_against_acks(dut):
    """Broadcast flits stay in lockstep while one output also carries a stream of acks."""
    bench = await start(dut, 9)
    rng = random.Random(9)
    sent = []
    broadcasts = []
    for _ in range(40):
        ack = ack_worm(legal_header(rng, 1, 1, PKT_ACK))
        bench.senders[1].push_worm(ack)
        sent.append((1, ack))
    for _ in range(6):
        worm = data_worm(legal_header(rng, 0, rng.randrange(2), bcast=1 << STAGE),
                         [rng.getrandbits(32) for _ in range(rng.randint(1, 6))])
        bench.senders[0].push_worm(worm)
        sent.append((0, worm))
        broadcasts.append(worm)
    await bench.drain()
    check_delivery(bench, sent)
    for worm in broadcasts:
        copies = []
        for out in range(2):
            stream = bench.receivers[out].stream[VC_DATA]
            start_index = next(i for i, (_, flit) in enumerate(stream) if flit == worm[0])
            copies.append([cycle for cycle, _ in stream[start_index:start_index + len(worm)]])
        assert copies[0] == copies[1], f"broadcast copies not in lockstep: {copies}"


@cocotb.test()
async def test_vc_fairness(dut):
    """Acks sharing an output with a line-rate data stream still get every other turn."""
    bench = await start(dut, 10)
    rng = random.Random(10)
    sent = []
    for _ in range(6):
        worm = data_worm(legal_header(rng, 0, 0), [rng.getrandbits(32) for _ in range(16)])
        bench.senders[0].push_worm(worm)
        sent.append((0, worm))
    for _ in range(20):
        ack = ack_worm(legal_header(rng, 1, 0, PKT_ACK))
        bench.senders[1].push_worm(ack)
        sent.append((1, ack))
    await bench.drain()
    check_delivery(bench, sent)
    sent_cycles = {flit: cycle for cycle, flit in bench.senders[1].log}
    delays = [cycle - sent_cycles[flit] for cycle, flit in bench.receivers[0].stream[VC_ACK]]
    assert max(delays) <= 6, f"acks waited behind data: delays {delays}"


@cocotb.test()
async def test_overflow(dut):
    """A flit sent on a spurious credit finds the FIFO full and is dropped without a credit."""
    bench = await start(dut, 12)
    bench.check_conservation = False
    rng = random.Random(12)
    bench.dut.out_hold_i.value = 1 << (0 * 2 + VC_DATA)
    worm = data_worm(legal_header(rng, 0, 0), [1, 2, 3, 4])
    bench.senders[0].credits[VC_DATA] += 1
    bench.senders[0].push_worm(worm)
    await bench.run(20)
    assert bench.events["overflow"] == [1, 0], bench.events
    bench.dut.out_hold_i.value = 0
    await bench.drain()
    stream = [flit for _, flit in bench.receivers[0].stream[VC_DATA]]
    assert stream == worm[:4] + worm[5:], stream
    assert bench.senders[0].credits == list(DEPTH)
