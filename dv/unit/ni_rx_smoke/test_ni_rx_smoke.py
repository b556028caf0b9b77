"""Smoke tests of one uk_ni_rx against the receiver model in rx_model.py."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from rx_model import (
    ACK_VC,
    DATA_VC,
    MCAST_COPY_MARK,
    Flit,
    RxModel,
    ack_word,
    header,
    packet_crc,
)

NUM_PORTS = int(os.environ.get("NI_RX_PORTS", "64"))
OWN = int(os.environ.get("NI_RX_INDEX", "37"))
OWN_GEN = 2
DEPTH = {DATA_VC: 4, ACK_VC: 2}
WATCHDOG_CYCLES = 20000
LATENCY_LIMIT = 4  # three cycles to the hold register, one through the egress register


# STIMULUS
class Stimulus:
    """Builds worms on both VCs and feeds every flit to the model as it is made."""

    def __init__(self, rng, model, errors):
        self.rng = rng
        self.model = model
        self.errors = errors
        self.data = []
        self.acks = []

    def emit(self, flit, queue):
        queue.append(flit)
        self.model.arrive(flit)

    def pick_seq(self, source, space):
        rng = self.rng
        if space == 0:
            expected = self.model.expected[source]
            roll = rng.random()
            if not self.errors or roll < 0.65:
                return expected, 0
            if roll < 0.80:
                return expected - rng.randint(1, 4), 0
            if roll < 0.90:
                return expected + rng.randint(1, 11), 0
            return rng.randrange(16), 1
        last = self.model.mcast_seq[source]
        roll = rng.random()
        if self.errors and roll < 0.25 and self.model.mcast_valid[source]:
            return last, 0
        seq = rng.randrange(128)
        while self.model.mcast_valid[source] and seq == last:
            seq = rng.randrange(128)
        return seq, 0

    def packet(self, length=None, kind="good", space=None, source=None, marked=None, seq=None):
        rng = self.rng
        source = rng.randrange(NUM_PORTS) if source is None else source
        space = (1 if rng.random() < 0.3 else 0) if space is None else space
        # A member given up in an earlier multicast gets its copy in the unicast space, with
        # resync and the copy mark.
        if marked is None:
            marked = space == 0 and rng.random() < 0.1
        bcast, dest = 0, OWN
        if space == 1 and rng.random() < 0.7:
            bcast = rng.randrange(1, NUM_PORTS)
            dest = OWN ^ (rng.randrange(NUM_PORTS) & bcast)
        if kind == "misroute":
            dest = OWN ^ (1 << rng.randrange(3))
            bcast &= ~(dest ^ OWN)
        gen = OWN_GEN ^ rng.randrange(1, 4) if kind == "foreign_gen" else OWN_GEN
        if seq is None:
            seq, resync = self.pick_seq(source, space)
        else:
            resync = 0
        if marked and space == 0:
            seq, resync = (seq & 0xF) | MCAST_COPY_MARK, 1
        word = header(0, space, dest, source, bcast, seq, gen, resync=resync,
                      retransmit=rng.randrange(2), path=rng.randrange(2))
        if length is None:
            length = rng.randint(1, 16)
        if kind == "empty":
            length = 0
        if kind == "overlength":
            length = rng.randint(17, 18)
        payload = [rng.getrandbits(32) for _ in range(length)]
        crc = packet_crc([word] + payload)
        if kind == "crc":
            crc ^= 1 << rng.randrange(32)
        flits = [Flit(DATA_VC, 1, 0, 0, word)]
        flits += [Flit(DATA_VC, 0, 0, 0, value) for value in payload]
        flits.append(Flit(DATA_VC, 0, 1, 0, crc))
        body = range(1, len(flits) - 1) if length else [len(flits) - 1]
        if kind == "poison":
            index = rng.choice(list(body))
            flits[index] = Flit(DATA_VC, 0, flits[index].tail, 1, flits[index].data)
        elif kind == "body_parity":
            flits[rng.choice(list(body))].data_parity ^= 1
        elif kind == "head_parity":
            flits[0].data_parity ^= 1
        elif kind == "frame_parity":
            flits[rng.randrange(len(flits))].frame_parity ^= 1
        elif kind == "abort":
            flits[-1] = Flit(DATA_VC, 0, 1, 1, 0)
        elif kind == "cut":
            flits.pop()
        for flit in flits:
            self.emit(flit, self.data)

    def stray(self):
        tail = self.rng.randrange(2)
        self.emit(Flit(DATA_VC, 0, tail, tail, self.rng.getrandbits(32)), self.data)

    def ack(self, kind="good"):
        rng = self.rng
        dest = OWN if kind != "misroute" else OWN ^ (1 << rng.randrange(3))
        word = ack_word(dest, rng.randrange(NUM_PORTS), rng.randrange(2), rng.randrange(2),
                        rng.randrange(128), rng.randrange(4), path=rng.randrange(2))
        flit = Flit(ACK_VC, 1, 1, 0, word)
        if kind == "crc":
            flit = Flit(ACK_VC, 1, 1, 0, word ^ (1 << rng.randrange(12, 18)))
        elif kind == "two_bits":
            # Two flips in the sequence field keep the data parity good.
            low = rng.randrange(2, 8)
            flit = Flit(ACK_VC, 1, 1, 0, word ^ (0b11 << low))
        elif kind == "data_parity":
            flit.data_parity ^= 1
        elif kind == "frame_parity":
            flit.frame_parity ^= 1
        elif kind == "no_tail":
            flit = Flit(ACK_VC, 1, 0, 0, word)
        elif kind == "data_type":
            flit = Flit(ACK_VC, 1, 1, 0, word & 0x7FFFFFFF)
        self.emit(flit, self.acks)


# TESTBENCH
class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.credits = dict(DEPTH)
        self.egress = []
        self.beats = []
        self.ack_reqs = []
        self.ack_rcvs = []
        self.parity_events = 0
        self.misroute_events = 0
        self.overflow_events = 0
        self.cycle = 0
        self.blocked_seen = False
        self.tready_rate = 1.0
        self.ack_ready_rate = 1.0
        self.gap_rate = 0.0
        self.first_valid_cycle = None
        self.last_beat_cycle = None
        self.release_reset = False
        self.fifo_mcast = []
        self.worm_mcast = False

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        else:
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.port_index_i.value = OWN
        dut.fabric_rx_flit_i.value = 0
        dut.tile_rx_tready_i.value = 0
        dut.tx_rx_ack_req_ready_i.value = 0
        dut.fault_rx_gen_i.value = OWN_GEN
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    def reset_counts(self):
        self.credits = dict(DEPTH)
        self.fifo_mcast = []
        self.worm_mcast = False
        self.egress, self.beats, self.ack_reqs, self.ack_rcvs = [], [], [], []
        self.parity_events = 0
        self.misroute_events = 0
        self.overflow_events = 0

    def choose(self, queues):
        if self.rng.random() < self.gap_rate:
            return None
        ready = [vc for vc in (DATA_VC, ACK_VC) if queues[vc] and self.credits[vc] > 0]
        if not ready:
            return None
        vc = self.rng.choice(ready)
        flit = queues[vc].pop(0)
        # A flit with a bad frame parity returns no credit. The sender's watchdog restores
        # it in the full design, so the testbench does not spend one here.
        if flit.frame_ok:
            self.credits[vc] -= 1
        return flit

    async def step(self, flit, gen=None):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        if gen is not None:
            dut.fault_rx_gen_i.value = gen
        # The first flit after a reset goes out in the cycle that releases it.
        if self.release_reset:
            dut.rst_ni.value = 1
            self.release_reset = False
        dut.fabric_rx_flit_i.value = flit.pack() if flit else 0
        dut.tile_rx_tready_i.value = int(self.rng.random() < self.tready_rate)
        dut.tx_rx_ack_req_ready_i.value = int(self.rng.random() < self.ack_ready_rate)
        await ReadOnly()
        self.sample()
        self.track_mcast(flit)

    def track_mcast(self, flit):
        """Multicast flits in the data FIFO, or a multicast worm still arriving, must show."""
        if any(self.fifo_mcast) or self.worm_mcast:
            assert int(self.dut.rx_part_mcast_present_o.value), "multicast presence missed"
        if flit is None or flit.vc != DATA_VC or not flit.frame_ok:
            return
        if flit.head:
            tag = bool((flit.data >> 30) & 1)
            self.worm_mcast = tag and not flit.tail
        else:
            tag = self.worm_mcast
            if flit.tail:
                self.worm_mcast = False
        self.fifo_mcast.append(tag)

    def sample(self):
        dut = self.dut
        rsp = int(dut.rx_fabric_rsp_o.value)
        if (rsp >> 4) & 1:
            self.fifo_mcast.pop(0)
        self.credits[DATA_VC] += (rsp >> 4) & 1
        self.credits[ACK_VC] += (rsp >> 5) & 1
        self.blocked_seen |= bool(rsp & 1)
        assert not (rsp >> 1) & 1, "acknowledgment VC reported blocked"
        for vc in (DATA_VC, ACK_VC):
            assert self.credits[vc] <= DEPTH[vc], f"credit counter of VC {vc} above depth"
        event = int(dut.rx_fault_event_o.value)
        # uk_link_event_t, MSB first: parity, misroute, watchdog, overflow
        self.parity_events += (event >> 3) & 1
        self.misroute_events += (event >> 2) & 1
        assert (event >> 1) & 1 == 0, "receiver raised a watchdog event"
        self.overflow_events += event & 1
        if int(dut.rx_tile_tvalid_o.value):
            if self.first_valid_cycle is None:
                self.first_valid_cycle = self.cycle
            if int(dut.tile_rx_tready_i.value):
                self.last_beat_cycle = self.cycle
                self.beat()
        if int(dut.rx_tx_ack_req_valid_o.value) and int(dut.tx_rx_ack_req_ready_i.value):
            req = int(dut.rx_tx_ack_req_o.value)
            self.ack_reqs.append(
                ((req >> 11) & 0x3F, (req >> 10) & 1, (req >> 9) & 1, (req >> 2) & 0x7F, req & 3))
        if int(dut.rx_tx_ack_rcv_valid_o.value):
            rcv = int(dut.rx_tx_ack_rcv_o.value)
            self.ack_rcvs.append(
                ((rcv >> 11) & 0x3F, (rcv >> 10) & 1, (rcv >> 9) & 1, (rcv >> 2) & 0x7F, rcv & 3))

    def beat(self):
        dut = self.dut
        tuser = int(dut.rx_tile_tuser_o.value)
        last = int(dut.rx_tile_tlast_o.value)
        tid = int(dut.rx_tile_tid_o.value)
        self.beats.append((tid, tuser >> 1, int(dut.rx_tile_tdata_o.value)))
        if not last:
            assert (tuser & 1) == 0, "error flag on a beat that is not last"
            return
        assert all(b[0] == tid and b[1] == tuser >> 1 for b in self.beats), "packet interleaved"
        self.egress.append((tid, tuser >> 1, tuple(b[2] for b in self.beats), bool(tuser & 1)))
        self.beats = []

    async def run(self, stimulus):
        queues = {DATA_VC: list(stimulus.data), ACK_VC: list(stimulus.acks)}
        limit = self.cycle + WATCHDOG_CYCLES
        while queues[DATA_VC] or queues[ACK_VC]:
            assert self.cycle < limit, "cycle watchdog: stimulus not consumed"
            await self.step(self.choose(queues))
        self.tready_rate = max(self.tready_rate, 0.5)
        self.ack_ready_rate = max(self.ack_ready_rate, 0.5)
        idle_run = 0
        while idle_run < 8:
            assert self.cycle < limit, "cycle watchdog: receiver did not drain"
            await self.step(None)
            idle_run = idle_run + 1 if int(self.dut.rx_part_idle_o.value) else 0

    def compare(self, model):
        assert self.beats == [], "egress stopped inside a packet"
        assert len(self.egress) == len(model.egress), (
            f"{len(self.egress)} egress packets, model {len(model.egress)}")
        for index, (got, want) in enumerate(zip(self.egress, model.egress)):
            assert got == want, f"egress packet {index}: got {got}, model {want}"
        assert self.ack_reqs == model.ack_reqs, (
            f"acknowledgment requests differ:\n{self.ack_reqs}\n{model.ack_reqs}")
        assert self.ack_rcvs == model.ack_rcvs, "received acknowledgments differ"
        assert self.parity_events == model.parity_events, (
            f"{self.parity_events} parity events, model {model.parity_events}")
        assert self.misroute_events == model.misroute_events, (
            f"{self.misroute_events} misroute events, model {model.misroute_events}")
        assert int(self.dut.rx_part_mcast_present_o.value) == 0
        assert self.credits == DEPTH, f"credits not home: {self.credits}"
        assert self.overflow_events == model.overflow_events, (
            f"{self.overflow_events} overflow events, model {model.overflow_events}")


def new_model():
    return RxModel(own=OWN, gen=OWN_GEN, num_ports=NUM_PORTS)


ERROR_KINDS = ["crc", "poison", "body_parity", "head_parity", "frame_parity", "abort", "cut",
               "misroute", "foreign_gen", "empty", "overlength"]
ACK_KINDS = ["good", "good", "good", "crc", "data_parity", "frame_parity", "misroute", "no_tail",
             "data_type"]


def random_traffic(stimulus, packets, error_rate):
    rng = stimulus.rng
    for _ in range(packets):
        roll = rng.random()
        if roll < error_rate:
            stimulus.packet(kind=rng.choice(ERROR_KINDS))
        elif roll < error_rate + 0.02:
            stimulus.stray()
        else:
            stimulus.packet()
        for _ in range(rng.randrange(3)):
            stimulus.ack(rng.choice(ACK_KINDS) if error_rate else "good")


# TESTS
@cocotb.test()
async def zero_load_latency(dut):
    """A lone packet shows its first egress beat within four cycles of the head."""
    rng = random.Random(1)
    bench = Bench(dut, rng)
    await bench.start()
    model = new_model()
    stimulus = Stimulus(rng, model, errors=False)
    stimulus.packet(length=4, space=0, source=2)
    head_cycle = bench.cycle + 1
    await bench.run(stimulus)
    latency = bench.first_valid_cycle - head_cycle
    dut._log.info("head on the link to egress tvalid: %d cycles", latency)
    assert latency <= LATENCY_LIMIT, f"latency {latency} above {LATENCY_LIMIT}"
    bench.compare(model)
    assert model.ack_reqs == [(2, 0, 0, 0, OWN_GEN)]


@cocotb.test()
async def clean_stream_rate(dut):
    """Back-to-back 16-word packets leave at the link rate of 16 beats in 18 cycles."""
    rng = random.Random(2)
    bench = Bench(dut, rng)
    await bench.start()
    model = new_model()
    stimulus = Stimulus(rng, model, errors=False)
    packets = 40
    for _ in range(packets):
        stimulus.packet(length=16, space=0, source=3)
    await bench.run(stimulus)
    bench.compare(model)
    assert model.expected[3] == packets % 16
    span = bench.last_beat_cycle - bench.first_valid_cycle + 1
    dut._log.info("%d packets of 16 words left egress in %d cycles", packets, span)
    # The link carries 18 flits per packet, so the last beat is due 18 * packets - 2 cycles
    # after the first one.
    assert span <= packets * 18 - 2, f"egress slower than the link: {span} cycles"


@cocotb.test()
async def errors_with_backpressure(dut):
    """Random corruption on both VCs with random tready and acknowledgment ready."""
    for seed in (11, 12, 13):
        rng = random.Random(seed)
        bench = Bench(dut, rng)
        await bench.start(clock=seed == 11)
        bench.tready_rate = 0.7
        bench.ack_ready_rate = 0.6
        bench.gap_rate = 0.1
        model = new_model()
        stimulus = Stimulus(rng, model, errors=True)
        random_traffic(stimulus, 300, error_rate=0.3)
        await bench.run(stimulus)
        bench.compare(model)
        dut._log.info("seed %d: %d packets out, %d answers, %d parity, %d misroute", seed,
                      len(model.egress), len(model.ack_reqs), model.parity_events,
                      model.misroute_events)


@cocotb.test()
async def answer_queue_stall(dut):
    """A full answer queue stalls the data VC and raises blocked, and nothing is lost."""
    rng = random.Random(21)
    bench = Bench(dut, rng)
    await bench.start()
    bench.ack_ready_rate = 0.0
    model = new_model()
    stimulus = Stimulus(rng, model, errors=False)
    for _ in range(10):
        stimulus.packet(length=2)
    queues = {DATA_VC: list(stimulus.data), ACK_VC: []}
    for _ in range(200):
        await bench.step(bench.choose(queues))
    assert bench.blocked_seen, "data VC never reported blocked"
    assert int(dut.rx_tx_ack_req_valid_o.value) == 1
    assert len(bench.egress) == 4, f"{len(bench.egress)} packets passed a full queue of four"
    bench.ack_ready_rate = 1.0
    stimulus.data = queues[DATA_VC]
    await bench.run(stimulus)
    bench.compare(model)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-packet clears the order state, and traffic right after it is clean."""
    rng = random.Random(31)
    bench = Bench(dut, rng)
    await bench.start()
    bench.tready_rate = 0.8
    stimulus = Stimulus(rng, new_model(), errors=True)
    random_traffic(stimulus, 40, error_rate=0.2)
    queues = {DATA_VC: list(stimulus.data), ACK_VC: list(stimulus.acks)}
    for _ in range(150):
        await bench.step(bench.choose(queues))
    await RisingEdge(dut.clk_i)
    dut.fabric_rx_flit_i.value = 0
    dut.rst_ni.value = 0
    dut.port_index_i.value = OWN
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.rx_tile_tvalid_o.value) == 0
    assert int(dut.rx_tx_ack_req_valid_o.value) == 0
    assert int(dut.rx_part_idle_o.value) == 1
    assert int(dut.rx_fault_stale_o.value) == 0
    assert int(dut.rx_fault_event_o.value) == 0
    assert int(dut.rx_part_mcast_present_o.value) == 0
    bench.cycle += 1
    bench.release_reset = True
    bench.reset_counts()
    model = new_model()
    stimulus = Stimulus(rng, model, errors=True)
    random_traffic(stimulus, 60, error_rate=0.2)
    await bench.run(stimulus)
    bench.compare(model)


