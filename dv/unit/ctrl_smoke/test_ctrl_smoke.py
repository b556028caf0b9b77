"""Unit tests of the register block, fault manager and partition control.

Expected values come from the small models in this file, written from the register
map, the routing rules and the reference criterion, not from the RTL.
"""

import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NUM_PORTS = int(os.environ.get("UK_NUM_PORTS", "64"))
LOG_PORTS = NUM_PORTS.bit_length() - 1
NUM_BOXES = NUM_PORTS // 2
NUM_LABELS = 8

# Published-state latencies in rising edges from the one that completes the write, from
# the fault manager note's update sequence with switch done high: labels (step two) after
# the 14th, CRITERION_FAIL after the 16th, partition masks after the 7th and the region's
# generations one edge later. The published pulse is high after the 13th edge counted from
# the one that samples the switch (the 8th), so after the 20th, and the command's done
# follows on the edge that samples it.
LABELS_EDGE = 14
CRITERION_EDGE = 16
MASKS_EDGE = 7
PULSE_EDGE = MASKS_EDGE + 13
DONE_EDGE = PULSE_EDGE + 1
# Retry limit after reset and the figures it is derived from in the register note
RETRY_LIMIT_RESET = 4
RETRANS_TIMEOUT_RESET = 1024
RECOVERY_BOUND = 1500
PUBLISH_CYCLES = CRITERION_EDGE + 1
PORT_BITS = NUM_PORTS - 1
TOKEN_QUIET_CYCLES = 8  # number stated for the token in the register note
# Every APB access has one wait state once the ports are open (interface note). A read
# returns the state of the wait-state cycle, and a write acts on the completing edge.
APB_WAIT_STATES = 1
CYCLE_LIMIT = 200_000

# REGISTER MAP
ID = 0x000
PARAM = 0x004
VERSION = 0x008
VERSION_MAJOR = 1
VERSION_MINOR = 0
WATCHDOG_LIMIT = 0x010
RETRANS_TIMEOUT = 0x014
RETRY_LIMIT = 0x018
FAULT_THRESHOLD = 0x01C
LEAK_PERIOD = 0x020
CFG_COMMIT = 0x024
PART_CMD = 0x030
PART_STATUS = 0x034
PART_TIMEOUT = 0x038
FAULT_COMMIT = 0x040
STAGEM_FORCE = 0x044
STAGEM_BOX_FAULT = 0x048
STAGE0_BOX_FAULT = 0x04C
STAGEM_ENABLE = 0x050
STAGE0_BYPASS = 0x054
STAGEM_ACTIVE = 0x058
STAGE0_ACTIVE = 0x05C
CRITERION_FAIL = 0x060
FAULT_STATUS = 0x064
OVERFLOW_EVENT = 0x06C
IRQ_STATUS = 0x070
IRQ_ENABLE = 0x074
FIREWALL_EVENT = 0x078
SW_LABEL = 0x080
LABEL = 0x0A0
LINK_EVENT_PORTS_LO = 0x0D0
LINK_EVENT_PORTS_HI = 0x0D4
PORT_FAULT_LO = 0x0D8
PORT_FAULT_HI = 0x0DC
WATCHDOG_LIMIT_ACTIVE = 0x0E0
RETRANS_TIMEOUT_ACTIVE = 0x0E4
RETRY_LIMIT_ACTIVE = 0x0E8
FAULT_THRESHOLD_ACTIVE = 0x0EC
LEAK_PERIOD_ACTIVE = 0x0F0
PART_MASK = 0x100
PART_MASK_ACTIVE = 0x200
STATUS_COUNT = 0x300
LINK_EVENT = 0x500
IRQ_ALL = 0x1FF
REGISTER_NAMES = [
    "ID", "VERSION", "PARAM", "WATCHDOG_LIMIT", "RETRANS_TIMEOUT", "RETRY_LIMIT", "FAULT_THRESHOLD",
    "LEAK_PERIOD", "CFG_COMMIT", "PART_CMD", "PART_STATUS", "PART_TIMEOUT", "FAULT_COMMIT",
    "STAGEM_FORCE", "STAGEM_BOX_FAULT", "STAGE0_BOX_FAULT", "STAGEM_ENABLE", "STAGE0_BYPASS",
    "STAGEM_ACTIVE", "STAGE0_ACTIVE", "CRITERION_FAIL", "FAULT_STATUS", "OVERFLOW_EVENT",
    "IRQ_STATUS", "IRQ_ENABLE", "FIREWALL_EVENT", "SW_LABEL", "LABEL", "LINK_EVENT_PORTS_LO",
    "LINK_EVENT_PORTS_HI", "PORT_FAULT_LO", "PORT_FAULT_HI", "WATCHDOG_LIMIT_ACTIVE", "RETRANS_TIMEOUT_ACTIVE",
    "RETRY_LIMIT_ACTIVE", "FAULT_THRESHOLD_ACTIVE", "LEAK_PERIOD_ACTIVE", "PART_MASK",
    "PART_MASK_ACTIVE", "STATUS_COUNT", "LINK_EVENT"]
IRQ_LINK_EVENT = 1 << 6
IRQ_FIFO_OVERFLOW = 1 << 7
IRQ_PORT_FAULT = 1 << 8
CFG_SHADOWS = [WATCHDOG_LIMIT, RETRANS_TIMEOUT, RETRY_LIMIT, FAULT_THRESHOLD, LEAK_PERIOD]
CFG_ACTIVE = [WATCHDOG_LIMIT_ACTIVE, RETRANS_TIMEOUT_ACTIVE, RETRY_LIMIT_ACTIVE,
              FAULT_THRESHOLD_ACTIVE, LEAK_PERIOD_ACTIVE]
REFUSAL_CODES = (1, 2)

RW_RESET = {
    WATCHDOG_LIMIT: (512, 0xFFFF),
    RETRANS_TIMEOUT: (1024, 0xFFFF),
    RETRY_LIMIT: (4, 0xF),
    FAULT_THRESHOLD: (4, 0xFF),
    LEAK_PERIOD: (4096, 0xFFFF),
    PART_TIMEOUT: (0, 0xFFFF),
    STAGEM_FORCE: (0, 0x1),
    STAGEM_BOX_FAULT: (0, (1 << NUM_BOXES) - 1),
    STAGE0_BOX_FAULT: (0, (1 << NUM_BOXES) - 1),
    IRQ_ENABLE: (0, IRQ_ALL),
}


