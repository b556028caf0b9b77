import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotb.types import Logic

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from link_model import (Flit, Header, LinkReceiver, make_flit, packet_crc,  # noqa: E402
                        pack_rsp)
from ni_tx_model import (CODE_OUTSIDE, CODE_UNREACHABLE, Fabric, Label, TxModel,  # noqa: E402
                         ack_flit, data_worm)

PORT = 37
NUM_LABELS = 8
DRAIN_LIMIT = 4000  # cycle watchdog
INGRESS_LIMIT = 2000  # cycle watchdog on a full ingress queue
HEAD_LATENCY = 2


def pack_ack(address, space, nack, seq, gen):
    return (address << 11) | (space << 10) | (nack << 9) | (seq << 2) | gen


def pack_cfg(retrans_timeout=0, retry_limit=0, watchdog_limit=0):
    return (watchdog_limit << 44) | (retrans_timeout << 28) | (retry_limit << 24)


class Packet:
    def __init__(self, dest, payload, tuser=0, gap=0.0):
        self.dest = dest
        self.payload = payload
        self.tuser = tuser
        self.gap = gap
        self.first_cycle = None
        self.last_cycle = None


class NiTxBench:
    """Drives the ingress, acknowledgment and configuration ports and checks the link."""

    def __init__(self, dut, fabric, seed=1):
        self.dut = dut
        self.fabric = fabric
        self.model = TxModel(PORT, fabric)
        self.rng = random.Random(seed)
        self.receiver = LinkReceiver("link")
        self.cycle = 0
        self.accept_enable = 1
        self.fabric_hold = [0, 0]
        self.fabric_resync = 0
        self.part_hold = 0
        self.cfg = pack_cfg()
        self.ingress = deque()
        self.beat = 0
        self.valid = 0
        self.gap_wait = 0
        self.ack_requests = deque()  # (dest, space, nack, seq, gen)
        self.ack_receipts = deque()  # (cycle due, source, space, nack, seq, gen)
        self.expected_data = deque()  # flits
        self.expected_ack = deque()
        self.expected_status = deque()  # (code, dest)
        self.head_waits = []
        self.pending_heads = deque()  # accepted first-beat cycles of packets with a head
        self.auto_ack = None  # (min delay, max delay) to answer every good worm
        self.worm_words = []
        self.errors = []
        self.tready_seen = 0
        self.statuses = []
        self.data_log = []
        self.ack_log = []
        self.token_grant = 0
        self.token_log = []  # (cycle, request, release)
        self.check_data = True
        self.credit_now = [0, 0]
        self.credits_out = [0, 0]  # flits on or past the link not yet credited
        self.check_idle_credits = False
        self.idle_log = []
        self.exchange_log = []

    # STIMULUS
    def offer(self, packet):
        code, flits = self.model.packet(packet.dest, packet.payload)
        if code is not None:
            self.expected_status.append((code, packet.dest))
        if flits:
            self.expected_data.extend(flits)
            self.pending_heads.append(packet)
        self.ingress.append(packet)

    def request_ack(self, dest, space, nack, seq, gen):
        path = self.fabric.select(PORT, dest)
        self.ack_requests.append((dest, space, nack, seq, gen))
        self.expected_ack.append(ack_flit(PORT, dest, space, nack, seq, gen, path or 0))

    def receive_ack(self, source, seq, gen=None, space=0, nack=0, due=None):
        gen = self.fabric.gen if gen is None else gen
        self.ack_receipts.append((due or self.cycle, source, space, nack, seq, gen))

    # CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        credit, empty, blocked = self.receiver.response(self.cycle)
        dut.fabric_tx_rsp_i.value = pack_rsp(credit, empty, blocked)
        self.credit_now = credit

        # ingress beat
        packet = self.ingress[0] if self.ingress else None
        if packet and not self.valid:
            if self.gap_wait > 0:
                self.gap_wait -= 1
            else:
                self.valid = 1
        if packet and self.valid:
            dut.tile_tx_tvalid_i.value = 1
            dut.tile_tx_tdata_i.value = packet.payload[self.beat]
            dut.tile_tx_tlast_i.value = int(self.beat == len(packet.payload) - 1)
            # Only the first beat carries the real tdest and tuser.
            if self.beat == 0:
                dut.tile_tx_tdest_i.value = packet.dest
                dut.tile_tx_tuser_i.value = packet.tuser
            else:
                dut.tile_tx_tdest_i.value = self.rng.getrandbits(6)
                dut.tile_tx_tuser_i.value = self.rng.getrandbits(6)
        else:
            dut.tile_tx_tvalid_i.value = 0
            dut.tile_tx_tdata_i.value = 0
            dut.tile_tx_tlast_i.value = 0

        # acknowledgments
        if self.ack_requests:
            dest, space, nack, seq, gen = self.ack_requests[0]
            dut.rx_tx_ack_req_valid_i.value = 1
            dut.rx_tx_ack_req_i.value = pack_ack(dest, space, nack, seq, gen)
        else:
            dut.rx_tx_ack_req_valid_i.value = 0
        receipt = None
        if self.ack_receipts and self.ack_receipts[0][0] <= self.cycle:
            receipt = self.ack_receipts.popleft()
            _, source, space, nack, seq, gen = receipt
            dut.rx_tx_ack_rcv_valid_i.value = 1
            dut.rx_tx_ack_rcv_i.value = pack_ack(source, space, nack, seq, gen)
            if gen == self.fabric.gen and space == 0 and not nack:
                self.model.acknowledge(source, seq)
        else:
            dut.rx_tx_ack_rcv_valid_i.value = 0

        self._write_config()
        await ReadOnly()
        self._sample(packet)
        self.cycle += 1

    def _write_config(self):
        dut = self.dut
        fabric = self.fabric
        dut.accept_enable_i.value = self.accept_enable
        dut.fabric_tx_hold_i.value = self.fabric_hold[0] | (self.fabric_hold[1] << 1)
        dut.fabric_tx_resync_i.value = self.fabric_resync
        dut.part_tx_free_mask_i.value = fabric.free_mask
        dut.part_tx_hold_i.value = self.part_hold
        dut.part_tx_token_grant_i.value = self.token_grant
        labels = 0
        for index, label in enumerate(fabric.labels[:NUM_LABELS]):
            labels |= label.pack() << (11 * index)
        dut.fault_tx_labels_i.value = labels
        dut.fault_tx_stagem_enable_i.value = fabric.stagem_enable
        dut.fault_tx_stage0_bypass_i.value = fabric.stage0_bypass
        purged = 0
        for stage, link in fabric.purged:
            purged |= 1 << (64 * stage + link)
        dut.fault_tx_purged_i.value = purged
        dut.fabric_tx_stagem_active_i.value = fabric.stagem_active
        dut.fault_tx_gen_i.value = fabric.gen
        dut.csr_tx_cfg_i.value = self.cfg

    def _value(self, handle):
        value = handle.value
        if not value.is_resolvable:
            self.errors.append(f"cycle {self.cycle}: {handle._name} is not 0/1: {value}")
            return 0
        return int(value) if isinstance(value, Logic) else value.to_unsigned()

    def _sample(self, packet):
        dut = self.dut
        tready = self._value(dut.tx_tile_tready_o)
        if tready and not self.accept_enable:
            self.errors.append(f"cycle {self.cycle}: tready high with accept_enable_i low")
        if packet and self.valid and tready:
            self.tready_seen += 1
            if self.beat == 0:
                packet.first_cycle = self.cycle
            self.beat += 1
            if self.beat == len(packet.payload):
                packet.last_cycle = self.cycle
                self.ingress.popleft()
                self.beat = 0
                self.valid = 0
                self.gap_wait = 0
                if self.ingress and self.rng.random() < self.ingress[0].gap:
                    self.gap_wait = self.rng.randint(1, 6)
        if self.ack_requests and self._value(dut.tx_rx_ack_req_ready_o):
            self.ack_requests.popleft()

        if self._value(dut.tx_tile_status_valid_o):
            code = self._value(dut.tx_tile_status_code_o)
            dest = self._value(dut.tx_tile_status_dest_o)
            self.statuses.append((self.cycle, code, dest))
            want = self.expected_status.popleft() if self.expected_status else None
            if want != (code, dest):
                self.errors.append(f"cycle {self.cycle}: status code {code} dest {dest}, "
                                   f"expected {want}")

        self.token_log.append((self.cycle, self._value(dut.tx_part_token_request_o),
                               self._value(dut.tx_part_token_release_o)))
        flit = Flit.unpack(self._value(dut.tx_fabric_flit_o))
        self.receiver.receive(self.cycle, flit)
        idle = self._value(dut.tx_part_idle_o)
        self.idle_log.append(idle)
        self.exchange_log.append(self._value(dut.tx_fabric_exchange_o))
        if flit.valid:
            self.credits_out[flit.vc] += 1
        if self.check_idle_credits and idle and self.credits_out != [0, 0]:
            self.errors.append(f"cycle {self.cycle}: tx_part_idle_o high with "
                               f"{self.credits_out} credits out")
        for vc in range(2):
            self.credits_out[vc] -= self.credit_now[vc]
        if not flit.valid:
            return
        if self.fabric_resync:
            self.errors.append(f"cycle {self.cycle}: {flit} sent during resync")
        if flit.vc == 1:
            self.ack_log.append((self.cycle, flit))
            want = self.expected_ack.popleft() if self.expected_ack else None
            if want != flit:
                self.errors.append(f"cycle {self.cycle}: acknowledgment {flit} "
                                   f"{Header.unpack(flit.data)}, expected {want}")
            return
        self.data_log.append((self.cycle, flit))
        if not self.check_data:
            return
        want = self.expected_data.popleft() if self.expected_data else None
        if want == "abort":
            if not (flit.tail and flit.poison and not flit.head):
                self.errors.append(f"cycle {self.cycle}: {flit}, expected an aborted tail")
        elif want != flit:
            detail = f" {Header.unpack(flit.data)}" if flit.head else ""
            wanted = f" {Header.unpack(want.data)}" if want and want.head else ""
            self.errors.append(f"cycle {self.cycle}: data {flit}{detail}, expected {want}{wanted}")
        if flit.head:
            if self.pending_heads:
                first = self.pending_heads.popleft()
                if first.first_cycle is not None:
                    self.head_waits.append(self.cycle - first.first_cycle)
            self.worm_words = [flit.data]
        elif not flit.tail:
            self.worm_words.append(flit.data)
        elif self.auto_ack and not flit.poison and self.worm_words:
            header = Header.unpack(self.worm_words[0])
            low, high = self.auto_ack
            self.ack_receipts.append((self.cycle + self.rng.randint(low, high), header.dest, 0, 0,
                                      header.seq, header.gen))
            self.ack_receipts = deque(sorted(self.ack_receipts))

    # END OF TEST
    def busy(self):
        return bool(self.ingress or self.expected_data or self.expected_ack or self.ack_requests
                    or self.ack_receipts or self.expected_status)

    async def drain(self, limit=DRAIN_LIMIT):
        self.receiver.stall = lambda cycle, vc: False
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()
        else:
            self.errors.append(f"cycle watchdog: not drained after {limit} cycles: "
                               f"{len(self.ingress)} packets at ingress, "
                               f"{len(self.expected_data)} data flits and "
                               f"{len(self.expected_ack)} acknowledgments expected, "
                               f"{len(self.expected_status)} statuses expected")
        for _ in range(10):
            await self.step()

    def final_errors(self, idle=True):
        errors = self.errors + self.receiver.errors
        if idle and self.model.count() == 0 and not self._value(self.dut.tx_part_idle_o):
            errors.append("tx_part_idle_o low with nothing outstanding")
        return errors


