"""Directed smoke tests of uk_ni_tx against a link partner and expected values from the spec."""

import os
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

NUM_PORTS = int(os.environ.get("NI_TX_PORTS", "64"))
LOG_PORTS = NUM_PORTS.bit_length() - 1
PORT = 5
DATA_DEPTH = 4
ACK_DEPTH = 2
NUM_LABELS = 8
LATENCY_LIMIT = 2  # first beat accepted to head on the injection link

STATUS_OUTSIDE = 1
STATUS_UNREACHABLE = 2
STATUS_OVERLENGTH = 3
STATUS_UNDELIVERABLE = 4

MCAST_COPY_MARK = 0x40  # top sequence bit of a multicast copy in the unicast space


# FLIT AND HEADER
def odd_parity(value):
    return 1 ^ (bin(value).count("1") & 1)


def unpack_flit(value):
    flit = {
        "valid": (value >> 38) & 1,
        "vc": (value >> 37) & 1,
        "head": (value >> 36) & 1,
        "tail": (value >> 35) & 1,
        "poison": (value >> 34) & 1,
        "fparity": (value >> 33) & 1,
        "data": (value >> 1) & 0xFFFFFFFF,
        "dparity": value & 1,
    }
    return flit


def header_fields(word):
    return {
        "type": (word >> 31) & 1,
        "space": (word >> 30) & 1,
        "dest": (word >> 24) & 0x3F,
        "source": (word >> 18) & 0x3F,
        "bcast": (word >> 12) & 0x3F,
        "path": (word >> 11) & 1,
        "retransmit": (word >> 10) & 1,
        "resync": (word >> 9) & 1,
        "seq": (word >> 2) & 0x7F,
        "gen": word & 3,
    }


def crc32_words(words):
    data = b"".join(w.to_bytes(4, "little") for w in words)
    return zlib.crc32(data) & 0xFFFFFFFF


def crc6(message, width=26):
    crc = 0
    for bit in range(width - 1, -1, -1):
        feedback = ((message >> bit) & 1) ^ ((crc >> 5) & 1)
        crc = (crc << 1) & 0x3F
        if feedback:
            crc ^= 0x03
    return crc


# PATH SELECTION, WRITTEN FROM THE ROUTING SECTION
def path_links(source, dest, secondary):
    links = {}
    for stage in range(1, LOG_PORTS + 1):
        low = (1 << stage) - 1
        link = (dest & ~low & (NUM_PORTS - 1)) | (source & low)
        links[stage] = link ^ 1 if secondary else link
    return links


def label_covers(label, stage, link):
    valid, box, lstage, llink = label
    if not valid or lstage != stage:
        return False
    care = NUM_PORTS - 1
    if box:
        care &= ~(1 << (0 if lstage == LOG_PORTS else lstage))
    return ((llink ^ link) & care) == 0


def choose_path(source, dest, labels, stagem_enable, stage0_bypass):
    """Returns (path bit, available)."""

    def clean(secondary):
        links = path_links(source, dest, secondary)
        return not any(label_covers(lb, s, l) for lb in labels for s, l in links.items())

    def usable(secondary):
        if not (stage0_bypass >> (dest >> 1)) & 1:
            return True
        bit0 = (source & 1) ^ (1 if secondary else 0)
        return bit0 == (dest & 1)

    if clean(False) and usable(False):
        return 0, True
    exists = (stagem_enable >> (source >> 1)) & 1
    if exists and clean(True) and usable(True):
        return 1, True
    return 1, False


def pair_state(source, dest, labels, stagem_enable, stagem_active, stage0_bypass):
    """'send' with the path bit, 'wait' for a stage-m box, or 'refuse' for a pair.

    A direction whose only clean path exchanges in an enabled box that the fabric does not
    report active yet waits. The pair needs both directions.
    """

    def direction(a, b):
        path, available = choose_path(a, b, labels, stagem_enable & stagem_active, stage0_bypass)
        if available:
            return "ok", path
        path, available = choose_path(a, b, labels, stagem_enable, stage0_bypass)
        return ("wait", 1) if available else ("cut", None)

    forward, path = direction(source, dest)
    reverse, _ = direction(dest, source)
    if forward == "ok" and reverse == "ok":
        return "send", path
    if "cut" in (forward, reverse):
        return "refuse", None
    return "wait", None