@cocotb.test()
async def multicast_answers(dut):
    """Multicast copies: accepted, duplicate and failed copies are each answered once."""
    rng = random.Random(41)
    bench = Bench(dut, rng)
    await bench.start()
    model = new_model()
    stimulus = Stimulus(rng, model, errors=True)
    for kind in ["good", "good", "crc", "abort", "cut", "good", "empty", "poison"]:
        stimulus.packet(kind=kind, space=1, source=6)
    stimulus.packet(space=0, source=6)
    stimulus.packet(space=1, source=6)
    await bench.run(stimulus)
    bench.compare(model)
    kinds = {(space, nack) for _, space, nack, _, _ in model.ack_reqs}
    assert (1, 1) in kinds and (1, 0) in kinds, f"answers seen: {kinds}"


@cocotb.test()
async def multicast_copy_in_unicast_space(dut):
    """A marked unicast copy leaves with the multicast bit and follows the unicast rules."""
    rng = random.Random(45)
    bench = Bench(dut, rng)
    await bench.start()
    model = new_model()
    stimulus = Stimulus(rng, model, errors=False)
    source = 6
    stimulus.packet(space=1, source=source, seq=90)
    stimulus.packet(space=0, source=source, seq=3, marked=True)
    stimulus.packet(space=1, source=source, seq=90)
    stimulus.packet(space=0, source=source, seq=3, marked=True)
    stimulus.packet(space=0, source=source, seq=4, marked=False)
    stimulus.packet(space=0, source=source, seq=5, marked=True, kind="crc")
    await bench.run(stimulus)
    bench.compare(model)

    # The copy restarts the unicast number and clears the stored multicast number, so the
    # same multicast number is taken again. The repeated copy is a duplicate.
    assert [(flag, error) for _, flag, _, error in bench.egress] == [
        (1, False), (1, False), (1, False), (0, False), (1, True)
    ], bench.egress
    assert bench.ack_reqs == [
        (source, 1, 0, 90, OWN_GEN),
        (source, 0, 0, 3, OWN_GEN),
        (source, 1, 0, 90, OWN_GEN),
        (source, 0, 0, 3, OWN_GEN),
        (source, 0, 0, 4, OWN_GEN),
    ], bench.ack_reqs