async def start(dut, fabric, clock=True, seed=1, early=None):
    if clock:
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    else:
        await FallingEdge(dut.clk_i)
    bench = NiTxBench(dut, fabric, seed)
    dut.rst_ni.value = 0
    dut.port_index_i.value = PORT
    dut.tile_tx_tvalid_i.value = 0
    dut.tile_tx_tdata_i.value = 0
    dut.tile_tx_tlast_i.value = 0
    dut.tile_tx_tdest_i.value = 0
    dut.tile_tx_tuser_i.value = 0
    dut.fabric_tx_rsp_i.value = pack_rsp([0, 0], [1, 1], [0, 0])
    dut.rx_tx_ack_rcv_valid_i.value = 0
    dut.rx_tx_ack_rcv_i.value = 0
    dut.rx_tx_ack_req_valid_i.value = 0
    dut.rx_tx_ack_req_i.value = 0
    bench.accept_enable = 0
    bench._write_config()
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    # The top opens its ports one cycle after reset. A packet offered early must wait.
    if early:
        bench.offer(early)
    await bench.step()
    if bench.tready_seen:
        bench.errors.append("ingress beat accepted in the first cycle after reset")
    bench.accept_enable = 1
    return bench


def report(dut, errors, name):
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{name}: {len(errors)} errors, first: {errors[0]}"


def words(rng, count):
    return [rng.getrandbits(32) for _ in range(count)]


def clean_fabric():
    return Fabric(labels=[], stagem_enable=0, stagem_active=0, stage0_bypass=0, free_mask=0x3F,
                  gen=1)


# TESTS
@cocotb.test()
async def zero_load_packet(dut):
    """Head two cycles after the first beat, then one flit per cycle and the CRC tail."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(3)
    errors = []
    for dest, beats in ((5, 16), (PORT, 1), (60, 7)):
        packet = Packet(dest, words(rng, beats))
        bench.offer(packet)
        for _ in range(40):
            await bench.step()
        flits = [c for c, f in bench.data_log[-(beats + 2):]]
        if flits != list(range(flits[0], flits[0] + beats + 2)):
            errors.append(f"{beats}-beat packet to {dest} not sent at one flit per cycle: "
                          f"cycles {flits}")
        bench.receive_ack(dest, bench.model.seq[dest] - 1)
    await bench.drain()
    errors += bench.final_errors()
    if any(wait > HEAD_LATENCY for wait in bench.head_waits) or len(bench.head_waits) != 3:
        errors.append(f"head waits {bench.head_waits}, at most {HEAD_LATENCY} each")
    report(dut, errors, "zero_load_packet")


@cocotb.test()
async def ingress_line_rate(dut):
    """With credits to spare, every beat of a packet is taken in consecutive cycles."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(4)
    errors = []
    for dest, beats in ((5, 16), (60, 7), (12, 2)):
        packet = Packet(dest, words(rng, beats))
        bench.offer(packet)
        for _ in range(40):
            await bench.step()
        if packet.last_cycle is None:
            errors.append(f"{beats}-beat packet to {dest} not taken")
        elif packet.last_cycle - packet.first_cycle != beats - 1:
            taken = packet.last_cycle - packet.first_cycle + 1
            errors.append(f"{beats}-beat packet to {dest} took {taken} ingress cycles")
        bench.receive_ack(dest, 0)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "ingress_line_rate")