# TESTBENCH
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.packets = []  # pending ingress packets: dict(dest, tuser, words)
        self.beat_index = 0
        self.first_accept = {}  # packet number -> cycle of first accepted beat
        self.last_accept = {}
        self.sent_packets = 0
        self.link_log = []  # (cycle, flit)
        self.worms = {0: [], 1: []}
        self.open_worm = {0: None, 1: None}
        self.fifo = {0: [], 1: []}
        self.credit_next = [0, 0]
        self.drain_probability = 1.0
        self.lose_credits = 0
        self.status = []
        self.ack_requests = []
        self.acks_injected = []
        self.ack_rcv_queue = []
        self.ack_due = []  # (cycle, word) acknowledgments held back by the test
        self.errors = []
        self.tready_high_while_closed = 0
        self.labels = []
        self.stagem_enable = 0
        self.stage0_bypass = 0
        self.stagem_active = 0
        self.token_log = []  # (cycle, request, release)
        self.grant_delay = 3
        self.request_cycles = 0
        self.event_cycles = []  # cycles with any injection link event bit
        self.event_words = []
        self.stale = []  # previous-generation bit per cycle
        self.inputs = None  # fault inputs per cycle, when a test asks for them

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        dut.port_index_i.value = PORT
        dut.accept_enable_i.value = 0
        dut.tile_tx_tvalid_i.value = 0
        dut.tile_tx_tdata_i.value = 0
        dut.tile_tx_tlast_i.value = 0
        dut.tile_tx_tdest_i.value = 0
        dut.tile_tx_tuser_i.value = 0
        dut.fabric_tx_rsp_i.value = 0b001100  # both receiver FIFOs empty
        dut.fabric_tx_hold_i.value = 0
        dut.fabric_tx_resync_i.value = 0
        dut.rx_tx_ack_rcv_valid_i.value = 0
        dut.rx_tx_ack_rcv_i.value = 0
        dut.rx_tx_ack_req_valid_i.value = 0
        dut.rx_tx_ack_req_i.value = 0
        dut.part_tx_free_mask_i.value = (NUM_PORTS - 1) & 0x3F
        dut.part_tx_hold_i.value = 0
        dut.part_tx_token_grant_i.value = 0
        dut.fault_tx_labels_i.value = 0
        dut.fault_tx_stagem_enable_i.value = 0
        dut.fault_tx_stage0_bypass_i.value = 0
        dut.fault_tx_purged_i.value = 0
        dut.fabric_tx_stagem_active_i.value = 0
        dut.fault_tx_gen_i.value = 0
        self.set_cfg()
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.tx_tile_tready_o.value):
            self.errors.append("tready high with accept_enable low")
        await FallingEdge(dut.clk_i)
        dut.accept_enable_i.value = 1
        self.loop = cocotb.start_soon(self.run())

    def set_cfg(self, watchdog=0, timeout=0, retry=0):
        value = (watchdog << 44) | (timeout << 28) | (retry << 24)
        self.dut.csr_tx_cfg_i.value = value

    def set_labels(self, labels):
        self.labels = labels
        value = 0
        for index, (valid, box, stage, link) in enumerate(labels):
            word = (valid << 10) | (box << 9) | (stage << 6) | link
            value |= word << (11 * index)
        self.dut.fault_tx_labels_i.value = value

    def set_stages(self, stagem_enable=0, stage0_bypass=0, stagem_active=None):
        self.stagem_enable = stagem_enable
        self.stage0_bypass = stage0_bypass
        self.stagem_active = stagem_enable if stagem_active is None else stagem_active
        self.dut.fault_tx_stagem_enable_i.value = stagem_enable
        self.dut.fabric_tx_stagem_active_i.value = self.stagem_active
        self.dut.fault_tx_stage0_bypass_i.value = stage0_bypass

    def send(self, dest, words, tuser=0):
        self.packets.append({"dest": dest, "tuser": tuser, "words": list(words)})

    def ack(self, source, seq, gen=0, space=0, nack=0):
        self.ack_rcv_queue.append((source << 11) | (space << 10) | (nack << 9) | (seq << 2) | gen)

    def request_ack(self, dest, seq, gen=0, space=0, nack=0):
        self.ack_requests.append((dest, space, nack, seq, gen))

    async def run(self):
        dut = self.dut
        while True:
            # drive this cycle's inputs
            if self.packets:
                packet = self.packets[0]
                dut.tile_tx_tvalid_i.value = 1
                dut.tile_tx_tdata_i.value = packet["words"][self.beat_index]
                dut.tile_tx_tlast_i.value = int(self.beat_index == len(packet["words"]) - 1)
                dut.tile_tx_tdest_i.value = packet["dest"] if self.beat_index == 0 else 0x2A
                dut.tile_tx_tuser_i.value = packet["tuser"] if self.beat_index == 0 else 0x15
            else:
                dut.tile_tx_tvalid_i.value = 0
            credit = self.credit_next[0] | (self.credit_next[1] << 1)
            empty = int(not self.fifo[0]) | (int(not self.fifo[1]) << 1)
            dut.fabric_tx_rsp_i.value = (credit << 4) | (empty << 2)
            while self.ack_due and self.ack_due[0][0] <= self.cycle:
                self.ack_rcv_queue.append(self.ack_due.pop(0)[1])
            if self.ack_rcv_queue:
                dut.rx_tx_ack_rcv_valid_i.value = 1
                dut.rx_tx_ack_rcv_i.value = self.ack_rcv_queue.pop(0)
            else:
                dut.rx_tx_ack_rcv_valid_i.value = 0
            if self.ack_requests:
                dest, space, nack, seq, gen = self.ack_requests[0]
                dut.rx_tx_ack_req_valid_i.value = 1
                dut.rx_tx_ack_req_i.value = (dest << 11) | (space << 10) | (nack << 9) | (seq << 2) | gen
            else:
                dut.rx_tx_ack_req_valid_i.value = 0

            dut.part_tx_token_grant_i.value = int(self.request_cycles >= self.grant_delay)
            await ReadOnly()
            self.sample()
            await FallingEdge(dut.clk_i)
            self.cycle += 1

    def sample(self):
        dut = self.dut
        # ingress handshake
        if self.packets and int(dut.tx_tile_tready_o.value):
            if self.beat_index == 0:
                self.first_accept[self.sent_packets] = self.cycle
            self.beat_index += 1
            if self.beat_index == len(self.packets[0]["words"]):
                self.last_accept[self.sent_packets] = self.cycle
                self.packets.pop(0)
                self.beat_index = 0
                self.sent_packets += 1
        if self.ack_requests and int(dut.tx_rx_ack_req_ready_o.value):
            self.ack_requests.pop(0)
        request = int(dut.tx_part_token_request_o.value)
        release = int(dut.tx_part_token_release_o.value)
        if request or release:
            self.token_log.append((self.cycle, request, release))
        self.request_cycles = self.request_cycles + 1 if request else 0
        event = int(dut.tx_fault_event_o.value)
        if event:
            self.event_cycles.append(self.cycle)
            self.event_words.append(event)
        self.stale.append(int(dut.tx_fault_stale_o.value))
        if self.inputs is not None:
            labels = int(dut.fault_tx_labels_i.value)
            decoded = [((labels >> (11 * i + 10)) & 1, (labels >> (11 * i + 9)) & 1,
                        (labels >> (11 * i + 6)) & 7, (labels >> (11 * i)) & 0x3F)
                       for i in range(NUM_LABELS)]
            self.inputs[self.cycle] = (decoded, int(dut.fault_tx_stagem_enable_i.value),
                                       int(dut.fabric_tx_stagem_active_i.value),
                                       int(dut.fault_tx_gen_i.value))
        if int(dut.tx_tile_status_valid_o.value):
            self.status.append(
                (self.cycle, int(dut.tx_tile_status_code_o.value), int(dut.tx_tile_status_dest_o.value))
            )
        # link partner: returns credits one cycle after a pop
        self.credit_next = [0, 0]
        for vc in (0, 1):
            if self.fifo[vc] and random.random() < self.drain_probability:
                self.fifo[vc].pop(0)
                if vc == 0 and self.lose_credits:
                    self.lose_credits -= 1
                else:
                    self.credit_next[vc] = 1
        flit = unpack_flit(int(dut.tx_fabric_flit_o.value))
        if not flit["valid"]:
            if int(dut.tx_fabric_flit_o.value) != 0:
                self.errors.append(f"cycle {self.cycle}: idle flit not all zero")
            return
        if flit["fparity"] != 1 ^ (flit["vc"] ^ flit["head"] ^ flit["tail"] ^ flit["poison"]):
            self.errors.append(f"cycle {self.cycle}: framing parity")
        if flit["dparity"] != odd_parity(flit["data"]):
            self.errors.append(f"cycle {self.cycle}: data parity")
        vc = flit["vc"]
        depth = DATA_DEPTH if vc == 0 else ACK_DEPTH
        if len(self.fifo[vc]) >= depth:
            self.errors.append(f"cycle {self.cycle}: flit sent without credit on VC {vc}")
        self.fifo[vc].append(flit)
        self.link_log.append((self.cycle, flit))
        if flit["head"]:
            if self.open_worm[vc] is not None:
                self.errors.append(f"cycle {self.cycle}: head inside an open worm on VC {vc}")
            self.open_worm[vc] = {"start": self.cycle, "flits": []}
        if self.open_worm[vc] is None:
            if flit["tail"] and flit["poison"] and not flit["head"]:
                self.worms[vc].append({"start": self.cycle, "flits": [flit], "stray": True})
            else:
                self.errors.append(f"cycle {self.cycle}: body without head on VC {vc}")
            return
        self.open_worm[vc]["flits"].append(flit)
        if flit["tail"]:
            self.worms[vc].append(self.open_worm[vc])
            self.open_worm[vc] = None

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)

    async def wait_idle(self, limit=2000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if not self.packets and all(w is None for w in self.open_worm.values()):
                await self.wait(8)
                return
        raise AssertionError("cycle watchdog: ingress did not drain")

    def check_errors(self):
        assert not self.errors, "\n".join(self.errors[:10])


def check_data_worm(
    worm, dest, words, seq, retransmit=0, gen=0, resync=0, path=None, space=0, bcast=0
):
    flits = worm["flits"]
    assert len(flits) == len(words) + 2, f"worm length {len(flits)} for {len(words)} words"
    head = header_fields(flits[0]["data"])
    assert flits[0]["head"] and not flits[0]["tail"]
    assert head["type"] == 0 and head["space"] == space, head
    assert head["dest"] == dest and head["source"] == PORT, head
    assert head["bcast"] == bcast, head
    assert head["seq"] == seq, f"seq {head['seq']} expected {seq}"
    assert head["retransmit"] == retransmit, head
    assert head["resync"] == resync, head
    assert head["gen"] == gen, head
    if path is not None:
        assert head["path"] == path, head
    payload = [f["data"] for f in flits[1:-1]]
    assert payload == list(words)
    assert all(not f["head"] and not f["tail"] and not f["poison"] for f in flits[1:-1])
    tail = flits[-1]
    assert tail["tail"] and not tail["poison"]
    assert tail["data"] == crc32_words([flits[0]["data"]] + list(words)), "CRC-32 mismatch"


def random_words(count):
    return [random.getrandbits(32) for _ in range(count)]


@cocotb.test()
async def zero_load_unicast(dut):
    random.seed(1)
    bench = Bench(dut)
    await bench.start()
    words = random_words(4)
    bench.send(9, words)
    await bench.wait_idle()
    assert len(bench.worms[0]) == 1
    worm = bench.worms[0][0]
    latency = worm["start"] - bench.first_accept[0]
    assert latency <= LATENCY_LIMIT, f"head {latency} cycles after the first beat"
    path, _ = choose_path(PORT, 9, [], 0, 0)
    check_data_worm(worm, 9, words, seq=0, path=path)
    # back-to-back payload, one flit per cycle
    cycles = [c for c, f in bench.link_log if f["vc"] == 0]
    assert cycles == list(range(cycles[0], cycles[0] + len(words) + 2))

    bench.ack(9, 0)  # frees the first slot, the next four fill all four
    bench.send(9, words[:1])
    bench.send(17, words[:2])
    bench.send(9, words)
    await bench.wait_idle()
    long_words = random_words(16)
    bench.send(3, long_words)
    await bench.wait_idle()
    # with credits to spare the ingress takes one beat per cycle
    assert bench.last_accept[4] - bench.first_accept[4] == 15, "gap in a 16-beat packet"
    check_data_worm(bench.worms[0][4], 3, long_words, seq=0)
    check_data_worm(bench.worms[0][1], 9, words[:1], seq=1)
    check_data_worm(bench.worms[0][2], 17, words[:2], seq=0)
    check_data_worm(bench.worms[0][3], 9, words, seq=2)
    bench.check_errors()


@cocotb.test()
async def window_and_acks(dut):
    random.seed(2)
    bench = Bench(dut)
    await bench.start()
    for index in range(6):
        bench.send(20, random_words(3 + index))
    await bench.wait(150)
    assert len(bench.worms[0]) == 4, f"{len(bench.worms[0])} packets sent with no acknowledgment"
    assert int(dut.tx_part_idle_o.value) == 0
    bench.ack(20, 1)  # frees seq 0 and 1
    await bench.wait(100)
    assert len(bench.worms[0]) == 6
    for index, worm in enumerate(bench.worms[0]):
        assert header_fields(worm["flits"][0]["data"])["seq"] == index
    bench.ack(20, 7, gen=1)  # other generation, dropped
    await bench.wait(20)
    assert int(dut.tx_part_idle_o.value) == 0
    bench.ack(20, 5)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1
    bench.check_errors()


@cocotb.test()
async def streaming_with_backpressure(dut):
    random.seed(3)
    bench = Bench(dut)
    await bench.start()
    bench.drain_probability = 0.6
    expected = {}
    next_seq = {}
    acked = {}
    for _ in range(60):
        dest = random.randrange(NUM_PORTS)
        words = random_words(random.randint(1, 16))
        bench.send(dest, words)
        seq = next_seq.get(dest, 0)
        next_seq[dest] = (seq + 1) % 16
        expected.setdefault(dest, []).append((seq, words))
    seen = 0
    for _ in range(6000):
        await FallingEdge(dut.clk_i)
        while seen < len(bench.worms[0]):
            worm = bench.worms[0][seen]
            head = header_fields(worm["flits"][0]["data"])
            acked.setdefault(head["dest"], []).append(worm)
            bench.ack(head["dest"], head["seq"])
            seen += 1
        if not bench.packets and seen == 60:
            break
    assert seen == 60, f"{seen} of 60 packets sent"
    for dest, worms in acked.items():
        assert len(worms) == len(expected[dest])
        for worm, (seq, words) in zip(worms, expected[dest]):
            check_data_worm(worm, dest, words, seq=seq)
    bench.check_errors()


@cocotb.test()
async def refusals(dut):
    random.seed(4)
    bench = Bench(dut)
    await bench.start()
    dut.part_tx_free_mask_i.value = 0b000111  # ports 0..7
    bench.send(12, random_words(5))
    # a stage-2 link label on the primary path of 5 -> 3, stage m bypassed, so no secondary
    label = (1, 0, 2, path_links(PORT, 3, False)[2])
    bench.set_labels([label])
    assert not choose_path(PORT, 3, [label], 0, 0)[1]
    bench.send(3, random_words(2))
    good = random_words(3)
    bench.send(6, good)
    await bench.wait_idle()
    await bench.wait(5)
    codes = [(code, dest) for _, code, dest in bench.status]
    assert codes == [(STATUS_OUTSIDE, 12), (STATUS_UNREACHABLE, 3)], codes
    assert len(bench.worms[0]) == 1
    check_data_worm(bench.worms[0][0], 6, good, seq=0)
    bench.check_errors()


@cocotb.test()
async def secondary_path(dut):
    random.seed(5)
    bench = Bench(dut)
    await bench.start()
    bench.set_stages(stagem_enable=(1 << (NUM_PORTS // 2)) - 1)
    label = (1, 0, 3, path_links(PORT, 40, False)[3])
    bench.set_labels([label])
    path, available = choose_path(PORT, 40, [label], bench.stagem_enable, 0)
    assert available and path == 1
    words = random_words(2)
    bench.send(40, words)
    bench.send(41, words)
    await bench.wait_idle()
    check_data_worm(bench.worms[0][0], 40, words, seq=0, path=1)
    expected_path, _ = choose_path(PORT, 41, [label], bench.stagem_enable, 0)
    check_data_worm(bench.worms[0][1], 41, words, seq=0, path=expected_path)
    bench.check_errors()


@cocotb.test()
async def overlength_abort(dut):
    random.seed(6)
    bench = Bench(dut)
    await bench.start()
    bench.send(30, random_words(20))
    good = random_words(2)
    bench.send(30, good)
    await bench.wait_idle()
    await bench.wait(5)
    assert [(c, d) for _, c, d in bench.status] == [(STATUS_OVERLENGTH, 30)]
    aborted = bench.worms[0][0]["flits"]
    assert len(aborted) == 18 and aborted[-1]["tail"] and aborted[-1]["poison"]
    check_data_worm(bench.worms[0][1], 30, good, seq=0)
    bench.check_errors()


@cocotb.test()
async def timeout_resend(dut):
    random.seed(7)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(timeout=60)
    first = random_words(3)
    second = random_words(5)
    bench.send(11, first)
    bench.send(11, second)
    await bench.wait(120)
    worms = bench.worms[0]
    assert len(worms) >= 4, len(worms)
    check_data_worm(worms[0], 11, first, seq=0)
    check_data_worm(worms[1], 11, second, seq=1)
    check_data_worm(worms[2], 11, first, seq=0, retransmit=1)
    check_data_worm(worms[3], 11, second, seq=1, retransmit=1)
    bench.ack(11, 1)
    await bench.wait(5)
    count = len(bench.worms[0])
    await bench.wait(200)
    assert len(bench.worms[0]) == count, "resent after acknowledgment"
    bench.check_errors()


@cocotb.test()
async def generation_change(dut):
    random.seed(8)
    bench = Bench(dut)
    await bench.start()
    payloads = [random_words(4) for _ in range(3)]
    for dest, words in zip((2, 33, 2), payloads):
        bench.send(dest, words)
    await bench.wait_idle()
    dut.fault_tx_gen_i.value = 1
    await bench.wait(60)
    worms = bench.worms[0]
    assert len(worms) == 6, len(worms)
    for worm, dest, words, seq in zip(worms[3:], (2, 33, 2), payloads, (0, 0, 1)):
        check_data_worm(worm, dest, words, seq=seq, retransmit=1, gen=1)
    bench.check_errors()


@cocotb.test()
async def retry_limit(dut):
    random.seed(9)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(timeout=40, retry=2)
    words = random_words(2)
    bench.send(50, words)
    await bench.wait(200)
    assert [(c, d) for _, c, d in bench.status] == [(STATUS_UNDELIVERABLE, 50)], bench.status
    assert len(bench.worms[0]) == 3
    bench.set_cfg()
    bench.send(50, words)
    await bench.wait_idle()
    # the dropped packet used number 0, so the next one carries number 1 and resync
    check_data_worm(bench.worms[0][-1], 50, words, seq=1, resync=1)
    bench.check_errors()


@cocotb.test()
async def retry_count_own_expiry(dut):
    random.seed(36)
    bench = Bench(dut)
    await bench.start()
    # Only expiries of a packet's own timer count. B is resent with A, after A's drop and on
    # its own expiry, and only the last of these counts towards the limit of one.
    bench.set_cfg(timeout=40, retry=1)
    first, second = random_words(2), random_words(3)
    bench.send(50, first)
    bench.send(50, second)
    await bench.wait(400)
    assert [(c, d) for _, c, d in bench.status] == [(STATUS_UNDELIVERABLE, 50)] * 2, bench.status
    heads = data_heads(bench, 50)
    copies_a = [worm for worm, head in heads if head["seq"] == 0]
    copies_b = [worm for worm, head in heads if head["seq"] == 1]
    assert len(copies_a) == 2 and len(copies_b) == 4, (len(copies_a), len(copies_b))
    check_data_worm(copies_a[1], 50, first, seq=0, retransmit=1)
    check_data_worm(copies_b[1], 50, second, seq=1, retransmit=1)
    assert copies_a[1]["start"] < copies_b[1]["start"], "go-back-N resend out of order"
    for worm in copies_b[2:]:
        check_data_worm(worm, 50, second, seq=1, retransmit=1, resync=1)

    # A resend at a generation change does not count either
    bench.status.clear()
    bench.set_cfg()
    words = random_words(2)
    bench.send(33, words)
    await bench.wait(20)
    bench.set_cfg(timeout=40, retry=1)
    dut.fault_tx_gen_i.value = 1
    await bench.wait(300)
    worms = data_heads(bench, 33)
    assert len(worms) == 3, len(worms)
    for worm, _ in worms[1:]:
        check_data_worm(worm, 33, words, seq=0, retransmit=1, gen=1)
    assert [(c, d) for _, c, d in bench.status] == [(STATUS_UNDELIVERABLE, 33)], bench.status
    bench.check_errors()


@cocotb.test()
async def ack_injection(dut):
    random.seed(10)
    bench = Bench(dut)
    await bench.start()
    bench.send(44, random_words(16))
    await bench.wait(4)
    requests = [(44, 0, 0, 3, 0), (7, 1, 1, 100, 2), (62, 0, 0, 15, 1)]
    for request in requests:
        bench.request_ack(request[0], request[3], gen=request[4], space=request[1], nack=request[2])
    await bench.wait_idle()
    acks = bench.worms[1]
    assert len(acks) == 3
    for worm, (dest, space, nack, seq, gen) in zip(acks, requests):
        flit = worm["flits"][0]
        assert flit["head"] and flit["tail"] and not flit["poison"] and len(worm["flits"]) == 1
        head = header_fields(flit["data"])
        path, _ = choose_path(PORT, dest, [], 0, 0)
        assert head["type"] == 1 and head["space"] == space and head["dest"] == dest
        assert head["source"] == PORT and head["retransmit"] == nack and head["seq"] == seq
        assert head["gen"] == gen and head["path"] == path
        word = flit["data"]
        message = ((word >> 18) << 12) | (word & 0xFFF)
        assert head["bcast"] == crc6(message), "CRC-6 mismatch"
    # every acknowledgment leaves while the data worm is still open
    data_cycles = [c for c, f in bench.link_log if f["vc"] == 0]
    ack_cycles = [c for c, f in bench.link_log if f["vc"] == 1]
    assert max(ack_cycles) < max(data_cycles)
    check_data_worm(bench.worms[0][0], 44, [f["data"] for f in bench.worms[0][0]["flits"][1:-1]], seq=0)
    bench.check_errors()


@cocotb.test()
async def hold_at_boundary(dut):
    random.seed(11)
    bench = Bench(dut)
    await bench.start()
    dut.part_tx_hold_i.value = 1
    bench.send(3, random_words(2))
    await bench.wait(20)
    assert bench.sent_packets == 0 and not bench.worms[0]
    dut.part_tx_hold_i.value = 0
    await bench.wait_idle()
    assert len(bench.worms[0]) == 1
    dut.fabric_tx_hold_i.value = 1
    bench.send(3, random_words(2))
    await bench.wait(20)
    assert len(bench.worms[0]) == 1
    dut.fabric_tx_hold_i.value = 0
    await bench.wait_idle()
    assert len(bench.worms[0]) == 2
    bench.check_errors()


# MULTICAST
def members_of(dest, bcast):
    return [q for q in range(NUM_PORTS) if ((q ^ dest) & ~bcast & 0x3F) == 0]


def unicast_needs_copy(member, labels, stagem_enable, stage0_bypass):
    """A member gets a unicast copy when its own path is not the primary path."""
    path, available = choose_path(PORT, member, labels, stagem_enable, stage0_bypass)
    return available and path == 1


@cocotb.test()
async def multicast_tree(dut):
    random.seed(12)
    bench = Bench(dut)
    await bench.start()
    words = random_words(5)
    bench.send(8, words, tuser=0b000110)
    await bench.wait_idle()
    assert len(bench.worms[0]) == 1
    tree = bench.worms[0][0]
    check_data_worm(tree, 8, words, seq=0, space=1, bcast=0b000110, path=0)
    requests = [c for c, req, _ in bench.token_log if req]
    releases = [c for c, _, rel in bench.token_log if rel]
    tail_cycle = tree["start"] + len(words) + 1
    assert requests and requests[0] < tree["start"], "token not requested before the head"
    assert releases == [tail_cycle], (releases, tail_cycle)
    assert max(requests) == tail_cycle - 1, "request not held until the tail"
    assert int(dut.tx_part_idle_o.value) == 0
    for member in members_of(8, 0b000110):
        bench.ack(member, 0, space=1)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1
    # every member now holds 0, so the next number differs
    bench.send(8, words, tuser=0b000110)
    await bench.wait_idle()
    second = header_fields(bench.worms[0][1]["flits"][0]["data"])
    assert second["seq"] != 0
    bench.check_errors()


@cocotb.test()
async def multicast_copies(dut):
    random.seed(13)
    bench = Bench(dut)
    await bench.start()
    bench.set_stages(stagem_enable=(1 << (NUM_PORTS // 2)) - 1)
    label = (1, 0, 2, path_links(PORT, 12, False)[2])
    bench.set_labels([label])
    members = members_of(8, 0b000110)
    copies = [q for q in members if unicast_needs_copy(q, [label], bench.stagem_enable, 0)]
    assert copies, "label misses every member"
    words = random_words(7)
    bench.send(8, words, tuser=0b000110)
    await bench.wait(150)
    worms = bench.worms[0]
    assert len(worms) == 1 + len(copies), len(worms)
    check_data_worm(worms[0], 8, words, seq=0, space=1, bcast=0b000110, path=0)
    for worm, member in zip(worms[1:], copies):
        path, _ = choose_path(PORT, member, [label], bench.stagem_enable, 0)
        check_data_worm(worm, member, words, seq=0, space=1, path=path)
    bench.check_errors()


@cocotb.test()
async def multicast_bypass_rule(dut):
    random.seed(14)
    bench = Bench(dut)
    await bench.start()
    # source 5 is odd, members 8 and 12 are even and bit 0 is not broadcast
    bypass = 1 << (12 >> 1)
    bench.set_stages(stagem_enable=(1 << (NUM_PORTS // 2)) - 1, stage0_bypass=bypass)
    members = members_of(8, 0b000100)
    words = random_words(3)
    bench.send(8, words, tuser=0b000100)
    await bench.wait(120)
    worms = bench.worms[0]
    assert len(worms) == len(members), len(worms)
    assert not bench.token_log, "token taken with no tree"
    for worm, member in zip(worms, members):
        path, _ = choose_path(PORT, member, [], bench.stagem_enable, bypass)
        check_data_worm(worm, member, words, seq=0, space=1, path=path)
    bench.check_errors()


@cocotb.test()
async def multicast_resend_and_order(dut):
    random.seed(15)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(timeout=80)
    uni = random_words(2)
    bench.send(10, uni)  # unicast to a future member
    words = random_words(4)
    bench.send(8, words, tuser=0b000010)  # members 8 and 10
    bench.send(8, uni)  # unicast to a member waits for the multicast
    await bench.wait(40)
    assert len(bench.worms[0]) == 1, "multicast started with a unicast to a member in flight"
    bench.ack(10, 0)
    await bench.wait(30)
    assert len(bench.worms[0]) == 2
    check_data_worm(bench.worms[0][1], 8, words, seq=0, space=1, bcast=0b000010, path=0)
    bench.ack(8, 0, space=1)
    await bench.wait(110)
    worms = bench.worms[0]
    assert len(worms) >= 3
    check_data_worm(worms[2], 10, words, seq=0, space=1, retransmit=1)
    bench.ack(10, 0, space=1)
    await bench.wait_idle()
    await bench.wait(10)
    check_data_worm(bench.worms[0][-1], 8, uni, seq=0)
    bench.check_errors()


@cocotb.test()
async def go_back_n(dut):
    random.seed(16)
    bench = Bench(dut)
    await bench.start()
    timeout = 100
    bench.set_cfg(timeout=timeout)
    first = random_words(2)
    second = random_words(2)
    bench.send(11, first)
    await bench.wait(50)
    bench.send(11, second)
    await bench.wait(80)
    # the first expiry resends both, well before the second packet's own timer runs out
    worms = bench.worms[0]
    assert len(worms) == 4, len(worms)
    check_data_worm(worms[2], 11, first, seq=0, retransmit=1)
    check_data_worm(worms[3], 11, second, seq=1, retransmit=1)
    assert worms[3]["start"] < worms[1]["start"] + timeout
    bench.check_errors()


@cocotb.test()
async def watchdog_reload(dut):
    random.seed(17)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(watchdog=20)
    bench.lose_credits = 2
    words = random_words(3)
    bench.send(9, words)
    await bench.wait(60)
    # two lost credits cost one expiry, a counter reload and one aborted tail on the data VC
    stray = [w for w in bench.worms[0] if w.get("stray")]
    assert len(stray) == 1, bench.worms[0]
    flit = stray[0]["flits"][0]
    assert flit["tail"] and flit["poison"] and not flit["head"] and flit["vc"] == 0
    assert int(dut.u_link.credit_q.value) & 0x7 == DATA_DEPTH
    bench.send(9, random_words(16))
    await bench.wait_idle()
    check_data_worm(bench.worms[0][0], 9, words, seq=0)
    bench.check_errors()


@cocotb.test()
async def link_resync(dut):
    random.seed(18)
    bench = Bench(dut)
    await bench.start()
    dut.fabric_tx_resync_i.value = 1
    words = random_words(6)
    bench.send(21, words)
    await bench.wait(15)
    assert not bench.link_log, "flit sent during resync"
    dut.fabric_tx_resync_i.value = 0
    await bench.wait_idle()
    check_data_worm(bench.worms[0][0], 21, words, seq=0)
    bench.check_errors()


def buffer_word(dut, slot, word):
    return dut.u_send.u_buffer.u_ram.storage_q[slot * 16 + word]


@cocotb.test()
async def buffer_errors(dut):
    random.seed(19)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(timeout=60)
    words = random_words(4)
    bench.send(13, words)
    await bench.wait(20)
    slot = 0  # first slot handed out after reset
    entry = buffer_word(dut, slot, 1)
    entry.value = int(entry.value) ^ (1 << 7)  # one flipped bit is corrected
    await bench.wait(60)
    check_data_worm(bench.worms[0][1], 13, words, seq=0, retransmit=1)
    entry = buffer_word(dut, slot, 2)
    entry.value = int(entry.value) ^ 0b11  # two flipped bits cannot be corrected
    await bench.wait(100)
    assert [(c, d) for _, c, d in bench.status] == [(6, 13)], bench.status
    aborted = bench.worms[0][2]["flits"]
    assert aborted[-1]["tail"] and aborted[-1]["poison"] and len(aborted) == 4
    assert int(dut.tx_part_idle_o.value) == 1
    bench.set_cfg()
    bench.send(13, words)
    await bench.wait_idle()
    check_data_worm(bench.worms[0][-1], 13, words, seq=1, resync=1)
    bench.check_errors()


@cocotb.test()
async def unreachable_after_fault(dut):
    random.seed(20)
    bench = Bench(dut)
    await bench.start()
    words = random_words(3)
    bench.send(36, words)
    await bench.wait_idle()
    label = (1, 0, 4, path_links(PORT, 36, False)[4])
    assert not choose_path(PORT, 36, [label], 0, 0)[1]
    bench.set_labels([label])
    dut.fault_tx_gen_i.value = 2
    await bench.wait(20)
    assert [(c, d) for _, c, d in bench.status] == [(5, 36)], bench.status
    assert len(bench.worms[0]) == 1
    bench.send(36, words)
    await bench.wait_idle()
    assert [(c, d) for _, c, d in bench.status][-1] == (STATUS_UNREACHABLE, 36)
    bench.set_labels([])
    bench.send(36, words)
    await bench.wait_idle()
    check_data_worm(bench.worms[0][-1], 36, words, seq=1, resync=1, gen=2)
    bench.check_errors()


@cocotb.test()
async def multicast_member_unreachable(dut):
    random.seed(21)
    bench = Bench(dut)
    await bench.start()
    members = members_of(16, 0b000011)
    lost = 18
    label = (1, 0, 1, path_links(PORT, lost, False)[1])
    assert not choose_path(PORT, lost, [label], 0, 0)[1]
    bench.set_labels([label])
    others = [q for q in members if choose_path(PORT, q, [label], 0, 0)[1]]
    assert lost not in others
    words = random_words(2)
    bench.send(16, words, tuser=0b000011)
    await bench.wait(100)
    assert (5, lost) in [(c, d) for _, c, d in bench.status], bench.status
    check_data_worm(bench.worms[0][0], 16, words, seq=0, space=1, bcast=0b000011, path=0)
    for member in others:
        bench.ack(member, 0, space=1)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1
    bench.check_errors()


class GoBackNReceiver:
    """Receiver rules of the end-to-end protocol for one source, unicast space only."""

    def __init__(self, bench, loss, delay):
        self.bench = bench
        self.loss = loss
        self.delay = delay
        self.expected = {}
        self.delivered = {}
        self.seen = 0

    def poll(self, gen):
        worms = self.bench.worms[0]
        while self.seen < len(worms):
            worm = worms[self.seen]
            self.seen += 1
            flits = worm["flits"]
            if worm.get("stray") or flits[-1]["poison"] or len(flits) < 3:
                continue
            head = header_fields(flits[0]["data"])
            words = [f["data"] for f in flits[1:-1]]
            if flits[-1]["data"] != crc32_words([flits[0]["data"]] + words):
                raise AssertionError("CRC-32 mismatch on the link")
            if head["gen"] != gen or head["space"] != 0:
                continue
            dest = head["dest"]
            seq = head["seq"] & 0xF
            expected = self.expected.get(dest, 0)
            duplicate = 1 <= (expected - seq) % 16 <= 4
            if (head["resync"] and not duplicate) or seq == expected:
                self.expected[dest] = (seq + 1) % 16
                self.delivered.setdefault(dest, []).append(words)
            elif not duplicate:
                continue
            if random.random() >= self.loss:
                last = (self.expected[dest] - 1) % 16
                word = (dest << 11) | (last << 2) | gen
                due = self.bench.cycle + random.randint(*self.delay)
                self.bench.ack_due.append((due, word))
                self.bench.ack_due.sort()


@cocotb.test()
async def random_retransmission(dut):
    random.seed(22)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(timeout=120)
    bench.drain_probability = 0.7
    receiver = GoBackNReceiver(bench, loss=0.2, delay=(10, 40))
    dests = [1, 9, 22, 40, 63, PORT]
    sent = {}
    for _ in range(120):
        dest = random.choice(dests)
        words = random_words(random.randint(1, 16))
        bench.send(dest, words)
        sent.setdefault(dest, []).append(words)
    gen = 0
    bumps = {1500, 4000}
    for cycle in range(40000):
        await FallingEdge(dut.clk_i)
        receiver.poll(gen)
        if cycle in bumps:
            gen = (gen + 1) % 4
            dut.fault_tx_gen_i.value = gen
            bench.ack_due.clear()  # acknowledgments of the old generation are dropped anyway
        done = all(len(receiver.delivered.get(d, [])) == len(sent[d]) for d in sent)
        if done and not bench.packets and cycle > max(bumps):
            break
    resent = sum(header_fields(w["flits"][0]["data"])["retransmit"] for w in bench.worms[0])
    dut._log.info("%d worms, %d resends, %d cycles", len(bench.worms[0]), resent, bench.cycle)
    assert resent > 0, "no resend exercised"
    for dest, payloads in sent.items():
        got = receiver.delivered.get(dest, [])
        assert got == payloads, f"destination {dest}: {len(got)} of {len(payloads)} in order"
    await bench.wait(300)
    assert int(dut.tx_part_idle_o.value) == 1, "packets still outstanding"
    assert not bench.status, bench.status
    bench.check_errors()


@cocotb.test()
async def generation_change_in_queue(dut):
    random.seed(23)
    bench = Bench(dut)
    await bench.start()
    dut.fabric_tx_hold_i.value = 1
    words = random_words(3)
    bench.send(27, words)
    await bench.wait(10)
    dut.fault_tx_gen_i.value = 3
    await bench.wait(2)
    dut.fabric_tx_hold_i.value = 0
    await bench.wait_idle()
    await bench.wait(20)
    # the path is chosen again under generation 3, and the packet goes once
    worms = bench.worms[0]
    assert len(worms) == 1, len(worms)
    check_data_worm(worms[0], 27, words, seq=0, gen=3)
    bench.check_errors()


# STAGE-M BOX SWITCHING IN
def data_heads(bench, dest=None):
    heads = []
    for worm in bench.worms[0]:
        if worm.get("stray"):
            continue
        head = header_fields(worm["flits"][0]["data"])
        if dest is None or head["dest"] == dest:
            heads.append((worm, head))
    return heads


def ack_heads(bench):
    return [header_fields(w["flits"][0]["data"]) for w in bench.worms[1]]


@cocotb.test()
async def secondary_waits_for_box(dut):
    random.seed(24)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(timeout=80)
    early = random_words(2)
    bench.send(9, early)
    await bench.wait_idle()

    # A label on the primary path to 40 is committed with the stage-m enables, and the fabric
    # has not yet switched the own box in.
    everything = (1 << (NUM_PORTS // 2)) - 1
    own = 1 << (PORT >> 1)
    label = (1, 0, 3, path_links(PORT, 40, False)[3])
    bench.set_labels([label])
    bench.set_stages(stagem_enable=everything, stagem_active=everything & ~own)
    dut.fault_tx_gen_i.value = 1
    assert pair_state(PORT, 40, [label], everything, everything & ~own, 0) == ("wait", None)
    assert pair_state(PORT, 9, [label], everything, everything & ~own, 0) == ("send", 0)
    assert pair_state(PORT, 40, [label], everything, everything, 0) == ("send", 1)
    held = random_words(3)
    bench.send(40, held)
    # current generation, needs the exchange: held; older generation: dropped; other: sent
    bench.request_ack(40, 6, gen=1)
    bench.request_ack(40, 7, gen=0)
    bench.request_ack(9, 2, gen=1)
    await bench.wait(200)
    assert not data_heads(bench, 40), "packet sent through a box that is not switched in"
    assert not bench.status, f"waiting pair reported {bench.status}"
    resends = [h for _, h in data_heads(bench, 9) if h["retransmit"]]
    assert len(resends) >= 2, "resend to another destination stopped by the waiting packet"
    assert all(h["gen"] == 1 and h["path"] == 0 for h in resends)
    assert [(a["dest"], a["seq"]) for a in ack_heads(bench)] == [(9, 2)], ack_heads(bench)
    assert int(dut.tx_part_idle_o.value) == 0

    bench.set_stages(stagem_enable=everything)
    await bench.wait(40)
    worms = data_heads(bench, 40)
    assert len(worms) == 1, len(worms)
    check_data_worm(worms[0][0], 40, held, seq=0, gen=1, path=1)
    acks = ack_heads(bench)
    assert [(a["dest"], a["seq"], a["gen"], a["path"]) for a in acks] == [
        (9, 2, 1, 0), (40, 6, 1, 1)], acks

    # The reverse path of the next pair needs the stage-m box of the destination
    reverse_dest = None
    for dest in range(NUM_PORTS):
        if (dest >> 1) in (PORT >> 1, 9 >> 1, 40 >> 1):
            continue
        back = (1, 0, 2, path_links(dest, PORT, False)[2])
        if pair_state(PORT, dest, [back], everything, everything & ~(1 << (dest >> 1)), 0) == (
                "wait", None) and choose_path(PORT, dest, [back], everything, 0) == (0, True):
            reverse_dest = dest
            break
    assert reverse_dest is not None
    far = 1 << (reverse_dest >> 1)
    bench.set_labels([back])
    bench.set_stages(stagem_enable=everything, stagem_active=everything & ~far)
    dut.fault_tx_gen_i.value = 2
    words = random_words(4)
    bench.send(reverse_dest, words)
    await bench.wait(60)
    assert not data_heads(bench, reverse_dest) and not bench.status
    bench.set_stages(stagem_enable=everything)
    await bench.wait(40)
    worms = data_heads(bench, reverse_dest)
    assert len(worms) == 1
    check_data_worm(worms[0][0], reverse_dest, words, seq=0, gen=2, path=0)

    # A pair that the labels cut is still refused
    for dest in (9, 40, reverse_dest):
        bench.ack(dest, 0, gen=2)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1
    cut = (1, 0, 6, path_links(PORT, 40, True)[6])
    bench.set_labels([label, cut])
    bench.set_stages(stagem_enable=everything, stagem_active=everything & ~own)
    dut.fault_tx_gen_i.value = 3
    assert pair_state(PORT, 40, [label, cut], everything, everything & ~own, 0)[0] == "refuse"
    bench.send(40, random_words(2))
    await bench.wait_idle()
    await bench.wait(5)
    assert [(c, d) for _, c, d in bench.status] == [(STATUS_UNREACHABLE, 40)], bench.status
    # With no path at all, an old acknowledgment is dropped and a current one still goes
    count = len(bench.worms[1])
    bench.request_ack(40, 8, gen=2)
    bench.request_ack(40, 9, gen=3)
    await bench.wait(20)
    assert [(a["seq"], a["gen"], a["path"]) for a in ack_heads(bench)[count:]] == [(9, 3, 1)]
    bench.check_errors()


@cocotb.test()
async def injection_watchdog_event(dut):
    random.seed(25)
    bench = Bench(dut)
    await bench.start()
    limit = 20
    bench.set_cfg(watchdog=limit)
    # One expiry with an empty receiver reloads the counter
    bench.lose_credits = 2
    bench.send(9, random_words(3))
    await bench.wait(80)
    assert len(bench.event_cycles) == 1, bench.event_cycles
    # A receiver that keeps its flits expires once per limit, each expiry one pulse
    bench.drain_probability = 0.0
    start = bench.cycle
    bench.send(9, random_words(6))
    await bench.wait(200)
    later = [c for c in bench.event_cycles if c > start]
    assert len(later) >= 5, later
    assert all(b - a == limit for a, b in zip(later, later[1:])), later
    assert all(word == 0b0010 for word in bench.event_words), bench.event_words
    bench.drain_probability = 1.0
    await bench.wait(100)
    bench.check_errors()


@cocotb.test()
async def previous_generation_bit(dut):
    random.seed(26)
    bench = Bench(dut)
    await bench.start()
    # A packet queued under generation 0 behind the link hold leaves with generation 1
    dut.fabric_tx_hold_i.value = 1
    words = random_words(3)
    bench.send(27, words)
    await bench.wait(10)
    dut.fault_tx_gen_i.value = 1
    await bench.wait(10)
    dut.fabric_tx_hold_i.value = 0
    await bench.wait(30)
    assert len(bench.worms[0]) == 1
    check_data_worm(bench.worms[0][0], 27, words, seq=0, gen=1)
    assert not any(bench.stale), "a queued head was counted"

    # Acknowledgments waiting for credit: only the previous generation counts
    bench.drain_probability = 0.0
    # the first two take both credits, the next two wait in the queue, the last behind them
    for seq, gen in ((1, 1), (2, 1), (3, 3), (5, 1), (4, 0)):
        bench.request_ack(40, seq, gen=gen)
    await bench.wait(30)
    queued = int(dut.u_link.ack_queue_count_q.value)
    assert queued == 2, queued
    assert not any(bench.stale[-20:]), "current or older generations counted"
    bench.drain_probability = 1.0
    await bench.wait(30)
    acks = ack_heads(bench)
    assert [a["seq"] for a in acks] == [1, 2, 3, 5, 4]
    assert any(bench.stale[-30:]), "previous-generation acknowledgment not counted"
    assert not any(bench.stale[-5:])

    # A unicast that waited for a stage-m box leaves with the current generation
    everything = (1 << (NUM_PORTS // 2)) - 1
    own = 1 << (PORT >> 1)
    label = (1, 0, 3, path_links(PORT, 40, False)[3])
    bench.set_labels([label])
    bench.set_stages(stagem_enable=everything, stagem_active=everything & ~own)
    dut.fault_tx_gen_i.value = 2
    bench.send(40, random_words(2))
    await bench.wait(20)
    dut.fault_tx_gen_i.value = 3
    mark = bench.cycle
    await bench.wait(20)
    assert not any(bench.stale[mark:]), "waiting packet counted"
    bench.set_stages(stagem_enable=everything)
    await bench.wait(30)
    head = data_heads(bench, 40)[0][1]
    assert head["gen"] == 3 and head["path"] == 1, head
    bench.check_errors()


@cocotb.test()
async def given_up_member_resync(dut):
    random.seed(27)
    bench = Bench(dut)
    await bench.start()
    members = members_of(16, 0b000011)
    label = (1, 0, 1, path_links(PORT, 18, False)[1])
    lost = [q for q in members if not choose_path(PORT, q, [label], 0, 0)[1]]
    assert 18 in lost and len(lost) < len(members)
    bench.set_labels([label])
    words = random_words(3)
    bench.send(16, words, tuser=0b000011)
    await bench.wait(60)
    assert [(c, d) for _, c, d in bench.status] == [(5, q) for q in lost], bench.status
    for member in members:
        if member not in lost:
            bench.ack(member, 0, space=1)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1

    # A given-up member may hold number 0 or not, so the next multicast sends no tree and gives
    # that member a unicast copy with resync, its next unicast number and the multicast mark.
    bench.set_labels([])
    dut.fault_tx_gen_i.value = 1
    bench.token_log.clear()
    second = random_words(5)
    bench.send(16, second, tuser=0b000011)
    await bench.wait(150)
    assert not bench.token_log, "token taken with a member to resynchronize"
    worms = bench.worms[0][1:]
    assert len(worms) == len(members), len(worms)
    numbers = set()
    for worm, member in zip(worms, members):
        head = header_fields(worm["flits"][0]["data"])
        if member in lost:
            check_data_worm(worm, member, second, seq=MCAST_COPY_MARK, gen=1, space=0, resync=1,
                            path=0)
        else:
            check_data_worm(worm, member, second, seq=head["seq"], gen=1, space=1, path=0)
            numbers.add(head["seq"])
    assert len(numbers) == 1 and 0 not in numbers, numbers
    number = numbers.pop()

    # On expiry every pending member gets a resent copy, and the unicast one keeps its mark
    bench.set_cfg(timeout=60)
    for _ in range(200):
        if len(bench.worms[0]) >= 1 + 2 * len(members):
            break
        await bench.wait(1)
    bench.set_cfg()
    await bench.wait(20)
    resent = bench.worms[0][1 + len(members):]
    assert len(resent) == len(members), f"{len(resent)} copies resent on one expiry"
    for worm, member in zip(resent, members):
        if member in lost:
            check_data_worm(worm, member, second, seq=MCAST_COPY_MARK, retransmit=1, gen=1,
                            space=0, resync=1, path=0)
        else:
            check_data_worm(worm, member, second, seq=number, retransmit=1, gen=1, space=1,
                            path=0)
    for member in members:
        if member in lost:
            bench.ack(member, 0, gen=1)
        else:
            bench.ack(member, number, space=1, gen=1)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1, "unicast acknowledgment did not retire the copy"

    # Resynchronized: the tree is back, and the next unicast takes the following number
    third = random_words(2)
    bench.send(16, third, tuser=0b000011)
    await bench.wait(80)
    tree = bench.worms[0][-1]
    head = header_fields(tree["flits"][0]["data"])
    assert head["space"] == 1 and head["bcast"] == 0b000011 and head["dest"] == 16, head
    assert bench.token_log, "no token for the tree"
    for member in members:
        bench.ack(member, head["seq"], space=1, gen=1)
    await bench.wait(10)
    bench.send(18, words)
    await bench.wait_idle()
    check_data_worm(bench.worms[0][-1], 18, words, seq=1, gen=1)
    bench.check_errors()


# RETRANSMISSION AND RECOVERY
@cocotb.test()
async def per_slot_timers(dut):
    random.seed(28)
    bench = Bench(dut)
    await bench.start()
    timeout = 100
    bench.set_cfg(timeout=timeout)
    first = random_words(2)
    second = random_words(2)
    bench.send(11, first)
    await bench.wait(50)
    bench.send(12, second)
    await bench.wait(130)
    # each destination's packet expires on its own timer
    sends = {dest: [w["start"] for w, _ in data_heads(bench, dest)] for dest in (11, 12)}
    assert len(sends[11]) == 2 and len(sends[12]) == 2, sends
    for dest in (11, 12):
        gap = sends[dest][1] - sends[dest][0]
        assert timeout <= gap <= timeout + 25, (dest, gap)
    check_data_worm(data_heads(bench, 12)[1][0], 12, second, seq=0, retransmit=1)
    bench.check_errors()


@cocotb.test()
async def generation_bump_new_path(dut):
    random.seed(29)
    bench = Bench(dut)
    await bench.start()
    everything = (1 << (NUM_PORTS // 2)) - 1
    bench.set_stages(stagem_enable=everything)
    payloads = {40: random_words(3), 9: random_words(2)}
    for dest, words in payloads.items():
        bench.send(dest, words)
    await bench.wait_idle()
    # the retransmission timer is off, so only the bump resends
    label = (1, 0, 3, path_links(PORT, 40, False)[3])
    bench.set_labels([label])
    dut.fault_tx_gen_i.value = 1
    bump = bench.cycle
    await bench.wait(60)
    for dest, words in payloads.items():
        path, available = choose_path(PORT, dest, [label], everything, 0)
        assert available
        worms = data_heads(bench, dest)
        assert len(worms) == 2, (dest, len(worms))
        check_data_worm(worms[1][0], dest, words, seq=0, retransmit=1, gen=1, path=path)
        assert worms[1][0]["start"] - bump < 40, "resend not at once"
    assert data_heads(bench, 40)[1][1]["path"] == 1
    # acknowledgments of the old generation free nothing, those of the new one do
    bench.ack(40, 0, gen=0)
    bench.ack(9, 0, gen=0)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 0
    bench.ack(40, 0, gen=1)
    bench.ack(9, 0, gen=1)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1
    bench.check_errors()


@cocotb.test()
async def retry_limit_off(dut):
    random.seed(30)
    bench = Bench(dut)
    await bench.start()
    # a zero limit, the value after reset, resends for ever and reports nothing
    bench.set_cfg(timeout=30)
    words = random_words(2)
    bench.send(50, words)
    await bench.wait(800)
    worms = data_heads(bench, 50)
    assert len(worms) > 16, len(worms)
    for worm, _ in worms[1:]:
        check_data_worm(worm, 50, words, seq=0, retransmit=1)
    assert not bench.status, bench.status
    bench.ack(50, 0)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1
    bench.check_errors()


# PARTITION HOLD
@cocotb.test()
async def partition_hold(dut):
    random.seed(31)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(timeout=60)
    started = random_words(16)
    bench.send(3, started)
    await bench.wait(4)
    assert 0 < bench.beat_index < 16
    dut.part_tx_hold_i.value = 1
    later = random_words(2)
    bench.send(4, later)
    bench.request_ack(20, 9)
    await bench.wait(100)
    # the started packet finished, the next one was not taken, acknowledgments and resends ran
    assert bench.sent_packets == 1 and bench.beat_index == 0
    worms = data_heads(bench)
    assert [h["dest"] for _, h in worms if not h["retransmit"]] == [3]
    assert any(h["retransmit"] for _, h in worms), "no resend during the hold"
    check_data_worm(worms[0][0], 3, started, seq=0)
    assert [(a["dest"], a["seq"]) for a in ack_heads(bench)] == [(20, 9)]
    assert int(dut.tx_part_idle_o.value) == 0, "idle with a packet outstanding"
    bench.ack(3, 0)
    await bench.wait(10)
    # idle although the tile still offers the held packet
    assert int(dut.tx_part_idle_o.value) == 1
    assert int(dut.tile_tx_tvalid_i.value) == 1 and not int(dut.tx_tile_tready_o.value)
    bench.request_ack(21, 3)
    await bench.wait(1)
    assert int(dut.tx_part_idle_o.value) == 0, "idle with an acknowledgment queued"
    dut.part_tx_hold_i.value = 0
    await bench.wait_idle()
    check_data_worm(data_heads(bench, 4)[0][0], 4, later, seq=0)

    # A multicast holds its token from the request to the tail, and the port is not idle
    bench.grant_delay = 10
    idle_with_token = []
    bench.send(8, random_words(4), tuser=0b000010)
    for _ in range(40):
        await bench.wait(1)
        if int(dut.tx_part_token_request_o.value) and int(dut.tx_part_idle_o.value):
            idle_with_token.append(bench.cycle)
    assert bench.token_log and not idle_with_token, idle_with_token
    bench.check_errors()


@cocotb.test()
async def multicast_waits_for_box(dut):
    random.seed(32)
    bench = Bench(dut)
    await bench.start()
    everything = (1 << (NUM_PORTS // 2)) - 1
    members = members_of(8, 0b000110)
    member_box = 1 << (members[-1] >> 1)
    bench.set_stages(stagem_enable=everything, stagem_active=everything & ~member_box)
    dut.fault_tx_gen_i.value = 1
    words = random_words(4)
    bench.send(8, words, tuser=0b000110)
    await bench.wait(60)
    # no member may have to hold its answer for a box that is not switched in yet
    assert not bench.token_log and not bench.worms[0], "tree sent while a member's box switches"
    bench.set_stages(stagem_enable=everything)
    await bench.wait(40)
    assert len(bench.worms[0]) == 1
    check_data_worm(bench.worms[0][0], 8, words, seq=0, space=1, bcast=0b000110, gen=1, path=0)
    for member in members:
        bench.ack(member, 0, space=1, gen=1)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1

    # A member whose own path needs the own box gets its copy once the box is in
    own = 1 << (PORT >> 1)
    label = (1, 0, 2, path_links(PORT, 12, False)[2])
    copies = [q for q in members if pair_state(PORT, q, [label], everything, everything, 0) == (
        "send", 1)]
    assert copies
    bench.set_labels([label])
    bench.set_stages(stagem_enable=everything, stagem_active=everything & ~own)
    dut.fault_tx_gen_i.value = 2
    second = random_words(3)
    bench.send(8, second, tuser=0b000110)
    await bench.wait(100)
    assert len(bench.worms[0]) == 2, "copy sent before the box is in"
    assert not bench.status
    bench.set_stages(stagem_enable=everything)
    await bench.wait(60)
    worms = bench.worms[0][2:]
    assert len(worms) == len(copies), len(worms)
    number = header_fields(bench.worms[0][1]["flits"][0]["data"])["seq"]
    for worm, member in zip(worms, copies):
        check_data_worm(worm, member, second, seq=number, space=1, gen=2, path=1)
    bench.check_errors()


@cocotb.test()
async def given_up_again_after_copy(dut):
    random.seed(33)
    bench = Bench(dut)
    await bench.start()
    members = members_of(16, 0b000011)
    label = (1, 0, 1, path_links(PORT, 18, False)[1])
    lost = [q for q in members if not choose_path(PORT, q, [label], 0, 0)[1]]
    bench.set_labels([label])
    bench.send(16, random_words(2), tuser=0b000011)
    await bench.wait(60)
    for member in members:
        if member not in lost:
            bench.ack(member, 0, space=1)
    await bench.wait(10)
    bench.status.clear()

    # The unicast copies go out, then the members are cut again before they answer
    bench.set_labels([])
    dut.fault_tx_gen_i.value = 1
    bench.send(16, random_words(3), tuser=0b000011)
    await bench.wait(120)
    resync_copies = [h for _, h in data_heads(bench) if h["space"] == 0 and h["resync"]]
    assert sorted(h["dest"] for h in resync_copies) == lost, resync_copies
    bench.set_labels([label])
    dut.fault_tx_gen_i.value = 2
    await bench.wait(40)
    assert sorted(d for _, c, d in bench.status if c == 5) == lost, bench.status
    number = [h for _, h in data_heads(bench) if h["space"] == 1][-1]["seq"]
    for member in members:
        if member not in lost:
            bench.ack(member, number, space=1, gen=2)
    await bench.wait(10)
    assert int(dut.tx_part_idle_o.value) == 1

    # The copy used number 0, so the next unicast takes 1 and carries resync
    bench.set_labels([])
    dut.fault_tx_gen_i.value = 3
    words = random_words(2)
    bench.send(lost[0], words)
    await bench.wait_idle()
    check_data_worm(bench.worms[0][-1], lost[0], words, seq=1, gen=3, resync=1)
    bench.check_errors()


@cocotb.test()
async def random_box_switching(dut):
    """Random unicast traffic while labels change and stage-m boxes switch in late."""
    random.seed(34)
    bench = Bench(dut)
    await bench.start()
    bench.set_cfg(timeout=150)
    bench.drain_probability = 0.8
    receiver = GoBackNReceiver(bench, loss=0.1, delay=(10, 40))
    everything = (1 << (NUM_PORTS // 2)) - 1
    configs = [
        ([], 0),
        ([(1, 0, 3, path_links(PORT, 40, False)[3])], everything),
        ([(1, 0, 2, path_links(22, PORT, False)[2])], everything),
        ([(1, 0, 4, path_links(PORT, 63, False)[4]),
          (1, 0, 2, path_links(9, PORT, False)[2])], everything),
    ]
    dests = [9, 22, 40, 41, 63]
    for labels, enable in configs:
        for dest in dests:
            assert pair_state(PORT, dest, labels, enable, enable, 0)[0] == "send"
    sent = {}
    for _ in range(300):
        dest = random.choice(dests)
        words = random_words(random.randint(1, 12))
        bench.send(dest, words)
        sent.setdefault(dest, []).append(words)

    bench.inputs = {}
    labels, enable, active, gen = [], 0, 0, 0
    late = {}
    checked = 0
    bumps = 0
    errors = []
    for cycle in range(30000):
        if cycle % 250 == 125:
            bumps += 1
            labels, enable = random.choice(configs)
            gen = (gen + 1) % 4
            boxes = [b for b in range(NUM_PORTS // 2) if (enable >> b) & 1]
            slow = random.sample(boxes, min(len(boxes), 6)) + ([PORT >> 1] if boxes else [])
            late = {box: cycle + random.randint(5, 80) for box in slow}
            active = enable & ~sum(1 << box for box in set(slow))
            bench.set_labels(labels)
            dut.fault_tx_gen_i.value = gen
            bench.ack_due.clear()
        for box, due in list(late.items()):
            if cycle >= due:
                active |= 1 << box
                del late[box]
        bench.set_stages(stagem_enable=enable, stagem_active=active & enable)
        await FallingEdge(dut.clk_i)
        receiver.poll(gen)
        # every data head takes the path that the rules give in the cycle it was formed
        heads = data_heads(bench)
        for worm, head in heads[checked:]:
            formed = bench.inputs[worm["start"] - 1]
            state = pair_state(PORT, head["dest"], *formed[:3], 0)
            if state != ("send", head["path"]) or head["gen"] != formed[3]:
                errors.append(f"cycle {worm['start']}: {head} under {state}")
        checked = len(heads)
        done = all(len(receiver.delivered.get(d, [])) == len(sent[d]) for d in sent)
        if done and not bench.packets and not late:
            break
    assert not errors, errors[:5]
    for dest, payloads in sent.items():
        got = receiver.delivered.get(dest, [])
        assert got == payloads, f"destination {dest}: {len(got)} of {len(payloads)} in order"
    assert not bench.status, bench.status
    secondary = sum(h["path"] for _, h in data_heads(bench))
    dut._log.info("%d worms, %d on the secondary path, %d bumps, %d cycles",
                  len(bench.worms[0]), secondary, bumps, bench.cycle)
    assert secondary and bumps >= 10
    bench.check_errors()


# A PAIR CUT BY A SECOND LABEL UNDER TRAFFIC
async def wait_for(bench, condition, limit=400):
    for _ in range(limit):
        if condition():
            return
        await bench.wait(1)
    raise AssertionError("cycle watchdog: condition not reached")


def cut_pair_labels(dest):
    """A label on the primary path of PORT to dest, then one on its secondary path."""
    first = (1, 0, 4, path_links(PORT, dest, False)[4])
    second = (1, 0, 2, path_links(PORT, dest, True)[2])
    return first, second


@cocotb.test()
async def cut_with_worm_on_link(dut):
    """Second label while one packet is acknowledged, one outstanding, one on the link and
    one queued: each unacknowledged packet is reported dropped, the queued one refused."""
    random.seed(40)
    bench = Bench(dut)
    await bench.start()
    dest = 36
    box = 1 << (PORT >> 1)
    first, second = cut_pair_labels(dest)
    assert pair_state(PORT, dest, [first], box, box, 0) == ("send", 1)
    assert pair_state(PORT, dest, [first, second], box, box, 0) == ("refuse", None)
    bench.set_stages(stagem_enable=box)
    bench.set_labels([first])
    bench.drain_probability = 0.25
    for count in (3, 4, 16, 2):
        bench.send(dest, random_words(count))
    await wait_for(bench, lambda: len(bench.worms[0]) == 2 and bench.open_worm[0] is not None)
    bench.ack(dest, 0)
    await bench.wait(4)
    assert bench.open_worm[0] is not None, "third worm ended before the label"
    bench.set_labels([first, second])
    dut.fault_tx_gen_i.value = 1
    bump = bench.cycle
    # the acknowledgment of the second packet comes back in the old generation
    bench.ack(dest, 1, gen=0)
    bench.drain_probability = 1.0
    await bench.wait(200)
    codes = sorted(code for _, code, _ in bench.status)
    assert codes == [STATUS_UNREACHABLE, 5, 5], bench.status
    assert all(status_dest == dest for _, _, status_dest in bench.status), bench.status
    late_heads = [head for worm, head in data_heads(bench) if worm["start"] > bump]
    assert not late_heads, f"data heads after the cut: {late_heads}"
    assert int(dut.tx_part_idle_o.value) == 1
    bench.check_errors()


@cocotb.test()
async def cut_with_resend_on_link(dut):
    """Second label while a resend worm is on the link: both outstanding packets are
    reported dropped once, and nothing is sent again."""
    random.seed(41)
    bench = Bench(dut)
    await bench.start()
    dest = 36
    box = 1 << (PORT >> 1)
    first, second = cut_pair_labels(dest)
    bench.set_stages(stagem_enable=box)
    bench.set_labels([first])
    bench.set_cfg(timeout=60)
    for count in (16, 5):
        bench.send(dest, random_words(count))
    await wait_for(bench, lambda: len(bench.worms[0]) == 2)
    bench.drain_probability = 0.25
    await wait_for(bench, lambda: bench.open_worm[0] is not None and
                   header_fields(bench.open_worm[0]["flits"][0]["data"])["retransmit"] == 1)
    bench.set_labels([first, second])
    dut.fault_tx_gen_i.value = 1
    bump = bench.cycle
    bench.drain_probability = 1.0
    await bench.wait(300)
    assert [(code, status_dest) for _, code, status_dest in bench.status] == [(5, dest)] * 2, bench.status
    late_heads = [head for worm, head in data_heads(bench) if worm["start"] > bump]
    assert not late_heads, f"data heads after the cut: {late_heads}"
    assert int(dut.tx_part_idle_o.value) == 1
    bench.check_errors()