@cocotb.test()
async def coincident_misroutes(dut):
    """A misrouted data head and a misrouted acknowledgment checked in one cycle count twice."""
    rng = random.Random(51)
    bench = Bench(dut, rng)
    await bench.start()
    model = new_model()
    stimulus = Stimulus(rng, model, errors=True)
    stimulus.packet(length=1, space=0, source=1)
    stimulus.packet(length=1, space=0, source=1, kind="misroute")
    stimulus.ack("misroute")
    assert model.misroute_events == 2
    bench.tready_rate = 0.0
    for flit in stimulus.data:
        bench.credits[DATA_VC] -= 1
        await bench.step(flit)
    for _ in range(4):
        await bench.step(None)
    assert int(dut.rx_tile_tvalid_o.value) and int(dut.rx_tile_tlast_o.value)
    # The last beat of the first packet leaves with the acknowledgment on the link, so the
    # misrouted head and the acknowledgment are both checked in the next cycle.
    bench.tready_rate = 1.0
    bench.credits[ACK_VC] -= 1
    await bench.step(stimulus.acks[0])
    stimulus.data, stimulus.acks = [], []
    await bench.run(stimulus)
    bench.compare(model)


@cocotb.test()
async def acknowledgment_two_bit_error(dut):
    """Two bit flips in an acknowledgment's number keep parity good; the CRC-6 drops it."""
    rng = random.Random(61)
    bench = Bench(dut, rng)
    await bench.start()
    model = new_model()
    stimulus = Stimulus(rng, model, errors=True)
    for kind in ["good", "two_bits", "good", "two_bits", "two_bits", "good"]:
        stimulus.ack(kind)
    await bench.run(stimulus)
    bench.compare(model)
    assert len(model.ack_rcvs) == 3, f"model kept {len(model.ack_rcvs)} acknowledgments"