@cocotb.test()
async def refusals(dut):
    """Outside the partition and unreachable pairs are consumed whole and reported once."""
    fabric = clean_fabric()
    fabric.free_mask = 0b000111  # partition of 8 ports: 32 to 39
    # Stage-1 link 33 carries 37 to 32 and 33, and there is no stage-m box to go round it.
    fabric.labels = [Label(1, 0, 1, 33)]
    bench = await start(dut, fabric)
    rng = random.Random(5)
    errors = []
    cases = [(6, 4), (33, 3), (34, 2), (63, 16), (32, 1), (38, 5)]
    codes = [fabric.classify(PORT, dest)[0] for dest, _ in cases]
    if codes != [CODE_OUTSIDE, CODE_UNREACHABLE, None, CODE_OUTSIDE, CODE_UNREACHABLE, None]:
        errors.append(f"test setup: model classifies {codes}")
    for dest, beats in cases:
        bench.offer(Packet(dest, words(rng, beats), gap=0.3))
    for _ in range(150):
        await bench.step()
    for dest in (34, 38):
        bench.receive_ack(dest, 0)
    await bench.drain()
    errors += bench.final_errors()
    if len(bench.statuses) != 4:
        errors.append(f"{len(bench.statuses)} status reports, expected 4")
    report(dut, errors, "refusals")


def fabric_with_faults(rng):
    """Random labels, enables and bypasses that leave every kind of pair in the partition."""
    for _ in range(500):
        fabric = Fabric(gen=rng.getrandbits(2), free_mask=0b011111)
        fabric.stagem_enable = rng.getrandbits(32)
        fabric.stagem_enable |= 1 << (PORT >> 1)
        fabric.stagem_active = fabric.stagem_enable
        fabric.stage0_bypass = 1 << rng.randrange(16, 32)
        fabric.labels = []
        for _ in range(4):
            stage = rng.randint(1, 6)
            fabric.labels.append(Label(1, int(stage < 6 and rng.random() < 0.3), stage,
                                       rng.getrandbits(6)))
        kinds = [fabric.classify(PORT, dest) for dest in range(64)]
        found = {(code, path) for code, path in kinds}
        if {(None, 0), (None, 1), (CODE_OUTSIDE, None), (CODE_UNREACHABLE, None)} <= found:
            return fabric
    raise RuntimeError("no label set gives every kind of pair")


async def random_run(dut, seed, packets, clock):
    rng = random.Random(seed)
    fabric = fabric_with_faults(rng)
    bench = await start(dut, fabric, clock=clock, seed=seed)
    bench.auto_ack = (20, 90)
    stall = [rng.random() < 0.25 for _ in range(20000)]
    for index in range(500, 20000, 700):
        stall[index:index + 80] = [True] * 80
    bench.receiver.stall = lambda cycle, vc: stall[cycle % len(stall)]
    reachable = [d for d in range(64) if fabric.classify(PORT, d)[0] is None]
    hot = rng.sample(reachable, 3)
    for index in range(packets):
        if rng.random() < 0.5:
            dest = rng.choice(hot)
        else:
            dest = rng.randrange(64)
        beats = rng.randint(1, 16) if rng.random() < 0.95 else rng.randint(17, 24)
        bench.offer(Packet(dest, words(rng, beats), gap=0.3))
        waited = 0
        while len(bench.ingress) > 2:
            if waited == INGRESS_LIMIT:
                bench.errors.append(f"cycle watchdog: ingress stuck for {waited} cycles")
                return bench.errors
            waited += 1
            if rng.random() < 0.05 and len(bench.ack_requests) < 3:
                bench.request_ack(rng.choice(reachable), rng.getrandbits(1), rng.getrandbits(1),
                                  rng.getrandbits(7), rng.getrandbits(2))
            await bench.step()
    await bench.drain()
    errors = bench.final_errors()
    codes = sorted({c for _, c, _ in bench.statuses})
    dut._log.info(f"seed {seed}: {bench.cycle} cycles, {len(bench.data_log)} data flits, "
                  f"{len(bench.ack_log)} acknowledgments, status codes {codes}, "
                  f"head waits up to {max(bench.head_waits or [0])}")
    if not bench.data_log or not bench.ack_log:
        errors.append("no data or no acknowledgment reached the link")
    return errors


@cocotb.test()
async def random_traffic(dut):
    """Random unicast packets, refusals, over-length, acknowledgments and link back-pressure."""
    errors = []
    for number, seed in enumerate((11, 12)):
        errors += [f"seed {seed}: {e}" for e in await random_run(dut, seed, 300, number == 0)]
    report(dut, errors, "random_traffic")


@cocotb.test()
async def slots_and_acknowledgments(dut):
    """Four packets outstanding at most; a cumulative acknowledgment frees them in order."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(7)
    errors = []
    for _ in range(5):
        bench.offer(Packet(9, words(rng, 2)))
    for _ in range(120):
        await bench.step()
    if len(bench.ingress) != 1 or bench.ingress[0].first_cycle is not None:
        errors.append("fifth packet accepted with four outstanding")
    bench.receive_ack(9, 0, gen=(bench.fabric.gen + 1) % 4)  # another generation
    bench.receive_ack(10, 0)  # another destination
    for _ in range(60):
        await bench.step()
    if len(bench.ingress) != 1:
        errors.append("an acknowledgment of another generation or destination freed a slot")
    bench.receive_ack(9, 1)  # frees seq 0 and 1
    for _ in range(60):
        await bench.step()
    if bench.ingress:
        errors.append("fifth packet still waiting after a cumulative acknowledgment")
    for _ in range(2):
        bench.offer(Packet(12, words(rng, 3)))
    for _ in range(60):
        await bench.step()
    if len(bench.ingress) != 1:
        errors.append("freed slots not reused: expected exactly one packet waiting")
    bench.receive_ack(9, 4)
    for _ in range(40):
        await bench.step()
    bench.receive_ack(12, 1)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "slots_and_acknowledgments")


@cocotb.test()
async def overlength_abort(dut):
    """A 17th beat aborts the packet in flight, frees its slot and keeps the number."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(13)
    errors = []
    bench.offer(Packet(20, words(rng, 21)))
    for _ in range(4):
        bench.offer(Packet(20, words(rng, 2)))
    for _ in range(150):
        await bench.step()
    if bench.ingress:
        errors.append("over-length packet kept its slot: the fourth packet after it waits")
    bench.receive_ack(20, 3)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "overlength_abort")


@cocotb.test()
async def acknowledgment_injection(dut):
    """Acknowledgments go out as single flits on VC 1 and pass a long data worm."""
    fabric = clean_fabric()
    fabric.stagem_enable = fabric.stagem_active = 0xFFFFFFFF
    fabric.labels = [Label(1, 0, 6, PORT)]  # primary path from this port is dead
    bench = await start(dut, fabric)
    rng = random.Random(17)
    errors = []
    bench.offer(Packet(3, words(rng, 16)))
    for _ in range(3):
        await bench.step()
    for index in range(4):
        bench.request_ack(rng.randrange(64), index & 1, index >> 1, rng.getrandbits(7),
                          rng.getrandbits(2))
    for _ in range(30):
        await bench.step()
    data_cycles = [c for c, _ in bench.data_log]
    ack_cycles = [c for c, _ in bench.ack_log]
    if len(ack_cycles) < 2 or ack_cycles[0] > data_cycles[-1]:
        errors.append(f"acknowledgments waited behind the data worm: data {data_cycles[0]}.."
                      f"{data_cycles[-1]}, acknowledgments {ack_cycles}")
    bench.receive_ack(3, 0)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "acknowledgment_injection")