def get(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def field(vector, index, width):
    return (vector >> (index * width)) & ((1 << width) - 1)


# TESTBENCH
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        cocotb.start_soon(self._count())
        for name in ("apb_psel_i", "apb_penable_i", "apb_pwrite_i", "apb_paddr_i",
                     "apb_pwdata_i", "apb_pstrb_i", "apb_pprot_i",
                     "fabric_all_stagem_active_i", "fabric_all_stage0_active_i",
                     "fabric_csr_firewall_i", "fabric_csr_overflow_i", "tx_status_valid_i",
                     "tx_status_code_i", "tx_event_i", "rx_event_i", "fabric_fault_stale_i",
                     "tx_fault_stale_i", "rx_fault_stale_i",
                     "tx_part_token_request_i", "tx_part_token_release_i",
                     "fabric_part_mcast_present_i", "rx_part_mcast_present_i"):
            getattr(dut, name).value = 0
        dut.tx_part_idle_i.value = (1 << NUM_PORTS) - 1
        dut.fabric_fault_switch_done_i.value = 1
        dut.accept_enable_i.value = 0
        dut.rst_ni.value = 0
        await self.cycles(3)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        dut.accept_enable_i.value = 1
        await RisingEdge(dut.clk_i)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def access(self, addr, write, data=0, strobe=0xF, privileged=True, setup_hook=None,
                     access_hook=None, complete_hook=None):
        """One APB4 transfer, starting after a rising edge. Returns (data, error).

        The hooks drive other inputs in the setup cycle, in the first access cycle (the
        wait state, in which a read samples) and in the completing cycle.
        """
        dut = self.dut
        if setup_hook:
            setup_hook()
        dut.apb_psel_i.value = 1
        dut.apb_penable_i.value = 0
        dut.apb_paddr_i.value = addr
        dut.apb_pwrite_i.value = int(write)
        dut.apb_pwdata_i.value = data if write else 0
        dut.apb_pstrb_i.value = strobe if write else 0
        dut.apb_pprot_i.value = 1 if privileged else 0
        await RisingEdge(dut.clk_i)
        dut.apb_penable_i.value = 1
        if access_hook:
            access_hook()
        waits = 0
        while True:
            await ReadOnly()
            if get(dut.apb_pready_o):
                result = (get(dut.apb_prdata_o), get(dut.apb_pslverr_o))
                break
            assert not get(dut.apb_pslverr_o), "PSLVERR without PREADY"
            waits += 1
            assert waits <= APB_WAIT_STATES, f"{waits} wait states at {addr:#05x}"
            await RisingEdge(dut.clk_i)
            if complete_hook:
                complete_hook()
        assert waits == APB_WAIT_STATES, f"{waits} wait states at {addr:#05x}"
        await RisingEdge(dut.clk_i)
        dut.apb_psel_i.value = 0
        dut.apb_penable_i.value = 0
        return result

    async def read(self, addr):
        data, error = await self.access(addr, False)
        assert not error, f"read of {addr:#05x} answered PSLVERR"
        return data

    async def write(self, addr, data, strobe=0xF):
        _, error = await self.access(addr, True, data, strobe)
        assert not error, f"write of {addr:#05x} answered PSLVERR"


# MODELS
def label_word(valid, box, stage, link):
    return (valid << 31) | (box << 30) | (stage << 8) | link


def label_links(word):
    """Links covered by a label word, as (level, link) pairs; empty when not valid."""
    valid = (word >> 31) & 1
    box = (word >> 30) & 1
    stage = (word >> 8) & 7
    link = word & 0x3F
    if not valid or stage < 1 or stage > LOG_PORTS:
        return []
    links = [(stage, link)]
    if box:
        pair_bit = 0 if stage == LOG_PORTS else stage
        links.append((stage, link ^ (1 << pair_bit)))
    return links


def same_partition(port, other, free_mask):
    return ((port ^ other) & ~free_mask & 0x3F) == 0


def path_links(source, dest, secondary):
    """Stage-i output links (i = m..1) of the primary or secondary path."""
    links = []
    for stage in range(LOG_PORTS, 0, -1):
        low = source & ((1 << stage) - 1)
        if secondary:
            low ^= 1
        high = dest & ~((1 << stage) - 1) & PORT_BITS
        links.append((stage, high | low))
    return links


def criterion_model(label_words):
    """Pair (a, b) fails when some pair S, D loses both paths to the two labels."""
    covered = [set(label_links(word)) for word in label_words]
    primary = {}
    secondary = {}
    for source in range(NUM_PORTS):
        for dest in range(NUM_PORTS):
            primary[source, dest] = path_links(source, dest, False)
            secondary[source, dest] = path_links(source, dest, True)
    result = 0
    for first in range(NUM_LABELS):
        for second in range(first + 1, NUM_LABELS):
            both = covered[first] | covered[second]
            if not covered[first] or not covered[second]:
                continue
            failing = any(
                any(link in both for link in primary[pair]) and
                any(link in both for link in secondary[pair])
                for pair in primary)
            if failing:
                index = first * (2 * NUM_LABELS - first - 1) // 2 + second - first - 1
                result |= 1 << index
    return result


class FaultModel:
    def __init__(self):
        self.gen = [0] * NUM_PORTS
        self.enable = 0
        self.bypass = 0
        self.labels = [0] * NUM_LABELS
        self.masks = [0x3F] * NUM_PORTS

    def publish(self, label_words, stagem_fault, stage0_fault, force, masks):
        def normal(word):
            return word if label_links(word) else 0

        labels = [normal(word) for word in label_words]
        enable = 0
        for box in range(NUM_BOXES):
            port = 2 * box
            reason = force
            for word in labels:
                if any(same_partition(port, link, masks[port]) for _, link in label_links(word)):
                    reason = True
            for other in range(NUM_BOXES):
                if (stage0_fault >> other) & 1 and same_partition(port, 2 * other, masks[port]):
                    reason = True
            if reason and not (stagem_fault >> box) & 1:
                enable |= 1 << box
        bypass = stage0_fault
        changed_links = set()
        for old, new in zip(self.labels, labels):
            if old != new:
                changed_links |= {link for _, link in label_links(old) + label_links(new)}
        changed_boxes = {box for box in range(NUM_BOXES)
                         if ((enable ^ self.enable) >> box) & 1 or ((bypass ^ self.bypass) >> box) & 1}
        for port in range(NUM_PORTS):
            # A port of a new partition restarts at 0, and at 1 when the update that the
            # map change starts moves that partition's enables or bypasses.
            if masks[port] != self.masks[port]:
                self.gen[port] = int(any(same_partition(port, 2 * box, masks[port])
                                         for box in changed_boxes))
                continue
            touched = any(same_partition(port, link, masks[port]) for link in changed_links)
            touched |= any(same_partition(port, 2 * box, masks[port]) for box in changed_boxes)
            if touched:
                self.gen[port] = (self.gen[port] + 1) % 4
        label_event = labels != self.labels
        self.labels, self.enable, self.bypass, self.masks = labels, enable, bypass, list(masks)
        cube0_lost = any(
            (stagem_fault >> box) & 1 and (stage0_fault >> other) & 1 and
            same_partition(2 * box, 2 * other, masks[2 * box])
            for box in range(NUM_BOXES) for other in range(NUM_BOXES))
        return label_event, cube0_lost

    def dead(self):
        result = [0] * (LOG_PORTS + 1)
        for word in self.labels:
            for level, link in label_links(word):
                result[level] |= 1 << link
        return result


def random_partition_map(rng, region_bits=0x3F, base=0):
    """Free-bit masks of a random split of a region into subcubes, bit 0 always free.

    Ports outside the region keep mask 0 in the result.
    """
    masks = [0] * NUM_PORTS

    def split(base, free_bits):
        fixable = [bit for bit in free_bits if bit != 0]
        if not fixable or rng.random() < 0.35:
            mask = sum(1 << bit for bit in free_bits) | (0x3F & ~PORT_BITS)
            for offset in range(1 << len(free_bits)):
                port = base
                for index, bit in enumerate(free_bits):
                    if (offset >> index) & 1:
                        port |= 1 << bit
                masks[port] = mask
            return
        bit = rng.choice(fixable)
        rest = [other for other in free_bits if other != bit]
        split(base, rest)
        split(base | (1 << bit), rest)

    split(base & ~region_bits & PORT_BITS,
          [bit for bit in range(LOG_PORTS) if (region_bits >> bit) & 1])
    return masks


def region_ok(active, new, base, region_mask):
    for port in range(NUM_PORTS):
        if not same_partition(port, base, region_mask):
            continue
        if active[port] & ~region_mask & 0x3F or new[port] & ~region_mask & 0x3F:
            return False
        if not new[port] & 1:
            return False
        for other in range(NUM_PORTS):
            if same_partition(port, other, new[port]) and new[other] != new[port]:
                return False
    return True


def forced_model(masks):
    forced = [0] * (LOG_PORTS + 1)
    for stage in range(1, LOG_PORTS):
        for box in range(NUM_BOXES):
            upper = ((box >> stage) << (stage + 1)) | (box & ((1 << stage) - 1))
            if not (masks[upper] >> stage) & 1:
                forced[stage] |= 1 << box
    return forced


# HELPERS
async def partition_command(bench, masks, base, region_mask):
    for port in range(NUM_PORTS):
        await bench.write(PART_MASK + 4 * port, masks[port])
    await bench.write(PART_CMD, (1 << 31) | (region_mask << 8) | base)
    for _ in range(50):
        status = await bench.read(PART_STATUS)
        if not status & 1:
            return status
    raise AssertionError("partition command stayed busy")


async def check_published(bench, model, cube0_lost):
    dut = bench.dut
    await ReadOnly()
    labels = get(dut.fault_all_labels_o)
    for index in range(NUM_LABELS):
        word = field(labels, index, 11)
        expected = model.labels[index]
        exp_packed = (((expected >> 31) & 1) << 10) | (((expected >> 30) & 1) << 9) | \
            (((expected >> 8) & 7) << 6) | (expected & 0x3F)
        assert word == exp_packed, f"label {index}: {word:#x} != {exp_packed:#x}"
    assert get(dut.fault_all_stagem_enable_o) == model.enable, \
        f"stage-m enables {get(dut.fault_all_stagem_enable_o):#x} != {model.enable:#x}"
    assert get(dut.fault_all_stage0_bypass_o) == model.bypass
    gens = get(dut.fault_all_gen_o)
    for port in range(NUM_PORTS):
        assert field(gens, port, 2) == model.gen[port], \
            f"generation of port {port}: {field(gens, port, 2)} != {model.gen[port]}"
    dead = get(dut.fault_fabric_dead_o)
    expected_dead = model.dead()
    for level in range(LOG_PORTS + 1):
        assert field(dead, level, NUM_PORTS) == expected_dead[level], f"dead links at level {level}"
    await RisingEdge(dut.clk_i)
    assert (await bench.read(FAULT_STATUS)) & 1 == int(cube0_lost)


# TESTS
@cocotb.test()
async def test_register_basics(dut):
    """ID, PARAM, reset values, strobes, shadow and commit, PSLVERR cases."""
    bench = Bench(dut)
    await bench.start()
    assert await bench.read(ID) == 0x554B4D31
    assert await bench.read(PARAM) == NUM_PORTS | (NUM_LABELS << 8) | (LOG_PORTS << 12)
    assert await bench.read(VERSION) == (VERSION_MAJOR << 8) | VERSION_MINOR
    for addr, (reset, _) in RW_RESET.items():
        assert await bench.read(addr) == reset, f"reset value of {addr:#05x}"
    for port in range(NUM_PORTS):
        assert await bench.read(PART_MASK + 4 * port) == 0x3F
        assert await bench.read(PART_MASK_ACTIVE + 4 * port) == 0x3F
        assert await bench.read(STATUS_COUNT + 4 * port) == 0
        assert await bench.read(LINK_EVENT + 4 * port) == 0
    for index in range(NUM_LABELS):
        assert await bench.read(SW_LABEL + 4 * index) == 0
        assert await bench.read(LABEL + 4 * index) == 0
    for addr, active in zip(CFG_SHADOWS, CFG_ACTIVE):
        assert await bench.read(active) == RW_RESET[addr][0], f"reset value of {active:#05x}"
    for addr in (OVERFLOW_EVENT, FIREWALL_EVENT, LINK_EVENT_PORTS_LO, LINK_EVENT_PORTS_HI,
                 PORT_FAULT_LO, PORT_FAULT_HI, IRQ_STATUS, FAULT_STATUS, PART_STATUS):
        assert await bench.read(addr) == 0, f"reset value of {addr:#05x}"

    # Every field keeps its own width
    for addr, (_, width_mask) in RW_RESET.items():
        await bench.write(addr, 0xFFFFFFFF)
        assert await bench.read(addr) == width_mask, f"width of {addr:#05x}"
    await bench.write(IRQ_ENABLE, 0)

    # Byte strobes
    await bench.write(WATCHDOG_LIMIT, 0x1234)
    await bench.write(WATCHDOG_LIMIT, 0xABCD, strobe=0x2)
    assert await bench.read(WATCHDOG_LIMIT) == 0xAB34

    # Shadow reaches the active configuration on commit only
    cfg_reset = get(dut.csr_all_cfg_o)
    await bench.write(RETRY_LIMIT, 5)
    await bench.cycles(2)
    assert get(dut.csr_all_cfg_o) == cfg_reset
    await bench.write(CFG_COMMIT, 1)
    await bench.cycles(1)
    cfg = get(dut.csr_all_cfg_o)
    # uk_cfg_t: watchdog[59:44] retrans[43:28] retry[27:24] threshold[23:16] leak[15:0]
    assert (cfg >> 44) & 0xFFFF == 0xAB34
    assert (cfg >> 24) & 0xF == 5
    assert (cfg >> 28) & 0xFFFF == 0xFFFF

    # Bit 0 of a partition mask is forced free
    await bench.write(PART_MASK + 4, 0x3E)
    assert await bench.read(PART_MASK + 4) == 0x3F

    # PSLVERR
    for addr in (0x00C, 0x028, 0x0C0, 0x0FC, 0x102, 0x400 - 4, 0xFFC):
        if 0x300 <= addr < 0x300 + 4 * NUM_PORTS:
            continue
        _, error = await bench.access(addr, False)
        assert error, f"unmapped read of {addr:#05x}"
    if NUM_PORTS < 64:
        _, error = await bench.access(PART_MASK + 4 * NUM_PORTS, False)
        assert error
    for addr in [ID, PARAM, VERSION, PART_STATUS, STAGEM_ENABLE, CRITERION_FAIL, LABEL,
                 FIREWALL_EVENT, OVERFLOW_EVENT, PART_MASK_ACTIVE, STATUS_COUNT,
                 LINK_EVENT_PORTS_LO, LINK_EVENT_PORTS_HI, PORT_FAULT_LO, PORT_FAULT_HI] + CFG_ACTIVE:
        _, error = await bench.access(addr, True, 0)
        assert error, f"write to read-only {addr:#05x}"
    _, error = await bench.access(WATCHDOG_LIMIT, True, 77, privileged=False)
    assert error
    assert await bench.read(WATCHDOG_LIMIT) == 0xAB34
    assert await bench.read(ID) == 0x554B4D31
    assert await bench.read(VERSION) == (VERSION_MAJOR << 8) | VERSION_MINOR
    # Write-only registers read as zero without an error
    assert await bench.read(CFG_COMMIT) == 0
    assert await bench.read(PART_CMD) == 0


@cocotb.test()
async def test_ready_after_reset(dut):
    """PREADY stays low in reset and in the first cycle after it, then one wait state."""
    bench = Bench(dut)
    await bench.start()
    dut.apb_psel_i.value = 1
    dut.apb_penable_i.value = 0
    dut.apb_paddr_i.value = ID
    dut.apb_pwrite_i.value = 0
    dut.apb_pprot_i.value = 1
    dut.rst_ni.value = 0
    dut.accept_enable_i.value = 0
    await RisingEdge(dut.clk_i)
    dut.apb_penable_i.value = 1
    for _ in range(3):
        await ReadOnly()
        assert not get(dut.apb_pready_o)
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ReadOnly()
    assert not get(dut.apb_pready_o)
    await RisingEdge(dut.clk_i)
    dut.accept_enable_i.value = 1
    # The first open cycle is the wait state of the transfer held in its access phase.
    await ReadOnly()
    assert not get(dut.apb_pready_o)
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert get(dut.apb_pready_o)
    assert get(dut.apb_prdata_o) == 0x554B4D31
    await RisingEdge(dut.clk_i)
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def test_wait_state_and_sample_cycle(dut):
    """One wait state per access, reads sampled in it, writes acting on the completing edge."""
    bench = Bench(dut)
    await bench.start()
    box_bits = (1 << NUM_BOXES) - 1
    values = {"setup": 0x1111_1111 & box_bits, "wait": 0x2222_2222 & box_bits,
              "complete": 0x4444_4444 & box_bits}

    def drive(phase):
        return lambda: setattr(dut.fabric_all_stagem_active_i, "value", values[phase])

    value, error = await bench.access(STAGEM_ACTIVE, False, setup_hook=drive("setup"),
                                      access_hook=drive("wait"), complete_hook=drive("complete"))
    dut.fabric_all_stagem_active_i.value = 0
    assert not error
    assert value == values["wait"], f"STAGEM_ACTIVE read {value:#x}, wait-state value {values['wait']:#x}"

    # Back to back, with PSEL held between transfers
    for addr in (ID, STAGEM_ACTIVE, VERSION, 0x00C):
        value, error = await bench.access(addr, False)
        assert error == (addr == 0x00C)
        if addr == ID:
            assert value == 0x554B4D31

    # A commit acts on the edge that completes its write, not on the wait state's edge.
    await bench.write(WATCHDOG_LIMIT, 700)
    before = get(dut.csr_all_cfg_o)
    dut.apb_psel_i.value = 1
    dut.apb_penable_i.value = 0
    dut.apb_paddr_i.value = CFG_COMMIT
    dut.apb_pwrite_i.value = 1
    dut.apb_pwdata_i.value = 1
    dut.apb_pstrb_i.value = 0xF
    dut.apb_pprot_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.apb_penable_i.value = 1
    await ReadOnly()
    assert not get(dut.apb_pready_o) and not get(dut.apb_pslverr_o)
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert get(dut.apb_pready_o) and not get(dut.apb_pslverr_o)
    assert get(dut.csr_all_cfg_o) == before, "CFG_COMMIT acted before its transfer completed"
    await RisingEdge(dut.clk_i)
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0
    await ReadOnly()
    assert not get(dut.apb_pready_o)
    assert get(dut.csr_all_cfg_o) != before, "CFG_COMMIT did not act on its completing edge"
    await RisingEdge(dut.clk_i)
    assert await bench.read(WATCHDOG_LIMIT_ACTIVE) == 700


@cocotb.test()
async def test_interrupts_and_counts(dut):
    """RW1C interrupt status, irq, per-port status counts and firewall record."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)

    # Refusals count in the low half and every other report code in the high half.
    refused = [0] * NUM_PORTS
    aborted = [0] * NUM_PORTS
    for _ in range(300):
        vector = 0
        codes = 0
        for port in range(NUM_PORTS):
            if rng.random() < 0.1:
                code = rng.randrange(8)
                vector |= 1 << port
                codes |= code << (3 * port)
                if code in REFUSAL_CODES:
                    refused[port] += 1
                else:
                    aborted[port] += 1
        dut.tx_status_valid_i.value = vector
        dut.tx_status_code_i.value = codes
        await RisingEdge(dut.clk_i)
    dut.tx_status_valid_i.value = 0
    dut.tx_status_code_i.value = 0
    await RisingEdge(dut.clk_i)
    for port in range(0, NUM_PORTS, 5):
        expected = (aborted[port] << 16) | refused[port]
        assert await bench.read(STATUS_COUNT + 4 * port) == expected
        assert await bench.read(STATUS_COUNT + 4 * port) == 0

    status = await bench.read(IRQ_STATUS)
    assert status == 1 << 5
    assert not get(dut.irq_o)
    await bench.write(IRQ_ENABLE, 1 << 5)
    await ReadOnly()
    assert get(dut.irq_o)
    await RisingEdge(dut.clk_i)
    await bench.write(IRQ_STATUS, 1 << 5)
    assert await bench.read(IRQ_STATUS) == 0
    await ReadOnly()
    assert not get(dut.irq_o)
    await RisingEdge(dut.clk_i)

    # Firewall: first event recorded, the rest counted, cleared on read
    width = 2 * NUM_BOXES
    events = [(2, 5, 1), (3, 0, 0), (1, 7, 1), (1, 2, 0)]
    vector = 0
    for stage, box, side in events[:1]:
        vector |= 1 << (stage * width + 2 * box + side)
    dut.fabric_csr_firewall_i.value = vector
    await RisingEdge(dut.clk_i)
    vector = 0
    for stage, box, side in events[1:]:
        vector |= 1 << (stage * width + 2 * box + side)
    dut.fabric_csr_firewall_i.value = vector
    await RisingEdge(dut.clk_i)
    dut.fabric_csr_firewall_i.value = 0
    await bench.cycles(4)
    record = await bench.read(FIREWALL_EVENT)
    assert record == (1 << 31) | (2 << 16) | (5 << 8) | (1 << 4) | 3, f"{record:#x}"
    assert await bench.read(FIREWALL_EVENT) == 0
    assert (await bench.read(IRQ_STATUS)) & 1

    # Simultaneous events keep the lowest stage, then the lowest box input
    vector = 0
    for stage, box, side in events[1:]:
        vector |= 1 << (stage * width + 2 * box + side)
    dut.fabric_csr_firewall_i.value = vector
    await RisingEdge(dut.clk_i)
    dut.fabric_csr_firewall_i.value = 0
    await bench.cycles(4)
    record = await bench.read(FIREWALL_EVENT)
    assert record == (1 << 31) | (1 << 16) | (2 << 8) | (0 << 4) | 2, f"{record:#x}"


@cocotb.test()
async def test_labels_enables_generations(dut):
    """Random label sets, box faults and partition maps against the fault model."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23)
    model = FaultModel()
    masks = [0x3F] * NUM_PORTS
    rounds = 12 if NUM_PORTS >= 64 else 30
    seen = {"criterion": 0, "enable": 0, "cube0": 0, "bump": 0}

    for round_index in range(rounds):
        if round_index % 3 == 1:
            new_masks = random_partition_map(rng)
            status = await partition_command(bench, new_masks, 0, 0x3F)
            assert status & 0x6 == 0x2, f"full-range command status {status:#x}"
            masks = new_masks
            await bench.cycles(PUBLISH_CYCLES)
            # The fault manager republishes when the map changes
            _, cube0_lost = model.publish(list(model.labels), stagem_fault, stage0_fault, force,
                                          masks)
            await check_published(bench, model, cube0_lost)
            for port in range(NUM_PORTS):
                assert await bench.read(PART_MASK_ACTIVE + 4 * port) == masks[port]

        words = []
        for _ in range(NUM_LABELS):
            if rng.random() < 0.5:
                words.append(0)
                continue
            stage = rng.randint(1, LOG_PORTS)
            box = int(rng.random() < 0.3 and stage < LOG_PORTS)
            words.append(label_word(1, box, stage, rng.randrange(NUM_PORTS)))
        stagem_fault = rng.getrandbits(NUM_BOXES) & rng.getrandbits(NUM_BOXES) \
            & rng.getrandbits(NUM_BOXES)
        stage0_fault = rng.getrandbits(NUM_BOXES) & rng.getrandbits(NUM_BOXES) \
            & rng.getrandbits(NUM_BOXES)
        force = rng.random() < 0.2
        for index, word in enumerate(words):
            await bench.write(SW_LABEL + 4 * index, word)
        await bench.write(STAGEM_BOX_FAULT, stagem_fault)
        await bench.write(STAGE0_BOX_FAULT, stage0_fault)
        await bench.write(STAGEM_FORCE, int(force))
        await bench.write(IRQ_STATUS, IRQ_ALL)
        await bench.write(FAULT_COMMIT, 1)
        await bench.cycles(PUBLISH_CYCLES)
        label_event, cube0_lost = model.publish(words, stagem_fault, stage0_fault, force, masks)
        await check_published(bench, model, cube0_lost)
        assert await bench.read(STAGEM_ENABLE) == model.enable
        assert await bench.read(STAGE0_BYPASS) == model.bypass
        for index in range(NUM_LABELS):
            assert await bench.read(LABEL + 4 * index) == model.labels[index]
        assert bool((await bench.read(IRQ_STATUS)) & 2) == label_event
        criterion = await bench.read(CRITERION_FAIL)
        expected = criterion_model(model.labels)
        assert criterion == expected, f"criterion {criterion:#x} != {expected:#x}"
        seen["criterion"] += criterion != 0
        seen["enable"] += model.enable != 0
        seen["cube0"] += cube0_lost
        seen["bump"] += any(model.gen)
    assert all(count > 0 for count in seen.values()), f"weak stimulus: {seen}"


@cocotb.test(skip=NUM_PORTS != 64)
async def test_criterion_reference_cases(dut):
    """Hand-worked label pairs from the reference criterion, worked at 64 ports."""
    bench = Bench(dut)
    await bench.start()
    cases = [
        # Two stage-m output links of one box: both paths of that source are cut
        ([label_word(1, 0, 6, 4), label_word(1, 0, 6, 5)], 1),
        # Same stage, links differing only in bit 0: fails
        ([label_word(1, 0, 3, 0b101010), label_word(1, 0, 3, 0b101011)], 1),
        # Same stage, links differing in bit 1: passes
        ([label_word(1, 0, 3, 0b101000), label_word(1, 0, 3, 0b101010)], 0),
        # Stages 4 and 2: a[5..4] = b[5..4], a[1] = b[1], a0 != b0: fails
        ([label_word(1, 0, 4, 0b110011), label_word(1, 0, 2, 0b111110)], 1),
        # Same pair but a[5..4] != b[5..4]: passes
        ([label_word(1, 0, 4, 0b100011), label_word(1, 0, 2, 0b111110)], 0),
        # Box label with its don't-care bit in the compared range
        ([label_word(1, 1, 4, 0b000001), label_word(1, 0, 2, 0b010000)], 1),
    ]
    for words, expected in cases:
        for index in range(NUM_LABELS):
            await bench.write(SW_LABEL + 4 * index, words[index] if index < len(words) else 0)
        await bench.write(FAULT_COMMIT, 1)
        await bench.cycles(PUBLISH_CYCLES)
        assert (await bench.read(CRITERION_FAIL)) & 1 == expected, f"case {words}"
        assert criterion_model(words + [0] * (NUM_LABELS - len(words))) & 1 == expected


@cocotb.test()
async def test_partition_commands(dut):
    """Valid and invalid region commands, forced-straight boxes."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    active = [0x3F] * NUM_PORTS
    outcomes = {"done": 0, "error": 0}

    # Fixing bit 0 cannot be written, so a region that fixes bit 0 is the bit-0 case
    status = await partition_command(bench, active, 0, 0x3E)
    assert status & 0x306 == 0x104, f"bit-0 region status {status:#x}"

    for trial in range(12 if NUM_PORTS >= 64 else 30):
        regions = [(bits, rng.randrange(NUM_PORTS) & ~bits & 0x3F)
                   for bits in (0x3F, 0x3F & ~(1 << (LOG_PORTS - 1)), 0x3F & ~0x2)]
        fitting = [(bits, base) for bits, base in regions
                   if all(active[port] & ~bits & 0x3F == 0 for port in range(NUM_PORTS)
                          if same_partition(port, base, bits))]
        # Mostly regions that hold whole current partitions, so that commands can pass
        region_bits, base = rng.choice(fitting if rng.random() < 0.8 else regions)
        candidate = random_partition_map(rng, region_bits, base)
        if trial % 3 == 2:
            # Break the new map so one partition is not whole
            port = rng.choice([p for p in range(NUM_PORTS) if same_partition(p, base, region_bits)])
            candidate[port] ^= 1 << rng.randrange(1, LOG_PORTS)
        shadow = list(active)
        for port in range(NUM_PORTS):
            if same_partition(port, base, region_bits):
                shadow[port] = candidate[port] | 1
        expected_ok = region_ok(active, shadow, base, region_bits)
        status = await partition_command(bench, shadow, base, region_bits)
        if expected_ok:
            assert status & 0x6 == 0x2, f"trial {trial}: status {status:#x}, expected done"
            active = shadow
            outcomes["done"] += 1
        else:
            assert status & 0x306 == 0x104, f"trial {trial}: status {status:#x}, expected error 1"
            outcomes["error"] += 1
        for port in range(NUM_PORTS):
            assert field(get(dut.part_all_free_mask_o), port, 6) == active[port]
        forced = get(dut.part_fabric_forced_o)
        expected = forced_model(active)
        for stage in range(LOG_PORTS + 1):
            assert field(forced, stage, NUM_BOXES) == expected[stage], f"forced boxes, stage {stage}"

    dut._log.info("partition commands: %s", outcomes)
    assert outcomes["done"] >= 3 and outcomes["error"] >= 2, f"weak stimulus: {outcomes}"

    # A go, a mask write or a timeout write while busy is refused and changes nothing
    await bench.write(PART_TIMEOUT, 300)
    for addr, value in ((PART_MASK, 0x3F), (PART_TIMEOUT, 77),
                        (PART_CMD, (1 << 31) | 0x3F00)):
        await bench.write(PART_CMD, (1 << 31) | 0x3F00)
        _, error = await bench.access(addr, True, value)
        assert error, f"write of {addr:#05x} while busy"
        await bench.cycles(10)
    assert await bench.read(PART_TIMEOUT) == 300


@cocotb.test()
async def test_token(dut):
    """One multicast token per partition, round robin, quiet time after release."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(31)
    masks = random_partition_map(rng)
    status = await partition_command(bench, masks, 0, 0x3F)
    assert status & 0x6 == 0x2

    def members(port):
        return [other for other in range(NUM_PORTS) if same_partition(port, other, masks[port])]

    partitions = {min(members(port)): members(port) for port in range(NUM_PORTS)}
    request = 0
    hold_left = {}
    release = 0
    present = 0
    grant_order = {base: [] for base in partitions}
    quiet = {base: 10**6 for base in partitions}
    last_release = {base: None for base in partitions}
    wanted = {port: 0 for port in range(NUM_PORTS)}
    pending_since = {}

    for cycle in range(3000):
        await ReadOnly()
        grant = get(dut.part_tx_token_grant_o)
        await RisingEdge(dut.clk_i)
        for base, ports in partitions.items():
            holders = [port for port in ports if (grant >> port) & 1]
            assert len(holders) <= 1, f"two grants in partition {base}: {holders}"
        release = 0
        for port in range(NUM_PORTS):
            base = min(members(port))
            granted = (grant >> port) & 1
            if (request >> port) & 1 and granted:
                if port not in hold_left:
                    hold_left[port] = rng.randint(1, 20)
                    assert last_release[base] is None or quiet[base] >= TOKEN_QUIET_CYCLES, \
                        f"grant to {port} after {quiet[base]} quiet cycles"
                    previous = grant_order[base][-1] if grant_order[base] else None
                    if previous is not None:
                        ring = sorted(partitions[base])
                        step = ring.index(previous)
                        between = []
                        for offset in range(1, len(ring)):
                            candidate = ring[(step + offset) % len(ring)]
                            if candidate == port:
                                break
                            between.append(candidate)
                        skipped = [other for other in between
                                   if other in pending_since and cycle - pending_since[other] > 4]
                        assert not skipped, f"round robin skipped {skipped} for {port}"
                    grant_order[base].append(port)
                    pending_since.pop(port, None)
                hold_left[port] -= 1
                if hold_left[port] == 0:
                    release |= 1 << port
                    request &= ~(1 << port)
                    del hold_left[port]
                    last_release[base] = cycle
                    quiet[base] = -1
            elif not (request >> port) & 1 and rng.random() < 0.05:
                request |= 1 << port
                pending_since[port] = cycle
                wanted[port] += 1
            if port in pending_since:
                assert cycle - pending_since[port] < 64 * 60, f"port {port} starved"
        # Presence stays on for a while after a release, as a worm drains
        present = 0
        for base, ports in partitions.items():
            if last_release[base] is not None and cycle - last_release[base] < rng.randint(0, 6):
                present |= 1 << rng.choice(ports)
        for base, ports in partitions.items():
            part_present = any((present >> port) & 1 for port in ports)
            quiet[base] = 0 if part_present or quiet[base] < 0 else quiet[base] + 1
        dut.tx_part_token_request_i.value = request
        dut.tx_part_token_release_i.value = release
        dut.fabric_part_mcast_present_i.value = present & 0x5555555555555555
        dut.rx_part_mcast_present_i.value = present & ~0x5555555555555555 & ((1 << NUM_PORTS) - 1)

    total = sum(len(order) for order in grant_order.values())
    assert total > 50, f"only {total} grants"


@cocotb.test()
async def test_publication_latency(dut):
    """Edges from the completing write to the published state, as stated in the register note."""
    bench = Bench(dut)
    await bench.start()

    async def edges_until(signal, start_value):
        start = bench.cycle
        while bench.cycle - start < 50:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if get(signal) != start_value:
                return bench.cycle - start
        raise AssertionError(f"{signal._name} did not change within 50 cycles")

    await bench.write(SW_LABEL, label_word(1, 0, 2, 1))
    await bench.write(SW_LABEL + 4, label_word(1, 0, 1, 0))
    labels = get(dut.fault_all_labels_o)
    await bench.write(FAULT_COMMIT, 1)
    assert await edges_until(dut.fault_all_labels_o, labels) == LABELS_EDGE
    await bench.cycles(4)
    criterion = get(dut.u_fault_mgr.fault_csr_criterion_fail_o)
    await bench.write(SW_LABEL, label_word(1, 0, 2, 0))
    await bench.write(FAULT_COMMIT, 1)
    assert await edges_until(dut.u_fault_mgr.fault_csr_criterion_fail_o, criterion) == CRITERION_EDGE

    await RisingEdge(dut.clk_i)
    masks = get(dut.part_all_free_mask_o)
    gens = get(dut.fault_all_gen_o)
    assert gens != 0, "the two commits above must have moved the generations"
    for port in range(NUM_PORTS):
        await bench.write(PART_MASK + 4 * port, 0x3D)
    await bench.write(PART_CMD, (1 << 31) | (0x3F << 8))
    start = bench.cycle
    assert await edges_until(dut.part_all_free_mask_o, masks) == MASKS_EDGE
    assert bench.cycle - start + await edges_until(dut.fault_all_gen_o, gens) == MASKS_EDGE + 1
    # the region stays held until the fault manager's pulse, and done follows it
    assert bench.cycle - start + await edges_until(
        dut.u_fault_mgr.fault_part_published_o, 0) == PULSE_EDGE
    assert bench.cycle - start + await edges_until(dut.u_part_ctl.part_csr_done_o, 0) == DONE_EDGE
    await RisingEdge(dut.clk_i)
    for _ in range(3):
        status = await bench.read(PART_STATUS)
        assert status & 0x7 in (0x1, 0x2)


@cocotb.test()
async def test_reset_mid_update(dut):
    """Reset during a fault update and during a partition command returns to reset state."""
    bench = Bench(dut)
    await bench.start()
    for delay in (1, 2, 3):
        # Status that a reset must clear
        await bench.write(RETRY_LIMIT, 3)
        await bench.write(CFG_COMMIT, 1)
        await bench.write(IRQ_ENABLE, IRQ_ALL)
        dut.tx_event_i.value = event_vector({5: 0b0010})
        dut.rx_event_i.value = event_vector({NUM_PORTS - 1: 0b1000})
        dut.tx_status_valid_i.value = 1 << 7
        await RisingEdge(dut.clk_i)
        dut.tx_event_i.value = 0
        dut.rx_event_i.value = 0
        dut.tx_status_valid_i.value = 0
        await RisingEdge(dut.clk_i)
        assert get(dut.irq_o)
        await bench.write(SW_LABEL, label_word(1, 0, 3, 9))
        await bench.write(STAGE0_BOX_FAULT, 1)
        for port in range(NUM_PORTS):
            await bench.write(PART_MASK + 4 * port, 0x3B)
        await bench.write(PART_CMD, (1 << 31) | (0x3F << 8))
        await bench.write(FAULT_COMMIT, 1)
        await bench.cycles(delay)
        dut.rst_ni.value = 0
        dut.accept_enable_i.value = 0
        await bench.cycles(2)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        dut.accept_enable_i.value = 1
        await bench.cycles(10)
        await ReadOnly()
        assert get(dut.fault_all_labels_o) == 0
        assert get(dut.fault_all_stage0_bypass_o) == 0
        assert get(dut.fault_all_gen_o) == 0
        assert get(dut.part_all_free_mask_o) == (1 << (6 * NUM_PORTS)) - 1
        assert get(dut.part_fabric_forced_o) == 0
        await RisingEdge(dut.clk_i)
        assert await bench.read(PART_STATUS) == 0
        assert await bench.read(SW_LABEL) == 0
        assert await bench.read(PART_MASK) == 0x3F
        assert not get(dut.irq_o)
        for addr in (IRQ_STATUS, IRQ_ENABLE, LINK_EVENT + 4 * 5, LINK_EVENT + 4 * (NUM_PORTS - 1),
                     LINK_EVENT_PORTS_LO, LINK_EVENT_PORTS_HI, STATUS_COUNT + 4 * 7,
                     STAGE0_BOX_FAULT):
            assert await bench.read(addr) == 0, f"{addr:#05x} after reset"
        for addr in (RETRY_LIMIT, RETRY_LIMIT_ACTIVE):
            assert await bench.read(addr) == RW_RESET[RETRY_LIMIT][0], f"{addr:#05x} after reset"


@cocotb.test()
async def test_generation_cases(dut):
    """Directed label moves with the stage-m boxes forced on, so only labels move generations."""
    bench = Bench(dut)
    await bench.start()
    half = NUM_PORTS // 2
    top_bit = LOG_PORTS - 1
    masks = [0x3F & ~(1 << top_bit)] * NUM_PORTS
    status = await partition_command(bench, masks, 0, 0x3F)
    assert status & 0x6 == 0x2
    await bench.write(STAGEM_FORCE, 1)
    await bench.write(FAULT_COMMIT, 1)
    await bench.cycles(PUBLISH_CYCLES)

    def gens():
        value = get(dut.fault_all_gen_o)
        return [field(value, port, 2) for port in range(NUM_PORTS)]

    async def commit_label(word):
        before = gens()
        await bench.write(SW_LABEL + 12, word)
        await bench.write(FAULT_COMMIT, 1)
        await bench.cycles(PUBLISH_CYCLES)
        after = gens()
        low = {(after[port] - before[port]) % 4 for port in range(half)}
        high = {(after[port] - before[port]) % 4 for port in range(half, NUM_PORTS)}
        return low, high

    # Added in the lower half, moved to the upper half, cleared
    assert await commit_label(label_word(1, 0, 2, 3)) == ({1}, {0})
    assert await commit_label(label_word(1, 0, 2, half + 3)) == ({1}, {1})
    assert await commit_label(0) == ({0}, {1})
    # A box label of a forced stage covers one link in each half
    if top_bit >= 2:
        assert await commit_label(label_word(1, 1, top_bit, 5)) == ({1}, {1})


@cocotb.test()
async def test_same_cycle_collisions(dut):
    """A hardware event in the cycle of a clearing access is kept."""
    bench = Bench(dut)
    await bench.start()
    port = NUM_PORTS - 3
    width = 2 * NUM_BOXES

    dut.tx_status_code_i.value = 1 << (3 * port)  # code 1, a refusal

    def report():
        dut.tx_status_valid_i.value = 1 << port

    def quiet():
        dut.tx_status_valid_i.value = 0
        dut.fabric_csr_firewall_i.value = 0

    # Interrupt status: clear and set of bit 5 in one cycle
    dut.tx_status_valid_i.value = 1 << port
    await RisingEdge(dut.clk_i)
    dut.tx_status_valid_i.value = 0
    await RisingEdge(dut.clk_i)
    assert (await bench.read(IRQ_STATUS)) & 0x20
    _, error = await bench.access(IRQ_STATUS, True, 0x20, complete_hook=report)
    quiet()
    assert not error
    assert (await bench.read(IRQ_STATUS)) & 0x20, "status event lost under its own clear"
    await bench.write(IRQ_STATUS, IRQ_ALL)
    assert await bench.read(IRQ_STATUS) == 0

    # Status count: the clearing read sees the old count, the new report starts at 1
    value, _ = await bench.access(STATUS_COUNT + 4 * port, False, access_hook=report,
                                  complete_hook=quiet)
    assert value == 2, f"count before the read {value}"
    assert await bench.read(STATUS_COUNT + 4 * port) == 1

    # Firewall record: an event reaching the record as it is read starts a new record
    dut.fabric_csr_firewall_i.value = 1 << (1 * width + 3)
    await RisingEdge(dut.clk_i)
    dut.fabric_csr_firewall_i.value = 0
    await bench.cycles(3)

    def firewall_event():
        dut.fabric_csr_firewall_i.value = 1 << (2 * width + 6)

    value, _ = await bench.access(FIREWALL_EVENT, False, setup_hook=firewall_event,
                                  access_hook=quiet)
    assert value == (1 << 31) | (1 << 16) | (1 << 8) | (1 << 4), f"{value:#x}"
    assert await bench.read(FIREWALL_EVENT) == (1 << 31) | (2 << 16) | (3 << 8), \
        "event lost under the clearing read"
    assert await bench.read(FIREWALL_EVENT) == 0


@cocotb.test()
async def test_register_header(dut):
    """Every register address in the C header names the register of the same address here."""
    header = (Path(__file__).resolve().parents[3] / "sw" / "uk_min_regs.h").read_text()
    defines = {}
    for name, value in re.findall(r"#define UK_(\w+?)(?:\(\w\))?\s+\(?(0x[0-9A-F]+)u", header):
        defines.setdefault(name, int(value, 16))
    expected = {name: value for name, value in globals().items()
                if isinstance(value, int) and name.isupper() and name in REGISTER_NAMES}
    missing = sorted(set(expected) - set(defines))
    assert not missing, f"registers missing from the header: {missing}"
    for name, address in expected.items():
        assert defines[name] == address, f"UK_{name} is {defines[name]:#05x}, map {address:#05x}"
    # Every named address in the header is mapped: it reads without an error.
    bench = Bench(dut)
    await bench.start()
    for name, address in expected.items():
        _, error = await bench.access(address, False)
        assert not error, f"UK_{name} at {address:#05x} is not mapped"


@cocotb.test()
async def test_active_configuration(dut):
    """Shadow and active copies of the five timers read back apart until CFG_COMMIT."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(43)
    values = {addr: rng.randrange(1, RW_RESET[addr][1] + 1) for addr in CFG_SHADOWS}
    for addr, value in values.items():
        await bench.write(addr, value)
    for addr, active in zip(CFG_SHADOWS, CFG_ACTIVE):
        assert await bench.read(addr) == values[addr]
        assert await bench.read(active) == RW_RESET[addr][0], "active copy moved before commit"
    # A commit whose bit 0 is not written does nothing.
    await bench.write(CFG_COMMIT, 1, strobe=0x2)
    await bench.write(CFG_COMMIT, 0)
    assert await bench.read(WATCHDOG_LIMIT_ACTIVE) == RW_RESET[WATCHDOG_LIMIT][0]
    await bench.write(CFG_COMMIT, 1)
    for addr, active in zip(CFG_SHADOWS, CFG_ACTIVE):
        assert await bench.read(active) == values[addr], f"active copy {active:#05x}"


@cocotb.test()
async def test_watchdog_fault_rule(dut):
    """The watchdog cannot be off while faults are in use, nor faults committed while it is off."""
    bench = Bench(dut)
    await bench.start()

    async def commit(addr):
        _, error = await bench.access(addr, True, 1)
        await bench.cycles(8)
        return not error

    async def clear_fault_shadow():
        for index in range(NUM_LABELS):
            await bench.write(SW_LABEL + 4 * index, 0)
        for addr in (STAGEM_FORCE, STAGEM_BOX_FAULT, STAGE0_BOX_FAULT):
            await bench.write(addr, 0)

    async def published_clear():
        await ReadOnly()
        clear = (get(dut.fault_all_labels_o) == 0 and get(dut.fault_all_stagem_enable_o) == 0
                 and get(dut.fault_all_stage0_bypass_o) == 0)
        await RisingEdge(dut.clk_i)
        return clear

    # No faults: the watchdog may be turned off.
    await bench.write(WATCHDOG_LIMIT, 0)
    assert await commit(CFG_COMMIT)
    assert await bench.read(WATCHDOG_LIMIT_ACTIVE) == 0

    # With it off, every kind of fault in the shadow refuses the commit.
    shadows = [(SW_LABEL + 4 * 5, label_word(1, 0, 3, 17)),
               (SW_LABEL, label_word(1, 1, 2, 40)),
               (STAGEM_BOX_FAULT, 1 << (NUM_BOXES - 1)),
               (STAGE0_BOX_FAULT, 1 << 3),
               (STAGEM_FORCE, 1)]
    for addr, value in shadows:
        await bench.write(addr, value)
        irq = await bench.read(IRQ_STATUS)
        assert not await commit(FAULT_COMMIT), f"fault commit with {addr:#05x} set was taken"
        assert await published_clear(), "a refused commit reached the fault manager"
        assert await bench.read(IRQ_STATUS) == irq
        await bench.write(addr, 0)

    # Labels the fault manager would not hold activate nothing and pass.
    await bench.write(SW_LABEL + 4 * 2, label_word(1, 0, 0, 9))
    await bench.write(SW_LABEL + 4 * 3, label_word(0, 1, 4, 9))
    await bench.write(SW_LABEL + 4 * 4, label_word(1, 0, 7, 9))
    assert await commit(FAULT_COMMIT)
    assert await published_clear()
    await clear_fault_shadow()

    # Watchdog on, a fault committed: turning the watchdog off is refused at once, before
    # the fault manager has published anything.
    await bench.write(WATCHDOG_LIMIT, 100)
    assert await commit(CFG_COMMIT)
    await bench.write(STAGE0_BOX_FAULT, 1 << 2)
    await bench.access(FAULT_COMMIT, True, 1)
    committed = bench.cycle
    await bench.write(WATCHDOG_LIMIT, 0)
    _, error = await bench.access(CFG_COMMIT, True, 1)
    assert error, "watchdog turned off right after a fault commit"
    # the bypass is published in step two, after the LABELS_EDGE-th edge from the commit
    await bench.cycles(max(0, LABELS_EDGE - (bench.cycle - committed)))
    assert await bench.read(STAGE0_BYPASS) == 1 << 2
    assert not await commit(CFG_COMMIT)
    assert await bench.read(WATCHDOG_LIMIT_ACTIVE) == 100
    # Other fields of a refused commit stay as they were too.
    await bench.write(RETRY_LIMIT, 9)
    assert not await commit(CFG_COMMIT)
    assert await bench.read(RETRY_LIMIT_ACTIVE) == RW_RESET[RETRY_LIMIT][0]

    # Faults cleared: the refusal lasts until the published state is clear as well.
    await bench.write(STAGE0_BOX_FAULT, 0)
    await bench.access(FAULT_COMMIT, True, 1)
    _, error = await bench.access(CFG_COMMIT, True, 1)
    assert error, "watchdog turned off while the bypass was still published"
    await bench.cycles(PUBLISH_CYCLES)
    assert await published_clear()
    assert await commit(CFG_COMMIT)
    assert await bench.read(WATCHDOG_LIMIT_ACTIVE) == 0
    assert await bench.read(RETRY_LIMIT_ACTIVE) == 9

    # Force and a label also count as in use, and a commit with nonzero limit always passes.
    await bench.write(WATCHDOG_LIMIT, 64)
    assert await commit(CFG_COMMIT)
    await bench.write(SW_LABEL + 4 * 7, label_word(1, 0, LOG_PORTS, 33))
    assert await commit(FAULT_COMMIT)
    await bench.write(SW_LABEL + 4 * 7, 0)
    await bench.write(WATCHDOG_LIMIT, 0)
    assert not await commit(CFG_COMMIT), "watchdog turned off with a label published"
    await bench.write(WATCHDOG_LIMIT, 65)
    assert await commit(CFG_COMMIT)
    assert await bench.read(WATCHDOG_LIMIT_ACTIVE) == 65


def event_vector(events):
    """Packed uk_link_event_t per port, fields parity, misroute, watchdog, overflow from the MSB."""
    vector = 0
    for port, bits in events.items():
        packed = ((bits & 1) << 3) | (((bits >> 1) & 1) << 2) | (((bits >> 2) & 1) << 1) | \
            ((bits >> 3) & 1)
        vector |= packed << (4 * port)
    return vector


@cocotb.test()
async def test_link_events(dut):
    """Injection and ejection link events set per-port bits, a summary and an interrupt."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(61)
    sticky = [0] * NUM_PORTS  # bits 3:0 injection, 11:8 ejection, parity first

    for _ in range(200):
        tx_events = {}
        rx_events = {}
        for port in range(NUM_PORTS):
            if rng.random() < 0.02:
                tx_events[port] = 1 << rng.randrange(4)
            if rng.random() < 0.02:
                rx_events[port] = rng.randrange(1, 16)
        for port, bits in tx_events.items():
            sticky[port] |= bits
        for port, bits in rx_events.items():
            sticky[port] |= bits << 8
        dut.tx_event_i.value = event_vector(tx_events)
        dut.rx_event_i.value = event_vector(rx_events)
        await RisingEdge(dut.clk_i)
    dut.tx_event_i.value = 0
    dut.rx_event_i.value = 0
    await RisingEdge(dut.clk_i)

    summary = sum(1 << port for port in range(NUM_PORTS) if sticky[port])
    assert await bench.read(LINK_EVENT_PORTS_LO) == summary & 0xFFFFFFFF
    assert await bench.read(LINK_EVENT_PORTS_HI) == summary >> 32
    for port in range(NUM_PORTS):
        assert await bench.read(LINK_EVENT + 4 * port) == sticky[port], f"port {port}"
    assert await bench.read(IRQ_STATUS) & IRQ_LINK_EVENT

    # Write one to clear, with strobes; a write of zero changes nothing.
    port = next(p for p in range(NUM_PORTS) if sticky[p] & 0xF and sticky[p] & 0xF00)
    await bench.write(LINK_EVENT + 4 * port, 0)
    assert await bench.read(LINK_EVENT + 4 * port) == sticky[port]
    await bench.write(LINK_EVENT + 4 * port, 0xFFFF, strobe=0x1)
    sticky[port] &= ~0xF
    assert await bench.read(LINK_EVENT + 4 * port) == sticky[port]
    await bench.write(LINK_EVENT + 4 * port, 0xFFFFFFFF)
    sticky[port] = 0
    assert await bench.read(LINK_EVENT + 4 * port) == 0
    summary &= ~(1 << port)
    assert await bench.read(LINK_EVENT_PORTS_LO) == summary & 0xFFFFFFFF
    assert await bench.read(LINK_EVENT_PORTS_HI) == summary >> 32

    # An event in the cycle of its own clear keeps the bit.
    await bench.write(IRQ_STATUS, IRQ_ALL)
    await bench.write(IRQ_ENABLE, IRQ_LINK_EVENT)
    await ReadOnly()
    assert not get(dut.irq_o)
    await RisingEdge(dut.clk_i)

    def event():
        dut.rx_event_i.value = event_vector({port: 0b0100})

    _, error = await bench.access(LINK_EVENT + 4 * port, True, 0xF0F, complete_hook=event)
    dut.rx_event_i.value = 0
    assert not error
    assert await bench.read(LINK_EVENT + 4 * port) == 0b0100 << 8
    await ReadOnly()
    assert get(dut.irq_o), "link event did not raise the interrupt"
    await RisingEdge(dut.clk_i)
    await bench.write(IRQ_ENABLE, 0)


@cocotb.test()
async def test_fifo_overflow_record(dut):
    """Box FIFO overflows: the first is recorded, the rest counted, with interrupt bit 7."""
    bench = Bench(dut)
    await bench.start()
    width = 2 * NUM_BOXES
    events = [(4, 9, 0), (0, 3, 1), (6, 1, 1)]
    for stage, box, side in events:
        dut.fabric_csr_overflow_i.value = 1 << (stage * width + 2 * box + side)
        await RisingEdge(dut.clk_i)
    dut.fabric_csr_overflow_i.value = 0
    await bench.cycles(3)
    record = await bench.read(OVERFLOW_EVENT)
    assert record == (1 << 31) | (4 << 16) | (9 << 8) | (0 << 4) | 2, f"{record:#x}"
    assert await bench.read(OVERFLOW_EVENT) == 0
    assert await bench.read(IRQ_STATUS) == IRQ_FIFO_OVERFLOW
    assert await bench.read(FIREWALL_EVENT) == 0


class RecordModel:
    """FIREWALL_EVENT or OVERFLOW_EVENT: first event after a read, later ones counted."""

    def __init__(self):
        self.record = None  # (stage, box input, later events)

    def take(self, events):
        if not events:
            return
        if self.record is None:
            stage, box_input = min(events)
            self.record = (stage, box_input, min(15, len(events) - 1))
        else:
            stage, box_input, count = self.record
            self.record = (stage, box_input, min(15, count + len(events)))

    def word(self):
        if self.record is None:
            return 0
        stage, box_input, count = self.record
        return (1 << 31) | (stage << 16) | ((box_input >> 1) << 8) | ((box_input & 1) << 4) | count


def random_box_events(rng, mode):
    """Box inputs (stage, input) reporting in one cycle, in one of several densities."""
    inputs = 2 * NUM_BOXES
    events = []
    for stage in range(LOG_PORTS + 1):
        if mode == "sparse" and rng.random() < 0.08:
            events.append((stage, rng.randrange(inputs)))
        elif mode == "dense" and rng.random() < 0.5:
            density = rng.random()
            events += [(stage, box_input) for box_input in range(inputs) if rng.random() < density]
        elif mode == "full":
            events += [(stage, box_input) for box_input in range(inputs)]
    return sorted(set(events))


@cocotb.test()
async def test_event_records_random(dut):
    """Random box events of every density against the record model, with clearing reads in traffic."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(29)
    width = 2 * NUM_BOXES
    records = {"fabric_csr_firewall_i": (FIREWALL_EVENT, RecordModel()),
               "fabric_csr_overflow_i": (OVERFLOW_EVENT, RecordModel())}
    # Events driven in one cycle reach the record at the second edge after it. A read
    # returns the record of its wait-state cycle and clears it at the edge that ends that
    # cycle, ahead of the events of that edge.
    driven = []  # per cycle: {signal: events}
    read_phase = None  # (register, cycle of the setup phase)
    sampled = None  # record word of the wait-state cycle
    clears = {}  # edge -> model
    seen = set()  # empty, counting and saturated records read
    mode = "quiet"
    for cycle in range(3000):
        if cycle % 40 == 0:
            mode = rng.choice(["quiet", "sparse", "sparse", "dense", "full"])
        current = {}
        for name in records:
            events = random_box_events(rng, mode) if mode != "quiet" else []
            getattr(dut, name).value = sum(1 << (stage * width + box_input)
                                           for stage, box_input in events)
            current[name] = events
        driven.append(current)

        # APB master: a read of one of the two records about every 15 cycles
        if read_phase is None and rng.random() < 0.07:
            name = rng.choice(list(records))
            read_phase = (name, cycle)
            dut.apb_psel_i.value = 1
            dut.apb_penable_i.value = 0
            dut.apb_pwrite_i.value = 0
            dut.apb_paddr_i.value = records[name][0]
            dut.apb_pprot_i.value = 1
        elif read_phase is not None and read_phase[1] == cycle - 1:
            dut.apb_penable_i.value = 1
        elif read_phase is not None and read_phase[1] == cycle - 1 - APB_WAIT_STATES:
            pass
        elif read_phase is not None:
            dut.apb_psel_i.value = 0
            dut.apb_penable_i.value = 0
            read_phase = None

        # Model state after this cycle's opening edge: clear first, then the events
        # driven two cycles back.
        for name, (_, model) in records.items():
            if clears.get(cycle) is model:
                model.record = None
            if cycle >= 2:
                model.take(driven[cycle - 2][name])

        if read_phase is not None and read_phase[1] == cycle - 1:
            await ReadOnly()
            address, model = records[read_phase[0]]
            assert not get(dut.apb_pready_o), f"cycle {cycle}: no wait state"
            sampled = model.word()
            clears[cycle + 1] = model
            if model.record is None:
                seen.add("empty")
            else:
                seen.add("saturated" if model.record[2] == 15 else "counting")
        elif read_phase is not None and read_phase[1] == cycle - 1 - APB_WAIT_STATES:
            await ReadOnly()
            address, model = records[read_phase[0]]
            assert get(dut.apb_pready_o), f"cycle {cycle}: PREADY low after the wait state"
            assert not get(dut.apb_pslverr_o)
            value = get(dut.apb_prdata_o)
            assert value == sampled, \
                f"cycle {cycle}: {address:#05x} read {value:#x}, model {sampled:#x}"
        await RisingEdge(dut.clk_i)
    for name in records:
        getattr(dut, name).value = 0
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0
    assert seen == {"empty", "counting", "saturated"}, f"records read: {seen}"


class PortLinkCounts:
    """Leaky error counts of the injection and ejection links, without leak ticks."""

    def __init__(self, threshold):
        self.threshold = threshold
        self.count = {}  # (port, side) -> count, side 0 injection and 1 ejection

    def event(self, port, side):
        key = (port, side)
        self.count[key] = min(self.threshold, self.count.get(key, 0) + 1)

    def faults(self):
        if self.threshold == 0:
            return 0
        ports = {port for (port, _), count in self.count.items() if count >= self.threshold}
        return sum(1 << port for port in ports)


@cocotb.test()
async def test_port_link_faults(dut):
    """PORT_FAULT bits and interrupt bit 8 follow the port link counts of the counting rule."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(73)
    threshold = 3
    leak_period = 20
    model = PortLinkCounts(threshold)

    async def configure(fault_threshold, leak):
        await bench.write(FAULT_THRESHOLD, fault_threshold)
        await bench.write(LEAK_PERIOD, leak)
        await bench.write(CFG_COMMIT, 1)

    async def port_faults():
        return await bench.read(PORT_FAULT_LO) | (await bench.read(PORT_FAULT_HI) << 32)

    async def events(links, kinds=0b0001):
        """One cycle with events of the given kinds on (port, side) links."""
        tx = {port: kinds for port, side in links if side == 0}
        rx = {port: kinds for port, side in links if side == 1}
        dut.tx_event_i.value = event_vector(tx)
        dut.rx_event_i.value = event_vector(rx)
        await RisingEdge(dut.clk_i)
        dut.tx_event_i.value = 0
        dut.rx_event_i.value = 0
        for port, side in links:
            model.event(port, side)

    async def reach(port, side, gap, address):
        """Count a link up to the threshold and read address gap edges after its last event."""
        await events([(port, side)], kinds=0b1111)  # four kinds in one cycle count once
        for _ in range(threshold - 2):
            await events([(port, side)])
        await bench.cycles(6)
        assert not (await port_faults()) >> port & 1, f"port {port} set below the threshold"
        await events([(port, side)])
        await bench.cycles(gap)
        return await bench.read(address)

    await configure(threshold, 0)
    await bench.write(IRQ_ENABLE, IRQ_PORT_FAULT)

    # Exact latency: the bit and the interrupt read 1 after the 3rd edge, not the 2nd.
    ports = [5, 9, 12, 40 % NUM_PORTS]
    value = await reach(ports[0], 0, 0, PORT_FAULT_LO)
    assert not value >> ports[0] & 1, "port fault bit set after the 2nd edge"
    assert (await port_faults()) == model.faults()
    await ReadOnly()
    assert get(dut.irq_o), "interrupt bit 8 enabled but irq_o low"
    await RisingEdge(dut.clk_i)
    # A bit that stays high raises no new interrupt once cleared.
    await bench.write(IRQ_STATUS, IRQ_PORT_FAULT)
    await bench.cycles(4)
    assert not await bench.read(IRQ_STATUS) & IRQ_PORT_FAULT
    value = await reach(ports[1], 1, 0, IRQ_STATUS)
    assert not value & IRQ_PORT_FAULT, "interrupt bit 8 set after the 2nd edge"
    assert await bench.read(IRQ_STATUS) & IRQ_PORT_FAULT
    await bench.write(IRQ_STATUS, IRQ_PORT_FAULT)
    value = await reach(ports[2], 1, 1, PORT_FAULT_LO)
    assert value >> ports[2] & 1, "port fault bit not set after the 3rd edge"
    await bench.write(IRQ_STATUS, IRQ_PORT_FAULT)
    value = await reach(ports[3], 0, 1, IRQ_STATUS)
    assert value & IRQ_PORT_FAULT, "interrupt bit 8 not set after the 3rd edge"
    assert (await port_faults()) == model.faults()

    # A threshold of 0 turns every bit off, and the counts show again when it is restored.
    await configure(0, 0)
    await bench.cycles(4)
    assert await port_faults() == 0
    await bench.write(IRQ_STATUS, IRQ_ALL)
    await configure(threshold, 0)
    await bench.cycles(4)
    assert await port_faults() == model.faults()
    assert await bench.read(IRQ_STATUS) & IRQ_PORT_FAULT

    # The first leak tick takes every bit down, and the counts drain to 0.
    await configure(threshold, leak_period)
    await bench.cycles(leak_period + 4)
    assert await port_faults() == 0, "a port fault bit outlived the leak tick"
    await bench.cycles(threshold * leak_period)
    await configure(threshold, 0)
    model = PortLinkCounts(threshold)
    await events([(ports[0], 0)])
    await bench.cycles(4)
    assert await port_faults() == 0

    # Random events on every link, against the model
    await bench.write(IRQ_STATUS, IRQ_ALL)
    for _ in range(300):
        links = [(port, side) for port in range(NUM_PORTS) for side in (0, 1)
                 if rng.random() < 0.006]
        await events(links, kinds=rng.randrange(1, 16))
    await bench.cycles(4)
    expected = model.faults()
    assert expected and expected != (1 << NUM_PORTS) - 1, f"weak stimulus: {expected:#x}"
    assert await port_faults() == expected
    assert await bench.read(IRQ_STATUS) & IRQ_PORT_FAULT
    await bench.write(IRQ_ENABLE, 0)


@cocotb.test()
async def test_retry_limit_reset(dut):
    """The retry limit is on after reset, at the value derived from the recovery bound."""
    # Four expiries of the reset timeout outlast the recovery bound plus a resend round
    # trip of about 60 cycles, the figures the register note derives the value from.
    assert RETRY_LIMIT_RESET * RETRANS_TIMEOUT_RESET > RECOVERY_BOUND + 60
    header = (Path(__file__).resolve().parents[3] / "sw" / "uk_min_regs.h").read_text()
    match = re.search(r"#define UK_RETRY_LIMIT_RESET\s+(\d+)u", header)
    assert match and int(match.group(1)) == RETRY_LIMIT_RESET, "header reset value"
    bench = Bench(dut)
    await bench.start()
    await ReadOnly()
    # uk_cfg_t: retry limit in [27:24]
    assert (get(dut.csr_all_cfg_o) >> 24) & 0xF == RETRY_LIMIT_RESET
    await RisingEdge(dut.clk_i)
    assert await bench.read(RETRY_LIMIT) == RETRY_LIMIT_RESET
    assert await bench.read(RETRY_LIMIT_ACTIVE) == RETRY_LIMIT_RESET

    # Turned off by software, back at 4 after the next reset
    await bench.write(RETRY_LIMIT, 0)
    await bench.write(CFG_COMMIT, 1)
    assert await bench.read(RETRY_LIMIT_ACTIVE) == 0
    dut.rst_ni.value = 0
    dut.accept_enable_i.value = 0
    await bench.cycles(2)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    dut.accept_enable_i.value = 1
    await RisingEdge(dut.clk_i)
    assert await bench.read(RETRY_LIMIT) == RETRY_LIMIT_RESET
    assert await bench.read(RETRY_LIMIT_ACTIVE) == RETRY_LIMIT_RESET


async def start_command(bench, masks, base, region_mask):
    """Shadow masks and the go, returning right after the edge that completes the go."""
    for port in range(NUM_PORTS):
        await bench.write(PART_MASK + 4 * port, masks[port])
    await bench.write(PART_CMD, (1 << 31) | (region_mask << 8) | base)


async def wait_not_busy(bench, reads=100):
    for _ in range(reads):
        status = await bench.read(PART_STATUS)
        if not status & 1:
            return status
    raise AssertionError("partition command stayed busy")


def active_masks(dut):
    value = get(dut.part_all_free_mask_o)
    return [field(value, port, 6) for port in range(NUM_PORTS)]


@cocotb.test()
async def test_part_abort(dut):
    """PART_CMD bit 30 aborts a running command with code 3, and does nothing while idle."""
    bench = Bench(dut)
    await bench.start()
    whole = [0x3F] * NUM_PORTS
    halves = [0x3F & ~(1 << (LOG_PORTS - 1))] * NUM_PORTS
    all_ports = (1 << NUM_PORTS) - 1
    abort_word = 1 << 30
    await bench.write(IRQ_ENABLE, IRQ_ALL)

    # While waiting for drain behind a stopped tile, with timeout 0
    dut.tx_part_idle_i.value = all_ports & ~(1 << 3)
    await start_command(bench, halves, 0, 0x3F)
    await bench.cycles(40)
    await ReadOnly()
    assert get(dut.part_tx_hold_o) == all_ports, "region not held while draining"
    await RisingEdge(dut.clk_i)
    assert await bench.read(PART_STATUS) & 1
    _, error = await bench.access(PART_CMD, True, (1 << 31) | 0x3F00, strobe=0x7)
    assert error, "a busy write whose bit 30 is not written is refused"
    _, error = await bench.access(PART_CMD, True, abort_word)
    assert not error, "abort refused while busy"
    # Taken by the controller in the cycle after the write, released on the next edge
    await ReadOnly()
    assert get(dut.part_tx_hold_o) == all_ports
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert get(dut.part_tx_hold_o) == 0, "region still held after the abort"
    await RisingEdge(dut.clk_i)
    status = await bench.read(PART_STATUS)
    assert status == 0x304, f"status {status:#x} after an abort"
    assert active_masks(dut) == whole
    irq = await bench.read(IRQ_STATUS)
    assert irq & (1 << 4) and not irq & (1 << 3), f"IRQ_STATUS {irq:#x}"
    await bench.write(IRQ_STATUS, IRQ_ALL)

    # The region resumes: the same command passes once the tile runs again
    dut.tx_part_idle_i.value = all_ports
    await start_command(bench, halves, 0, 0x3F)
    assert await wait_not_busy(bench) & 0x306 == 0x2
    assert active_masks(dut) == halves

    # In the cycle of the switch. On an idle region the masks change on the 7th edge after
    # the go, so an abort completing on the 6th edge meets the switch and wins, and one on
    # the 7th comes after it. A transfer started after `gap` idle edges completes on edge
    # gap + 2 + APB_WAIT_STATES.
    for gap, expected in ((4 - APB_WAIT_STATES, "aborted"), (5 - APB_WAIT_STATES, "done")):
        before = active_masks(dut)
        target = whole if before == halves else halves
        await start_command(bench, target, 0, 0x3F)
        await bench.cycles(gap)
        _, error = await bench.access(PART_CMD, True, abort_word)
        assert not error, f"abort after {gap} edges refused"
        status = await wait_not_busy(bench)
        if expected == "aborted":
            assert status == 0x304, f"gap {gap}: status {status:#x}"
            assert active_masks(dut) == before
        else:
            assert status & 0x306 == 0x2, f"gap {gap}: status {status:#x}"
            assert active_masks(dut) == target

    # While idle, bit 30 alone is no error and keeps the last result, and bit 30 with the
    # go starts a command as usual
    before = active_masks(dut)
    last = await bench.read(PART_STATUS)
    _, error = await bench.access(PART_CMD, True, abort_word)
    assert not error, "abort while idle answered PSLVERR"
    await bench.cycles(12)
    assert await bench.read(PART_STATUS) == last
    assert active_masks(dut) == before
    target = whole if before == halves else halves
    await start_command(bench, target, 0, 0x3F)
    await bench.write(PART_CMD, abort_word | (1 << 31))  # busy: only the abort is taken
    assert await wait_not_busy(bench) == 0x304
    for port in range(NUM_PORTS):
        await bench.write(PART_MASK + 4 * port, target[port])
    await bench.write(PART_CMD, abort_word | (1 << 31) | 0x3F00)
    assert await wait_not_busy(bench) & 0x306 == 0x2
    assert active_masks(dut) == target

    # While waiting for publication: ignored, done once published. Switch done is held low,
    # so the fault manager's update after the switch waits and the region stays held.
    dut.fabric_fault_switch_done_i.value = 0
    before = active_masks(dut)
    target = whole if before == halves else halves
    await start_command(bench, target, 0, 0x3F)
    await bench.cycles(12)
    await ReadOnly()
    assert active_masks(dut) == target and get(dut.part_tx_hold_o) == all_ports
    await RisingEdge(dut.clk_i)
    _, error = await bench.access(PART_CMD, True, abort_word)
    assert not error
    await bench.cycles(40)
    await ReadOnly()
    assert get(dut.part_tx_hold_o) == all_ports and get(dut.u_part_ctl.part_csr_busy_o)
    await RisingEdge(dut.clk_i)
    dut.fabric_fault_switch_done_i.value = 1
    assert await wait_not_busy(bench) & 0x306 == 0x2
    assert active_masks(dut) == target


@cocotb.test()
async def test_hold_until_publication(dut):
    """After the switch the region stays held and busy until the fault manager's published
    pulse, and done comes on the edge that samples it. On an idle unit the pulse comes on
    the documented edge, it waits for the fabric's switch done, and it does not wait for a
    stale port of another partition whose own update is pending."""
    bench = Bench(dut)
    await bench.start()
    all_ports = (1 << NUM_PORTS) - 1
    lower_ports = (1 << (NUM_PORTS // 2)) - 1
    whole = [0x3F] * NUM_PORTS
    halves = [0x3F & ~(1 << (LOG_PORTS - 1))] * NUM_PORTS
    quarters = [mask & ~(1 << (LOG_PORTS - 2)) for mask in halves]

    async def run_command(masks, base, region_mask, region_ports, switch_low=0):
        """Edges from the go to the pulse and to done, checking the hold on every edge."""
        if switch_low:
            dut.fabric_fault_switch_done_i.value = 0
        await start_command(bench, masks, base, region_mask)
        start = bench.cycle
        pulse = None
        while True:
            await RisingEdge(dut.clk_i)
            edge = bench.cycle - start
            if edge == switch_low:
                dut.fabric_fault_switch_done_i.value = 1
            await ReadOnly()
            hold = get(dut.part_tx_hold_o)
            if get(dut.u_part_ctl.part_csr_done_o):
                assert hold == 0, "region still held with done"
                await RisingEdge(dut.clk_i)
                return pulse, edge
            # the hold begins on the 2nd edge after the go (interface note)
            assert edge < 2 or hold == region_ports, f"edge {edge}: hold {hold:#x}"
            if get(dut.u_fault_mgr.fault_part_published_o):
                assert pulse is None, "two published pulses"
                pulse = edge
            assert edge < switch_low + 4 * DONE_EDGE, "command did not end"

    # idle unit, switch done high
    for masks in (halves, whole, halves):
        pulse, done = await run_command(masks, 0, 0x3F, all_ports)
        assert (pulse, done) == (PULSE_EDGE, DONE_EDGE), (pulse, done)
        assert await bench.read(PART_STATUS) & 0x7 == 0x2
        assert active_masks(dut) == masks

    # the fabric reports switch done late: the pulse waits for it, then follows the sequence
    for low in (30, 300):
        masks = whole if active_masks(dut) == halves else halves
        pulse, done = await run_command(masks, 0, 0x3F, all_ports, switch_low=low)
        assert low < pulse <= low + PULSE_EDGE and done == pulse + 1, (low, pulse, done)
        assert active_masks(dut) == masks

    # a stale head of the upper half holds a second upper label back, and the lower half's
    # split is not delayed by it
    if active_masks(dut) != halves:
        await run_command(halves, 0, 0x3F, all_ports)
    upper = NUM_PORTS // 2
    stale_port = upper + NUM_PORTS // 8
    await bench.write(SW_LABEL, label_word(1, 0, 3, stale_port))
    await bench.write(FAULT_COMMIT, 1)
    await bench.cycles(PUBLISH_CYCLES + 10)
    published = get(dut.fault_all_labels_o)
    assert published & 0x7FF, "first upper label not published"
    dut.rx_fault_stale_i.value = 1 << stale_port
    await bench.write(SW_LABEL + 4, label_word(1, 0, 2, stale_port + 5))
    await bench.write(FAULT_COMMIT, 1)
    await bench.cycles(PUBLISH_CYCLES + 10)
    assert get(dut.fault_all_labels_o) == published, "second label published past a stale head"
    split = quarters[:upper] + halves[upper:]
    pulse, done = await run_command(split, 0, upper - 1, lower_ports)
    assert (pulse, done) == (PULSE_EDGE, DONE_EDGE), (pulse, done)
    assert active_masks(dut) == split
    assert get(dut.fault_all_labels_o) == published
    dut.rx_fault_stale_i.value = 0
    await bench.cycles(PUBLISH_CYCLES + 10)
    await ReadOnly()
    assert get(dut.fault_all_labels_o) >> 11 & 0x7FF, "second label not published"