@cocotb.test()
async def overflow_at_full_fifo(dut):
    """Flits sent past the credits into a full data FIFO each give one overflow pulse."""
    rng = random.Random(71)
    bench = Bench(dut, rng)
    await bench.start()
    bench.tready_rate = 0.0
    model = new_model()
    scratch = Stimulus(rng, new_model(), errors=False)
    scratch.packet(length=12, space=0, source=9)
    flits = list(scratch.data)

    # Send within the credits until the stalled receiver has returned none for a while.
    quiet = 0
    sent = 0
    while quiet < 12:
        flit = None
        if bench.credits[DATA_VC] > 0:
            flit = flits[sent]
            bench.credits[DATA_VC] -= 1
            model.arrive(flit)
            sent += 1
            quiet = 0
        else:
            quiet += 1
        await bench.step(flit)
    assert bench.overflow_events == 0

    # Every flit from here on finds the FIFO full and is dropped.
    dropped = 3
    pulses = []
    for index in range(dropped):
        await bench.step(flits[sent + index])
        pulses.append(bench.overflow_events)
    await bench.step(None)
    pulses.append(bench.overflow_events)
    await bench.step(None)
    # The pulse follows the flit by one cycle, one pulse per dropped flit.
    assert pulses == [0, 1, 2, 3], f"overflow pulses {pulses}"
    assert bench.overflow_events == dropped
    model.overflow_events = dropped

    # The rest of the packet arrives after the drops, so it closes with a CRC error.
    stimulus = Stimulus(rng, model, errors=False)
    for flit in flits[sent + dropped:]:
        stimulus.emit(flit, stimulus.data)
    bench.tready_rate = 1.0
    await bench.run(stimulus)
    bench.compare(model)
    assert model.egress and model.egress[-1][3], "the cut packet must end with the error flag"