@cocotb.test()
async def holds_and_resync(dut):
    """Link hold, partition hold and resync stop new work without losing a beat."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(19)
    errors = []
    bench.part_hold = 1
    bench.offer(Packet(4, words(rng, 3)))
    for _ in range(20):
        await bench.step()
    if bench.tready_seen:
        errors.append("ingress beat accepted while part_tx_hold_i was high")
    if not bench._value(dut.tx_part_idle_o):
        errors.append("tx_part_idle_o low before any packet was accepted")
    bench.part_hold = 0
    bench.fabric_hold = [1, 0]
    bench.request_ack(8, 0, 0, 5, 1)
    for _ in range(30):
        await bench.step()
    if bench.data_log:
        errors.append("a data head left while fabric_tx_hold_i[0] was high")
    if not bench.ack_log:
        errors.append("the acknowledgment VC stopped under a data VC hold")
    bench.fabric_hold = [0, 0]
    for _ in range(20):
        await bench.step()
    if not bench.data_log:
        errors.append("packet not sent after the hold was released")
    if bench._value(dut.tx_part_idle_o):
        errors.append("tx_part_idle_o high with a packet outstanding")
    # Resync with the receiver full, then a fresh receiver.
    bench.receiver.stall = lambda cycle, vc: True
    bench.offer(Packet(4, words(rng, 12)))
    for _ in range(30):
        await bench.step()
    bench.fabric_resync = 1
    for _ in range(10):
        await bench.step()
    bench.receiver.reset()
    bench.receiver.stall = lambda cycle, vc: False
    bench.fabric_resync = 0
    for _ in range(60):
        await bench.step()
    if bench.expected_data:
        errors.append(f"{len(bench.expected_data)} data flits missing after the resync")
    bench.receive_ack(4, 1)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "holds_and_resync")


@cocotb.test()
async def retransmission_timer(dut):
    """An unanswered packet is resent after the timeout with the retransmit flag and a new CRC."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(23)
    errors = []
    timeout = 200
    bench.cfg = pack_cfg(retrans_timeout=timeout)
    bench.offer(Packet(50, words(rng, 4)))
    bench.offer(Packet(50, words(rng, 2)))
    for _ in range(40):
        await bench.step()
    sent = len(bench.data_log)
    for worm in bench.model.resend(50):
        bench.expected_data.extend(worm)
    for _ in range(timeout + 80):
        await bench.step()
        if len(bench.data_log) > sent:
            break
    if len(bench.data_log) == sent:
        errors.append(f"no resend within {timeout + 80} cycles of a {timeout}-cycle timeout")
    else:
        wait = bench.data_log[sent][0] - bench.data_log[5][0]
        if not timeout - 10 <= wait <= timeout + 40:
            errors.append(f"resend {wait} cycles after the first tail, timeout {timeout}")
    for _ in range(30):
        await bench.step()
    bench.cfg = pack_cfg()
    bench.receive_ack(50, 1)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "retransmission_timer")


@cocotb.test()
async def generation_change(dut):
    """A generation bump resends everything outstanding at once on the new path."""
    fabric = clean_fabric()
    fabric.stagem_enable = fabric.stagem_active = 0xFFFFFFFF
    bench = await start(dut, fabric)
    rng = random.Random(29)
    errors = []
    bench.offer(Packet(44, words(rng, 3)))
    bench.offer(Packet(44, words(rng, 5)))
    for _ in range(40):
        await bench.step()
    fabric.labels = [Label(1, 0, 2, ((44 >> 2) << 2) | (PORT & 3))]
    new_path = fabric.select(PORT, 44)
    if new_path != 1:
        errors.append(f"test setup: model picks path {new_path}")
    new_gen = (fabric.gen + 1) % 4
    for worm in bench.model.resend(44, path=1, gen=new_gen):
        bench.expected_data.extend(worm)
    fabric.gen = new_gen
    for _ in range(60):
        await bench.step()
    bench.receive_ack(44, 1)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "generation_change")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during a packet, tready low in reset and the cycle after, then clean traffic."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(31)
    errors = []
    bench.offer(Packet(7, words(rng, 16)))
    bench.request_ack(7, 0, 0, 3, 1)
    for _ in range(8):
        await bench.step()
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.port_index_i.value = PORT
    dut.accept_enable_i.value = 0
    dut.tile_tx_tvalid_i.value = 1
    for _ in range(3):
        await ReadOnly()
        if bench._value(dut.tx_tile_tready_o):
            errors.append("tready high in reset")
        if bench._value(dut.tx_fabric_flit_o):
            errors.append("link flit not idle in reset")
        await FallingEdge(dut.clk_i)
    fresh = await start(dut, clean_fabric(), clock=False, early=Packet(9, words(rng, 4)))
    for _ in range(20):
        packet = Packet(rng.choice((7, 8)), words(rng, rng.randint(1, 16)), gap=0.2)
        fresh.offer(packet)
    fresh.auto_ack = (20, 60)
    await fresh.drain()
    errors += fresh.final_errors()
    report(dut, errors, "reset_mid_traffic")


@cocotb.test()
async def retry_limit(dut):
    """After the retry limit the packet is reported undeliverable and the next one resyncs."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(37)
    errors = []
    timeout = 100
    limit = 2
    bench.cfg = pack_cfg(retrans_timeout=timeout, retry_limit=limit)
    bench.offer(Packet(22, words(rng, 3)))
    for _ in range(limit):
        for worm in bench.model.resend(22):
            bench.expected_data.extend(worm)
    bench.expected_status.append((4, 22))
    for _ in range((limit + 2) * timeout + 100):
        await bench.step()
    bench.model.drop(22)
    bench.offer(Packet(22, words(rng, 2)))
    for _ in range(30):
        await bench.step()
    bench.cfg = pack_cfg()
    bench.receive_ack(22, 1)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "retry_limit")


# One packet each to 5, 12, 20 and 50 fills the four slots. The slots of 20, 5 and 12 are then
# freed in that order, and each freed slot is refilled by a new packet to 50, so the slots
# of the four packets to 50 are unlikely to follow their age.
REUSE_FIRST = (5, 12, 20)
REUSE_DEST = 50


async def fill_reused_slots(bench, rng):
    """Four packets to REUSE_DEST, sequence numbers 0 to 3. Returns setup errors."""
    for dest in REUSE_FIRST + (REUSE_DEST,):
        bench.offer(Packet(dest, words(rng, 3)))
    for _ in range(40):
        await bench.step()
    for freed in (20, 5, 12):
        bench.receive_ack(freed, 0)
        for _ in range(20):
            await bench.step()
        bench.offer(Packet(REUSE_DEST, words(rng, rng.randint(2, 4))))
        for _ in range(25):
            await bench.step()
    numbers = [entry[0] for entry in bench.model.outstanding.get(REUSE_DEST, [])]
    if bench.expected_data or bench.model.count() != 4 or numbers != [0, 1, 2, 3]:
        return ["test setup: the four packets to the destination were not all sent"]
    return []


def heads_to(log, dest):
    return [Header.unpack(worm[0].data) for worm in split_worms(log)
            if Header.unpack(worm[0].data).dest == dest]


@cocotb.test()
async def resend_order_reused_slots(dut):
    """Go-back-N resends leave oldest first when reused slots hold the packets out of age order."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(73)
    errors = []
    timeout = 400
    bench.cfg = pack_cfg(retrans_timeout=timeout)
    errors += await fill_reused_slots(bench, rng)
    mark = len(bench.data_log)
    for worm in bench.model.resend(REUSE_DEST):
        bench.expected_data.extend(worm)
    for _ in range(timeout + 200):
        await bench.step()
        if not bench.expected_data:
            break
    bench.cfg = pack_cfg()
    for _ in range(20):
        await bench.step()
    resent = [(h.seq, h.retransmit) for h in heads_to(bench.data_log[mark:], REUSE_DEST)]
    dut._log.info(f"resends (seq, retransmit): {resent}")
    if resent != [(0, 1), (1, 1), (2, 1), (3, 1)]:
        errors.append(f"resends (seq, retransmit) {resent}, expected seq 0 to 3 in order")
    bench.receive_ack(REUSE_DEST, 3)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "resend_order_reused_slots")


@cocotb.test()
async def retry_drop_resync_oldest(dut):
    """After a retry-limit drop, the oldest packet left carries the resync flag on every send."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(79)
    errors = []
    timeout = 250
    bench.cfg = pack_cfg(retrans_timeout=timeout, retry_limit=1)
    errors += await fill_reused_slots(bench, rng)
    # First expiry: one resend of all four, oldest first.
    for worm in bench.model.resend(REUSE_DEST):
        bench.expected_data.extend(worm)
    for _ in range(timeout + 200):
        await bench.step()
        if not bench.expected_data:
            break
    if bench.expected_data:
        report(dut, errors + bench.errors + ["first resend of the four packets not seen"],
               "retry_drop_resync_oldest")
    # Second expiry drops the oldest. The limit is then turned off, so the packets left are
    # resent without a further drop and every send of the oldest one can be checked.
    bench.check_data = False
    mark = len(bench.data_log)
    bench.expected_status.append((4, REUSE_DEST))
    for _ in range(timeout + 200):
        await bench.step()
        if not bench.expected_status:
            break
    if bench.expected_status:
        report(dut, errors + bench.errors + ["no code 4 report after the retry limit"],
               "retry_drop_resync_oldest")
    bench.cfg = pack_cfg(retrans_timeout=timeout)
    left = bench.model.outstanding[REUSE_DEST]
    left.pop(0)
    expected = {}
    for seq, header, payload in left:
        fields = {**header.__dict__, "retransmit": 1, "resync": int(seq == left[0][0])}
        expected[seq] = data_worm(Header(**fields), payload)
    for _ in range(2 * timeout + 200):
        await bench.step()
    bench.cfg = pack_cfg()
    for _ in range(60):
        await bench.step()
    worms = [w for w in split_worms(bench.data_log[mark:])
             if Header.unpack(w[0].data).dest == REUSE_DEST]
    seqs = [Header.unpack(w[0].data).seq for w in worms]
    flags = [Header.unpack(w[0].data).resync for w in worms]
    dut._log.info(f"sends after the drop: seq {seqs}, resync {flags}")
    order = [seq for seq, _, _ in left]
    rounds = len(seqs) // len(order)
    if rounds < 2 or seqs != order * rounds:
        errors.append(f"sends after the drop have seq {seqs}, expected at least two rounds "
                      f"of {order}")
    for worm in worms:
        header = Header.unpack(worm[0].data)
        want = expected.get(header.seq)
        if worm != want:
            wanted = Header.unpack(want[0].data) if want else None
            errors.append(f"send after the drop {header}, expected {wanted}")
    bench.receive_ack(REUSE_DEST, order[-1])
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "retry_drop_resync_oldest")


@cocotb.test()
async def pair_becomes_unreachable(dut):
    """Outstanding packets of a pair that loses every path are dropped and reported."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(41)
    errors = []
    bench.offer(Packet(44, words(rng, 3)))
    bench.offer(Packet(44, words(rng, 4)))
    for _ in range(40):
        await bench.step()
    fabric = bench.fabric
    fabric.labels = [Label(1, 0, 1, (44 & ~1) | (PORT & 1))]
    fabric.gen = (fabric.gen + 1) % 4
    if fabric.classify(PORT, 44)[0] != CODE_UNREACHABLE:
        errors.append("test setup: pair is not unreachable in the model")
    for _ in range(bench.model.drop(44)):
        bench.expected_status.append((5, 44))
    for _ in range(40):
        await bench.step()
    bench.offer(Packet(44, words(rng, 2)))
    for _ in range(30):
        await bench.step()
    fabric.labels = []
    fabric.gen = (fabric.gen + 1) % 4
    for _ in range(5):
        await bench.step()
    bench.offer(Packet(44, words(rng, 2)))
    for _ in range(30):
        await bench.step()
    bench.receive_ack(44, 2)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "pair_becomes_unreachable")


@cocotb.test()
async def multicast_token_and_header(dut):
    """A multicast takes the token first, carries the masked broadcast field and releases it."""
    fabric = clean_fabric()
    fabric.free_mask = 0b001111
    bench = await start(dut, fabric)
    rng = random.Random(43)
    errors = []
    bench.check_data = False
    payload = words(rng, 5)
    bench.ingress.append(Packet(40, payload, tuser=0b010110))
    for _ in range(30):
        await bench.step()
    if bench.data_log:
        errors.append("multicast head sent without the token")
    if not any(request for _, request, _ in bench.token_log):
        errors.append("tx_part_token_request_o never rose for a multicast")
    bench.token_grant = 1
    for _ in range(40):
        await bench.step()
    flits = [f for _, f in bench.data_log]
    if len(flits) != len(payload) + 2:
        errors.append(f"multicast worm has {len(flits)} flits, expected {len(payload) + 2}")
    else:
        header = Header.unpack(flits[0].data)
        want = Header(pkt_type=0, space=1, dest=40, source=PORT, bcast=0b000110, path=0,
                      retransmit=0, resync=0, seq=header.seq, gen=fabric.gen)
        if header != want:
            errors.append(f"multicast header {header}, expected {want} (number not checked)")
        words_sent = [f.data for f in flits[:-1]]
        if words_sent[1:] != payload:
            errors.append("multicast payload differs from the ingress beats")
        if flits[-1] != make_flit(0, 0, 1, 0, packet_crc(words_sent)):
            errors.append("multicast tail is not the CRC-32 of header and payload")
        tail_cycle = bench.data_log[-1][0]
        releases = [c for c, _, release in bench.token_log if release]
        if len(releases) != 1 or abs(releases[0] - tail_cycle) > 1:
            errors.append(f"token release pulses in cycles {releases}, tail in {tail_cycle}")
        late = [c for c, request, _ in bench.token_log if request and c > tail_cycle + 1]
        if late:
            errors.append(f"token still requested {len(late)} cycles after the tail")
        bench.token_grant = 0
        for member in (40, 42, 44, 46):
            bench.receive_ack(member, header.seq, space=1)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "multicast_token_and_header")


def find_ram_words(handle, depth=0):
    """The 64-word storage array of the retransmission RAM model below the unit."""
    for child in handle:
        name = child._name
        if name == "storage_q":
            try:
                if len(child) == 64 and len(child[0].value) == 39:
                    return child
            except (TypeError, IndexError):
                pass
        elif depth < 4 and type(child).__name__ == "HierarchyObject":
            found = find_ram_words(child, depth + 1)
            if found is not None:
                return found
    return None


def flip_stored_word(ram, word, bits):
    """Flips data bits of every RAM word that holds `word`. Returns how many were found."""
    found = 0
    for index in range(64):
        entry = ram[index].value
        if entry.is_resolvable and (entry.to_unsigned() & 0xFFFF_FFFF) == word:
            value = entry.to_unsigned()
            for position in bits:
                value ^= 1 << position
            ram[index].value = value
            found += 1
    return found