@cocotb.test()
async def previous_generation_presence(dut):
    """The stale output follows heads of generation gen - 1 waiting in either FIFO."""
    rng = random.Random(81)
    bench = Bench(dut, rng)
    await bench.start()
    bench.tready_rate = 0.0
    model = new_model()
    stimulus = Stimulus(rng, model, errors=False)
    previous = (OWN_GEN - 1) % 4

    def stale():
        return int(dut.rx_fault_stale_o.value)

    # One short packet of the current generation stalls at the egress with its tail in
    # the FIFO, so the head behind it cannot be checked.
    stimulus.packet(length=2, space=0, source=4)
    for flit in stimulus.data:
        bench.credits[DATA_VC] -= 1
        await bench.step(flit)
        assert not stale()
    for _ in range(4):
        await bench.step(None)
        assert not stale()

    old_word = header(0, 0, OWN, 11, 0, 0, previous)
    old_head = Flit(DATA_VC, 1, 0, 0, old_word)
    model.arrive(old_head)
    bench.credits[DATA_VC] -= 1
    # A flit is written into the FIFO at the edge that ends its cycle on the link.
    await bench.step(old_head)
    assert not stale()
    await bench.step(None)
    assert stale(), "a waiting head of the previous generation is not reported"
    for _ in range(10):
        await bench.step(None)
        assert stale()

    # The rule follows the generation input: with gen + 1 the waiting head is two behind.
    await bench.step(None, gen=(OWN_GEN + 1) % 4)
    assert not stale()
    await bench.step(None, gen=previous)
    assert not stale()
    await bench.step(None, gen=OWN_GEN)
    assert stale()

    # An acknowledgment of the previous generation is reported while it waits, one cycle.
    await bench.step(None, gen=(OWN_GEN + 1) % 4)
    assert not stale()
    ack_old = Flit(ACK_VC, 1, 1, 0, ack_word(OWN, 3, 0, 0, 5, OWN_GEN))
    model.arrive(ack_old)
    bench.credits[ACK_VC] -= 1
    await bench.step(ack_old)
    assert not stale()
    await bench.step(None)
    assert stale(), "an acknowledgment of the previous generation is not reported"
    await bench.step(None)
    assert not stale()
    await bench.step(None, gen=OWN_GEN)
    assert stale()

    # Release the egress. The old head is checked and dropped for its generation.
    bench.tready_rate = 1.0
    payload = 0x1234_5678
    for flit in [Flit(DATA_VC, 0, 0, 0, payload),
                 Flit(DATA_VC, 0, 1, 0, packet_crc([old_word, payload]))]:
        model.arrive(flit)
        bench.credits[DATA_VC] -= 1
        await bench.step(flit)
    for _ in range(8):
        await bench.step(None)
    assert not stale(), "stale still set after the old head was checked"
    stimulus.data, stimulus.acks = [], []
    await bench.run(stimulus)
    bench.compare(model)
    assert len(model.egress) == 1, "only the packet of the current generation is delivered"