def split_worms(log):
    worms = []
    for _, flit in log:
        if flit.head:
            worms.append([])
        if worms:
            worms[-1].append(flit)
    return worms


@cocotb.test()
async def buffer_errors(dut):
    """A resend corrects a single-bit RAM error and drops a packet with a double-bit error."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(47)
    errors = []
    ram = find_ram_words(dut)
    if ram is None:
        report(dut, ["retransmission RAM storage not found below the unit"], "buffer_errors")
    timeout = 150
    bench.cfg = pack_cfg(retrans_timeout=timeout)
    good = words(rng, 4)
    bad = words(rng, 4)
    bench.offer(Packet(14, good))
    bench.offer(Packet(15, bad))
    for _ in range(30):
        await bench.step()
    await Timer(1, unit="ns")
    if flip_stored_word(ram, good[1], (5,)) != 1 or flip_stored_word(ram, bad[2], (3, 17)) != 1:
        errors.append("payload words not found exactly once in the retransmission RAM")
    # A resend of the damaged packet may start and end in an aborted tail before the bad word.
    bench.check_data = False
    start_index = len(bench.data_log)
    resend_good = bench.model.resend(14)[0]
    resend_bad = bench.model.resend(15)[0]
    bench.model.drop(15)
    bench.expected_status.append((6, 15))
    for _ in range(timeout + 60):
        await bench.step()
    bench.cfg = pack_cfg()
    bench.receive_ack(14, 0)
    _, follow = bench.model.packet(15, words(rng, 2))
    bench.ingress.append(Packet(15, bench.model.outstanding[15][0][2]))
    for _ in range(40):
        await bench.step()
    bench.receive_ack(15, 1)
    await bench.drain()
    worms = split_worms(bench.data_log[start_index:])
    if not worms or worms[0] != resend_good:
        errors.append("single-bit error: the resend does not carry the corrected words")
    if not worms or worms[-1] != follow:
        errors.append("the packet after the dropped one is not sent with the resync flag and "
                      "the next number")
    middle = worms[1:-1]
    if len(middle) > 1:
        errors.append(f"{len(middle)} worms between the resend and the next packet")
    elif middle:
        cut = middle[0]
        prefix = resend_bad[: len(cut) - 1]
        if len(cut) - 1 > 3 or cut[:-1] != prefix or not (cut[-1].tail and cut[-1].poison):
            errors.append("the damaged packet was resent other than as an aborted prefix that "
                          "stops before the bad word")
    errors += bench.final_errors()
    report(dut, errors, "buffer_errors")


# MULTICAST
MEMBERS = (40, 42, 44, 46)  # tdest 40, tuser 0b010110 under free mask 0b001111


def multicast_fabric():
    fabric = clean_fabric()
    fabric.free_mask = 0b001111
    return fabric


def members_of(tdest, tuser, free_mask):
    bcast = tuser & free_mask
    fixed = ~free_mask & 0x3F
    return [port for port in range(64) if (port & fixed) == (PORT & fixed)
            and (port & ~bcast & 0x3F) == (tdest & ~bcast & 0x3F)]


def check_copy(worm, payload, dest, path, seq, gen):
    """Problems with a unicast copy of a multicast, or an empty list."""
    if not worm:
        return [f"no copy to {dest}"]
    header = Header.unpack(worm[0].data)
    problems = []
    for name, want in (("space", 1), ("dest", dest), ("source", PORT), ("bcast", 0),
                       ("path", path), ("seq", seq), ("gen", gen), ("pkt_type", 0)):
        if getattr(header, name) != want:
            problems.append(f"copy to {dest}: {name} {getattr(header, name)}, expected {want}")
    sent = [f.data for f in worm[:-1]]
    if sent[1:] != payload:
        problems.append(f"copy to {dest}: payload differs")
    if worm[-1] != make_flit(0, 0, 1, 0, packet_crc(sent)):
        problems.append(f"copy to {dest}: tail is not the CRC-32")
    return problems


def multicast_heads(bench, start=0):
    return [w for w in split_worms(bench.data_log[start:])
            if Header.unpack(w[0].data).space == 1]


async def answer(bench, members, seq, cycles=40):
    for member in members:
        bench.receive_ack(member, seq, space=1)
    for _ in range(cycles):
        await bench.step()


@cocotb.test()
async def multicast_waits_for_unicast(dut):
    """A multicast waits for unicasts to its members, and unicasts to members wait for it."""
    bench = await start(dut, multicast_fabric())
    rng = random.Random(53)
    errors = []
    if members_of(40, 0b010110, 0b001111) != list(MEMBERS):
        errors.append("test setup: member set")
    bench.check_data = False
    bench.token_grant = 1
    bench.ingress.append(Packet(42, words(rng, 3)))
    bench.ingress.append(Packet(40, words(rng, 4), tuser=0b010110))
    for _ in range(80):
        await bench.step()
    if multicast_heads(bench):
        errors.append("multicast launched with a unicast to member 42 outstanding")
    bench.receive_ack(42, 0)
    for _ in range(60):
        await bench.step()
    tree = multicast_heads(bench)
    if len(tree) != 1:
        report(dut, errors + [f"{len(tree)} multicast worms after the unicast was answered"],
               "multicast_waits_for_unicast")
    number = Header.unpack(tree[0][0].data).seq
    mark = len(bench.data_log)
    bench.ingress.append(Packet(44, words(rng, 2)))
    for _ in range(60):
        await bench.step()
    if split_worms(bench.data_log[mark:]):
        errors.append("unicast to member 44 sent while the multicast is outstanding")
    await answer(bench, MEMBERS, number, 60)
    later = split_worms(bench.data_log[mark:])
    if len(later) != 1 or Header.unpack(later[0][0].data).dest != 44:
        errors.append("unicast to member 44 not sent after the multicast completed")
    bench.receive_ack(44, 0)
    await bench.drain()
    if not bench._value(dut.tx_part_idle_o):
        errors.append("tx_part_idle_o low after every packet was answered")
    errors += bench.errors + bench.receiver.errors
    report(dut, errors, "multicast_waits_for_unicast")


@cocotb.test()
async def multicast_missing_member(dut):
    """A member that does not answer gets a unicast copy in the multicast space on timeout."""
    bench = await start(dut, multicast_fabric())
    rng = random.Random(59)
    errors = []
    timeout = 150
    bench.cfg = pack_cfg(retrans_timeout=timeout)
    bench.check_data = False
    bench.token_grant = 1
    payload = words(rng, 6)
    bench.ingress.append(Packet(40, payload, tuser=0b010110))
    for _ in range(40):
        await bench.step()
    tree = multicast_heads(bench)
    if len(tree) != 1:
        report(dut, [f"{len(tree)} multicast worms sent"], "multicast_missing_member")
    number = Header.unpack(tree[0][0].data).seq
    mark = len(bench.data_log)
    await answer(bench, (40, 42, 46), number, timeout + 80)
    copies = split_worms(bench.data_log[mark:])
    if len(copies) != 1:
        errors.append(f"{len(copies)} worms after the timeout, expected one copy to 44")
    errors += check_copy(copies[0] if copies else None, payload, 44, 0, number,
                         bench.fabric.gen)
    bench.cfg = pack_cfg()
    await answer(bench, (44,), number)
    await bench.drain()
    if not bench._value(dut.tx_part_idle_o):
        errors.append("tx_part_idle_o low after every member answered")
    errors += bench.errors + bench.receiver.errors
    report(dut, errors, "multicast_missing_member")


@cocotb.test()
async def multicast_bypassed_stage0(dut):
    """With broadcast bit 0 clear, d0 unlike s0 and a member's stage-0 box bypassed, every
    member gets a unicast copy and no tree is launched."""
    fabric = multicast_fabric()
    fabric.stage0_bypass = 1 << (42 >> 1)
    fabric.stagem_enable = fabric.stagem_active = 1 << (PORT >> 1)
    bench = await start(dut, fabric)
    rng = random.Random(61)
    errors = []
    bench.check_data = False
    bench.token_grant = 1
    payload = words(rng, 3)
    bench.ingress.append(Packet(40, payload, tuser=0b010110))
    for _ in range(80):
        await bench.step()
    worms = split_worms(bench.data_log)
    trees = [w for w in worms if Header.unpack(w[0].data).bcast != 0]
    if trees:
        errors.append("a multicast tree was launched through a bypassed stage-0 box")
    by_dest = {Header.unpack(w[0].data).dest: w for w in worms}
    numbers = {Header.unpack(w[0].data).seq for w in worms}
    if len(numbers) != 1:
        errors.append(f"copies carry numbers {sorted(numbers)}, expected one number")
    number = numbers.pop() if numbers else 0
    for member in MEMBERS:
        errors += check_copy(by_dest.get(member), payload, member,
                             fabric.select(PORT, member), number, fabric.gen)
    if len(worms) != len(MEMBERS):
        errors.append(f"{len(worms)} worms sent, expected {len(MEMBERS)} copies")
    await answer(bench, MEMBERS, number)
    await bench.drain()
    errors += bench.errors + bench.receiver.errors
    report(dut, errors, "multicast_bypassed_stage0")


@cocotb.test()
async def multicast_numbers_differ(dut):
    """A new multicast number differs from the number every member accepted last."""
    bench = await start(dut, multicast_fabric())
    rng = random.Random(67)
    errors = []
    bench.check_data = False
    bench.token_grant = 1
    numbers = []
    for _ in range(3):
        mark = len(bench.data_log)
        bench.ingress.append(Packet(40, words(rng, 2), tuser=0b010110))
        for _ in range(40):
            await bench.step()
        tree = multicast_heads(bench, mark)
        if len(tree) != 1:
            errors.append(f"{len(tree)} multicast worms, expected 1")
            break
        numbers.append(Header.unpack(tree[0][0].data).seq)
        await answer(bench, MEMBERS, numbers[-1])
    if any(a == b for a, b in zip(numbers, numbers[1:])):
        errors.append(f"consecutive multicast numbers {numbers} repeat a member's last number")
    await bench.drain()
    errors += bench.errors + bench.receiver.errors
    report(dut, errors, "multicast_numbers_differ")


@cocotb.test()
async def multicast_member_off_tree(dut):
    """A member whose own path leaves the primary tree gets a copy on that path."""
    fabric = multicast_fabric()
    fabric.stagem_enable = fabric.stagem_active = 1 << (PORT >> 1)
    fabric.labels = [Label(1, 0, 1, (44 & ~1) | (PORT & 1))]
    bench = await start(dut, fabric)
    rng = random.Random(71)
    errors = []
    if fabric.select(PORT, 44) != 1 or any(fabric.select(PORT, m) != 0 for m in (40, 42, 46)):
        errors.append("test setup: paths")
    bench.check_data = False
    bench.token_grant = 1
    payload = words(rng, 5)
    bench.ingress.append(Packet(40, payload, tuser=0b010110))
    for _ in range(80):
        await bench.step()
    worms = split_worms(bench.data_log)
    trees = [w for w in worms if Header.unpack(w[0].data).bcast != 0]
    copies = [w for w in worms if Header.unpack(w[0].data).bcast == 0]
    if len(trees) != 1:
        errors.append(f"{len(trees)} tree worms, expected 1")
        number = 0
    else:
        number = Header.unpack(trees[0][0].data).seq
    if len(copies) != 1:
        errors.append(f"{len(copies)} unicast copies, expected one to 44")
    errors += check_copy(copies[0] if copies else None, payload, 44, 1, number, fabric.gen)
    await answer(bench, MEMBERS, number)
    await bench.drain()
    if not bench._value(dut.tx_part_idle_o):
        errors.append("tx_part_idle_o low after every member answered")
    errors += bench.errors + bench.receiver.errors
    report(dut, errors, "multicast_member_off_tree")


@cocotb.test()
async def idle_waits_for_link(dut):
    """The partition idle needs every injection credit home and no aborted tail due."""
    bench = await start(dut, clean_fabric())
    rng = random.Random(73)
    errors = []
    bench.check_idle_credits = True
    bench.receiver.stall = lambda cycle, vc: True
    bench.offer(Packet(5, words(rng, 2)))
    bench.request_ack(12, 0, 0, 9, bench.fabric.gen)
    for _ in range(20):
        await bench.step()
    bench.receive_ack(5, 0)
    for _ in range(40):
        await bench.step()
    if bench.credits_out == [0, 0]:
        errors.append("test setup: no credit held by the stalled receiver")
    bench.receiver.stall = lambda cycle, vc: False
    for _ in range(20):
        await bench.step()
    if not bench.idle_log[-1]:
        errors.append("tx_part_idle_o low after every credit came home")

    # Lost credits: the watchdog reloads the counter and sends an aborted tail.
    bench.check_idle_credits = False
    bench.cfg = pack_cfg(watchdog_limit=40)
    bench.receiver.swallow = True
    mark = len(bench.data_log)
    bench.offer(Packet(6, words(rng, 2)))
    for _ in range(20):
        await bench.step()
    bench.receive_ack(6, 0)
    bench.expected_data.append("abort")
    for _ in range(120):
        await bench.step()
        if any(f.poison for _, f in bench.data_log[mark:]):
            break
    bench.receiver.swallow = False
    aborts = [c for c, f in bench.data_log[mark:] if f.tail and f.poison and not f.head]
    if not aborts:
        errors.append("no aborted tail after the watchdog expiry")
    for cycle in aborts:
        if bench.idle_log[cycle - 1]:
            errors.append(f"tx_part_idle_o high in cycle {cycle - 1}, before the aborted tail")
    bench.cfg = pack_cfg()
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "idle_waits_for_link")


def exchange_fabric():
    """Stage-m boxes in, and a stage-3 label on the primary path from this port to 44."""
    fabric = clean_fabric()
    fabric.stagem_enable = fabric.stagem_active = 0xFFFFFFFF
    fabric.labels = [Label(1, 0, 3, ((44 >> 3) << 3) | (PORT & 7))]
    return fabric


@cocotb.test()
async def exchange_flag(dut):
    """tx_fabric_exchange_o covers every worm on the exchange path, head to tail, and no other."""
    fabric = exchange_fabric()
    bench = await start(dut, fabric)
    rng = random.Random(79)
    errors = []
    if fabric.select(PORT, 44) != 1 or fabric.select(PORT, 5) != 0:
        errors.append("test setup: paths")
    for dest, beats in ((44, 6), (5, 16), (44, 3)):
        bench.offer(Packet(dest, words(rng, beats)))
    for _ in range(80):
        await bench.step()
    worms = []
    for cycle, flit in bench.data_log:
        if flit.head:
            worms.append([Header.unpack(flit.data).path, cycle, None])
        if flit.tail and worms:
            worms[-1][2] = cycle
    if [w[0] for w in worms] != [1, 0, 1] or any(w[2] is None for w in worms):
        errors.append(f"test setup: worms {worms}")
    else:
        for path, head, tail in worms:
            seen = bench.exchange_log[head:tail + 1]
            if path and not all(seen):
                errors.append(f"exchange low during the exchange worm in cycles {head}..{tail}")
            if not path and any(seen):
                errors.append(f"exchange high during the straight worm in cycles {head}..{tail}")
        gap = bench.exchange_log[worms[0][2] + 1:worms[1][1]]
        if any(gap):
            errors.append("exchange high after the tail of the exchange worm")

    # Acknowledgments, one each way
    mark = len(bench.ack_log)
    bench.request_ack(44, 0, 0, 3, fabric.gen)
    bench.request_ack(5, 0, 0, 4, fabric.gen)
    for _ in range(20):
        await bench.step()
    for cycle, flit in bench.ack_log[mark:]:
        header = Header.unpack(flit.data)
        if header.path and not bench.exchange_log[cycle]:
            errors.append(f"exchange low with an exchange acknowledgment on the link in "
                          f"cycle {cycle}")
    bench.receive_ack(44, 1)
    bench.receive_ack(5, 0)
    await bench.drain()
    if bench.exchange_log[-1]:
        errors.append("exchange high with nothing queued")
    errors += bench.final_errors()
    report(dut, errors, "exchange_flag")


@cocotb.test()
async def purged_link_primary(dut):
    """A purged link on the primary path moves the pair and its outstanding packets to the
    secondary path, like a label."""
    fabric = clean_fabric()
    fabric.stagem_enable = fabric.stagem_active = 0xFFFFFFFF
    bench = await start(dut, fabric)
    rng = random.Random(83)
    errors = []
    bench.offer(Packet(44, words(rng, 3)))
    bench.offer(Packet(44, words(rng, 5)))
    for _ in range(40):
        await bench.step()
    fabric.purged = {(3, ((44 >> 3) << 3) | (PORT & 7))}
    if fabric.select(PORT, 44) != 1 or fabric.select(PORT, 5) != 0:
        errors.append("test setup: paths")
    new_gen = (fabric.gen + 1) % 4
    for worm in bench.model.resend(44, path=1, gen=new_gen):
        bench.expected_data.extend(worm)
    fabric.gen = new_gen
    for _ in range(60):
        await bench.step()
    bench.receive_ack(44, 1)
    for _ in range(10):
        await bench.step()
    # Stage-m output link PORT carries every primary path from this port.
    fabric.purged.add((6, PORT))
    fabric.gen = (fabric.gen + 1) % 4
    if fabric.select(PORT, 5) != 1 or fabric.select(PORT, 20) != 1:
        errors.append("test setup: paths after the second purge")
    bench.offer(Packet(44, words(rng, 2)))
    bench.offer(Packet(5, words(rng, 2)))
    bench.request_ack(20, 0, 0, 6, fabric.gen)
    for _ in range(60):
        await bench.step()
    heads = [Header.unpack(f.data) for _, f in bench.data_log if f.head]
    if [(h.dest, h.path) for h in heads[-2:]] != [(44, 1), (5, 1)]:
        errors.append(f"last heads {[(h.dest, h.path) for h in heads[-2:]]}, "
                      f"expected 44 and 5 on the secondary path")
    if not bench.ack_log or not Header.unpack(bench.ack_log[-1][1].data).path:
        errors.append("acknowledgment to 20 not sent on the secondary path")
    bench.receive_ack(44, 2)
    bench.receive_ack(5, 0)
    await bench.drain()
    errors += bench.final_errors()
    report(dut, errors, "purged_link_primary")


@cocotb.test()
async def purged_link_both_paths(dut):
    """With both paths purged the pair is refused, its outstanding packets are dropped and
    reported, and it resumes with resync once a purge is released."""
    fabric = clean_fabric()
    fabric.stagem_enable = fabric.stagem_active = 0xFFFFFFFF
    bench = await start(dut, fabric)
    rng = random.Random(89)
    errors = []
    bench.offer(Packet(44, words(rng, 3)))
    bench.offer(Packet(44, words(rng, 4)))
    for _ in range(40):
        await bench.step()
    primary = ((44 >> 2) << 2) | (PORT & 3)
    secondary = ((44 >> 4) << 4) | (PORT & 15) ^ 1
    fabric.purged = {(2, primary), (4, secondary)}
    fabric.gen = (fabric.gen + 1) % 4
    if fabric.classify(PORT, 44)[0] != CODE_UNREACHABLE or fabric.select(PORT, 42) != 0:
        errors.append("test setup: pair is not unreachable in the model")
    for _ in range(bench.model.drop(44)):
        bench.expected_status.append((5, 44))
    for _ in range(40):
        await bench.step()
    bench.offer(Packet(44, words(rng, 2)))
    bench.offer(Packet(42, words(rng, 2)))
    for _ in range(40):
        await bench.step()
    bench.receive_ack(42, 0)
    for _ in range(10):
        await bench.step()
    # Both paths of the acknowledgment direction from 9 to this port
    fabric.purged |= {(1, (PORT & ~1) | (9 & 1)), (5, ((PORT >> 5) << 5) | (9 & 31) ^ 1)}
    fabric.gen = (fabric.gen + 1) % 4
    for _ in range(60):
        await bench.step()
    bench.offer(Packet(9, words(rng, 2)))
    if fabric.select(PORT, 9) != 0 or fabric.classify(PORT, 9)[0] != CODE_UNREACHABLE:
        errors.append("test setup: reverse direction")
    for _ in range(40):
        await bench.step()
    fabric.purged = {(4, secondary)}
    fabric.gen = (fabric.gen + 1) % 4
    for _ in range(5):
        await bench.step()
    bench.offer(Packet(44, words(rng, 2)))
    for _ in range(40):
        await bench.step()
    bench.receive_ack(44, 2)
    await bench.drain()
    codes = [(code, dest) for _, code, dest in bench.statuses]
    if codes.count((5, 44)) != 2 or (2, 44) not in codes or (2, 9) not in codes:
        errors.append(f"status reports {codes}")
    errors += bench.final_errors()
    report(dut, errors, "purged_link_both_paths")


@cocotb.test()
async def purged_link_multicast_branch(dut):
    """A member behind a purged link gets a copy on its secondary path, the others the tree."""
    fabric = multicast_fabric()
    fabric.stagem_enable = fabric.stagem_active = 1 << (PORT >> 1)
    fabric.purged = {(1, (44 & ~1) | (PORT & 1))}
    bench = await start(dut, fabric)
    rng = random.Random(97)
    errors = []
    if fabric.select(PORT, 44) != 1 or any(fabric.select(PORT, m) != 0 for m in (40, 42, 46)):
        errors.append("test setup: paths")
    bench.check_data = False
    bench.token_grant = 1
    payload = words(rng, 5)
    bench.ingress.append(Packet(40, payload, tuser=0b010110))
    for _ in range(80):
        await bench.step()
    worms = split_worms(bench.data_log)
    trees = [w for w in worms if Header.unpack(w[0].data).bcast != 0]
    copies = [w for w in worms if Header.unpack(w[0].data).bcast == 0]
    if len(trees) != 1:
        errors.append(f"{len(trees)} tree worms, expected 1")
        number = 0
    else:
        number = Header.unpack(trees[0][0].data).seq
    if len(copies) != 1:
        errors.append(f"{len(copies)} unicast copies, expected one to 44")
    errors += check_copy(copies[0] if copies else None, payload, 44, 1, number, fabric.gen)
    await answer(bench, MEMBERS, number)
    await bench.drain()
    if not bench._value(dut.tx_part_idle_o):
        errors.append("tx_part_idle_o low after every member answered")
    errors += bench.errors + bench.receiver.errors
    report(dut, errors, "purged_link_multicast_branch")
