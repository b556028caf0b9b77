import os
import pathlib
import random
import sys
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster, ApbProt
from cocotbext.axi import AxiStreamFrame

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from uk_model import Config, Packet, Scoreboard, region_members  # noqa: E402
from uk_model.registers import build_register_map, part_command  # noqa: E402

CLOCK_PERIOD_PS = 12500
TEST_TIMEOUT_US = 3000  # backstop cycle watchdog of 240,000 cycles per test
DATA_WIDTH = 32
ADDR_WIDTH = 6
STATUS_WIDTH = 3
EGRESS_USER_WIDTH = 2
PRIVILEGED = ApbProt.PRIVILEGED | ApbProt.NONSECURE

APB_SIGNALS = {
    "psel": "psel_i",
    "pwrite": "pwrite_i",
    "paddr": "paddr_i",
    "pwdata": "pwdata_i",
    "pready": "pready_o",
    "prdata": "prdata_o",
}
APB_OPTIONAL = {"penable": "penable_i", "pstrb": "pstrb_i", "pprot": "pprot_i", "pslverr": "pslverr_o"}


class TestFailure(AssertionError):
    pass


def unsigned(handle):
    # The bit string is read straight from the simulator, because building a LogicArray
    # for every read of the 448 fabric links cost more than the simulation. A string
    # with X or Z goes the usual way and fails there as before.
    simulator_handle = getattr(handle, "_handle", None)
    if simulator_handle is None:  # a tap of a gate netlist, read bit by bit
        return int(handle.value)
    bits = simulator_handle.get_signal_val_binstr()
    try:
        return int(bits, 2)
    except ValueError:
        value = handle.value
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def set_bits(value):
    while value:
        low = value & -value
        yield low.bit_length() - 1
        value ^= low


def field(vector, port, width):
    return vector >> (port * width) & ((1 << width) - 1)


def scale():
    """Traffic volume factor, 1.0 in CI."""
    return float(os.environ.get("UK_TEST_SCALE", "1.0"))


class Testbench:
    """Drives every ingress port from one coroutine and watches every egress port from another."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.num_ports = len(dut.tile_tx_tvalid_i)
        self.random = random.Random(seed)
        self.config = Config(num_ports=self.num_ports)
        self.board = Scoreboard(self.config, self.log)
        self.cycle = 0
        self.in_reset = False
        self.reset_release_cycle = None
        self.next_ident = 1
        self.registers = {register.name: register for register in build_register_map(self.num_ports)}
        self.forced_links = Counter()  # (level, link, "flit" or "rsp") -> forces in place

        # ingress state
        self.queues = [deque() for _ in range(self.num_ports)]
        self.beat = [0] * self.num_ports
        self.current = [None] * self.num_ports
        self.valid_vector = 0
        self.ingress_gap = 0.0
        self.accepted_packets = 0

        # egress state
        self.tready_probability = 1.0
        self.tready_vector = 0
        self.egress_hold = 0  # ports whose consumer keeps tready low
        self.egress_words = [[] for _ in range(self.num_ports)]
        self.egress_start = [None] * self.num_ports
        self.egress_source = [None] * self.num_ports
        self.egress_multicast = [None] * self.num_ports
        self.egress_frames = []
        self.status_events = []
        self.egress_beats = 0
        self.keep_frames = False
        self.cycle_hooks = []

        apb_bus = Apb4Bus(dut, "apb", signals=APB_SIGNALS, optional_signals=APB_OPTIONAL)
        self.apb = ApbMaster(apb_bus, dut.clk_i, seednum=seed)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

    # START AND RESET
    async def start(self, reset_cycles=5):
        # Power-on reset: a falling edge before the first clock edge resets every flop
        # asynchronously, whatever random value the simulator started it with.
        self.dut.rst_ni.value = 1
        self._drive_idle()
        self.dut.tile_rx_tready_i.value = 0
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._ingress())
        cocotb.start_soon(self._egress())
        await self.reset(reset_cycles)

    def _drive_idle(self):
        self.dut.tile_tx_tvalid_i.value = 0
        self.dut.tile_tx_tdata_i.value = 0
        self.dut.tile_tx_tlast_i.value = 0
        self.dut.tile_tx_tdest_i.value = 0
        self.dut.tile_tx_tuser_i.value = 0

    async def reset(self, cycles=5, abandon=False):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.in_reset = True
        if abandon:
            self.abandon_traffic()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.reset_release_cycle = self.cycle + 1

    def abandon_traffic(self):
        """Forget every queued and accepted packet, as a reset does."""
        if any(self.egress_words) or any(self.current):
            self.board.cover["reset with packets open at the ports"] += 1
        for queue in self.queues:
            queue.clear()
        self.current = [None] * self.num_ports
        self.beat = [0] * self.num_ports
        self.valid_vector = 0
        self.egress_words = [[] for _ in range(self.num_ports)]
        self.egress_start = [None] * self.num_ports
        self.egress_source = [None] * self.num_ports
        self.board.forget_all()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    # TRAFFIC
    def send(self, source, dest, payload, tuser=0):
        frame = AxiStreamFrame(tdata=list(payload), tdest=dest, tuser=tuser)
        frame.ident = self.next_ident
        frame.source = source
        frame.record = None
        self.next_ident += 1
        self.queues[source].append(frame)
        return frame

    def payload(self, beats, tag=None):
        words = [self.random.getrandbits(DATA_WIDTH) for _ in range(beats)]
        if tag is not None:
            words[0] = tag & 0xFFFFFFFF
        return words

    def random_packet(self, source, dest, beats=None, tuser=0):
        beats = beats or self.random.randint(1, 16)
        # The first word carries a serial number, so every payload is unique.
        return self.send(source, dest, self.payload(beats, tag=self.next_ident << 8 | source), tuser)

    def idle(self):
        return not any(self.queues) and not any(self.current)

    async def _ingress(self):
        dut = self.dut
        ports = self.num_ports
        data = 0
        last = 0
        dest = 0
        user = 0
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            ready = unsigned(dut.tx_tile_tready_o)
            after_reset = self.reset_release_cycle is not None and self.cycle - self.reset_release_cycle in (0, 1)
            if self.in_reset or after_reset:
                if ready:
                    self.board.error(f"cycle {self.cycle}: tready {ready:#x} in reset or the first cycle after it")
                if unsigned(dut.apb_pready_o):
                    self.board.error(f"cycle {self.cycle}: pready high in reset or the first cycle after it")
            for hook in list(self.cycle_hooks):
                hook(self.cycle)

            fired = ready & self.valid_vector
            for port in set_bits(fired):
                frame = self.current[port]
                self.beat[port] += 1
                if self.beat[port] == len(frame.tdata):
                    self.current[port] = None
                    self.beat[port] = 0
                    self.accepted_packets += 1

            valid = 0
            changed = False
            for port in range(ports):
                frame = self.current[port]
                if frame is None:
                    if not self.queues[port] or self.in_reset:
                        continue
                    if self.ingress_gap and self.random.random() < self.ingress_gap:
                        continue
                    frame = self.queues[port].popleft()
                    self.current[port] = frame
                    self.beat[port] = 0
                    packet = Packet(port, frame.tdest, frame.tdata, frame.tuser, frame.ident)
                    frame.record = self.board.submit(packet, self.cycle)
                    dest = dest & ~(0x3F << (port * ADDR_WIDTH)) | frame.tdest << (port * ADDR_WIDTH)
                    user = user & ~(0x3F << (port * ADDR_WIDTH)) | frame.tuser << (port * ADDR_WIDTH)
                elif self.valid_vector >> port & 1 and not fired >> port & 1:
                    # A beat once offered stays until it is taken.
                    valid |= 1 << port
                    continue
                elif fired >> port & 1 and self.ingress_gap and self.random.random() < self.ingress_gap:
                    self.board.cover["ingress gap inside a packet"] += 1
                    continue
                index = self.beat[port]
                shift = port * DATA_WIDTH
                data = data & ~(0xFFFFFFFF << shift) | frame.tdata[index] << shift
                is_last = int(index == len(frame.tdata) - 1)
                last = last & ~(1 << port) | is_last << port
                valid |= 1 << port
                changed = True
            if changed or valid != self.valid_vector:
                dut.tile_tx_tdata_i.value = data
                dut.tile_tx_tlast_i.value = last
                dut.tile_tx_tdest_i.value = dest
                dut.tile_tx_tuser_i.value = user
            self.valid_vector = valid
            dut.tile_tx_tvalid_i.value = valid

    async def _egress(self):
        dut = self.dut
        full = (1 << self.num_ports) - 1
        while True:
            await RisingEdge(dut.clk_i)
            valid = unsigned(dut.rx_tile_tvalid_o)
            if self.in_reset and valid:
                self.board.error(f"cycle {self.cycle}: egress tvalid {valid:#x} in reset")
            for port in set_bits(valid):
                if self.egress_start[port] is None:
                    self.egress_start[port] = self.cycle
            fired = valid & self.tready_vector
            if valid & ~self.tready_vector:
                self.board.cover["egress back-pressure on a valid beat"] += 1
            if fired:
                data = unsigned(dut.rx_tile_tdata_o)
                last = unsigned(dut.rx_tile_tlast_o)
                tid = unsigned(dut.rx_tile_tid_o)
                user = unsigned(dut.rx_tile_tuser_o)
                for port in set_bits(fired):
                    self._egress_beat(port, field(data, port, DATA_WIDTH), last >> port & 1,
                                      field(tid, port, ADDR_WIDTH), field(user, port, EGRESS_USER_WIDTH))
            status = unsigned(dut.tx_tile_status_valid_o)
            if status:
                codes = unsigned(dut.tx_tile_status_code_o)
                dests = unsigned(dut.tx_tile_status_dest_o)
                for port in set_bits(status):
                    code = field(codes, port, STATUS_WIDTH)
                    dest = field(dests, port, ADDR_WIDTH)
                    self.status_events.append((self.cycle, port, code, dest))
                    self.board.status(port, code, dest, self.cycle)

            if self.tready_probability >= 1.0:
                tready = full
            elif self.tready_probability <= 0.0:
                tready = 0
            else:
                tready = self.random.getrandbits(self.num_ports)
                if self.tready_probability > 0.5:
                    tready |= self.random.getrandbits(self.num_ports)
                    if self.tready_probability > 0.75:
                        tready |= self.random.getrandbits(self.num_ports)
            tready &= ~self.egress_hold
            if tready != self.tready_vector:
                dut.tile_rx_tready_i.value = tready
                self.tready_vector = tready

    def _egress_beat(self, port, word, last, tid, user):
        self.egress_beats += 1
        words = self.egress_words[port]
        if words and tid != self.egress_source[port]:
            self.board.error(f"egress {port}: tid changed from {self.egress_source[port]} to {tid} inside a packet")
        self.egress_source[port] = tid
        if not words:
            self.egress_multicast[port] = user >> 1 & 1
        elif user >> 1 & 1 != self.egress_multicast[port]:
            self.board.error(f"egress {port}: tuser multicast bit changed inside a packet from {tid}")
        words.append(word)
        if not last:
            if user & 1:
                self.board.error(f"egress {port}: error flag on a beat that is not last")
            if len(words) > 16:
                self.board.error(f"egress {port}: packet from {tid} longer than 16 beats")
            return
        multicast, error = bool(user >> 1 & 1), bool(user & 1)
        start = self.egress_start[port]
        if self.keep_frames:
            frame = AxiStreamFrame(tdata=list(words), tid=tid, tuser=user)
            frame.port, frame.start = port, start
            self.egress_frames.append(frame)
        self.board.egress(port, tid, list(words), multicast, error, start)
        self.egress_words[port] = []
        self.egress_start[port] = None
        self.egress_source[port] = None

    # CHECKS
    def check(self):
        if self.board.errors:
            shown = "\n".join(self.board.errors[:20])
            raise TestFailure(f"{len(self.board.errors)} scoreboard errors, first ones:\n{shown}")

    async def drain(self, limit):
        """Wait until every accepted packet is delivered and every link that was forced has its
        credits home again; the cycle watchdog fails the test."""
        start = self.cycle
        while True:
            unsettled = []
            if self.idle() and self.board.drained():
                unsettled = self.unsettled_links()
                if not unsettled:
                    break
            if self.cycle - start > limit:
                if unsettled:
                    raise TestFailure(
                        f"cycle watchdog: drained, but credits of {unsettled[:10]} still not home "
                        f"{limit} cycles after the start of the drain, and no force is left on them"
                    )
                lost, unreported = self.board.missing()
                raise TestFailure(
                    f"cycle watchdog: not drained after {limit} cycles, queued "
                    f"{sum(len(q) for q in self.queues)}, undelivered pairs {lost[:10]}, "
                    f"missing status {unreported[:10]}"
                )
            await RisingEdge(self.dut.clk_i)
            if self.board.errors:
                break
        # Let late beats show up before the final check.
        await self.cycles(40)
        self.check()
        self.log.info("cover: " + ", ".join(f"{name} {count}" for name, count in sorted(self.board.cover.items())))

    # REGISTERS
    async def read(self, name_or_address, error=False):
        address = self._address(name_or_address)
        return await self.apb.read(address, prot=PRIVILEGED, error_expected=error)

    async def write(self, name_or_address, value, error=False, prot=PRIVILEGED):
        address = self._address(name_or_address)
        await self.apb.write(address, value, prot=prot, error_expected=error)

    def _address(self, name_or_address):
        if isinstance(name_or_address, str):
            return self.registers[name_or_address].address
        return name_or_address

    async def commit_faults(self, labels=(), stagem_force=False, stagem_box_fault=0, stage0_box_fault=0,
                            settle=200):
        """Program the fault registers, commit them, and mirror them in the model."""
        slots = list(labels) + [None] * (8 - len(labels))
        for index, label in enumerate(slots):
            await self.write(f"SW_LABEL{index}", label.to_register() if label else 0)
        await self.write("STAGEM_FORCE", int(stagem_force))
        await self.write("STAGEM_BOX_FAULT", stagem_box_fault)
        await self.write("STAGE0_BOX_FAULT", stage0_box_fault)
        await self.write("FAULT_COMMIT", 1)
        self.config.labels = slots
        self.config.stagem_force = stagem_force
        self.config.stagem_box_fault = stagem_box_fault
        self.config.stage0_box_fault = stage0_box_fault
        await self.cycles(settle)
        enable = await self.read("STAGEM_ENABLE")
        bypass = await self.read("STAGE0_BYPASS")
        expected_enable = self.config.stagem_enable_mask()
        if enable != expected_enable or bypass != self.config.stage0_bypass_mask():
            self.board.error(
                f"STAGEM_ENABLE {enable:#x} STAGE0_BYPASS {bypass:#x}, model "
                f"{expected_enable:#x} {self.config.stage0_bypass_mask():#x}"
            )
        active = await self.read("STAGEM_ACTIVE")
        if active != expected_enable:
            self.board.error(f"STAGEM_ACTIVE {active:#x} after {settle} cycles, expected {expected_enable:#x}")

    async def set_partitions(self, masks, base=0, region=0x3F, settle=50):
        """Write the shadow masks of a region, issue PART_CMD and mirror the result in the model."""
        members = region_members(base, region, self.num_ports)
        for port in sorted(members):
            await self.write(f"PART_MASK{port}", masks[port])
        await self.write("PART_CMD", part_command(base, region))
        status = await self.wait_partition_command(settle)
        if status & 0x7 != 0x2:
            self.board.error(f"PART_STATUS {status:#x} after a legal partition command")
        for port in members:
            self.config.free_mask[port] = (masks[port] | 1) & 0x3F
        return status

    async def wait_partition_command(self, limit):
        for _ in range(limit):
            status = await self.read("PART_STATUS")
            if not status & 1:
                return status
        raise TestFailure(f"cycle watchdog: PART_STATUS still busy after {limit} reads")

    # FAULT INJECTION
    def _link_tap(self, level, link, name):
        try:
            return getattr(self.dut.u_fabric.g_tap[level].g_link[link], name)
        except AttributeError as missing:
            raise TestFailure(f"fabric link u_fabric.g_tap[{level}].g_link[{link}].{name} not visible: {missing}")

    def link_flit(self, level, link):
        """Public link signal of the fabric: level i holds the stage-i output links."""
        return self._link_tap(level, link, "tap_flit")

    def link_rsp(self, level, link):
        """Public response signal of the same link, as its sender sees it."""
        return self._link_tap(level, link, "tap_rsp")

    async def force_flit(self, level, link, value, cycles=1):
        handle = self.link_flit(level, link)
        await FallingEdge(self.dut.clk_i)
        self.mark_forced(level, link, "flit")
        handle.value = Force(value)
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        handle.value = Release()
        self.mark_forced(level, link, "flit", forced=False)
        await Timer(1, unit="ps")

    # FORCED LINKS
    # A gate netlist has no bound checkers. Its test clears this, so the forced-link marks
    # go nowhere and credit conservation is not checked in that run.
    checkers_in_build = True

    def fabric_checker(self):
        if not self.checkers_in_build:
            return None
        try:
            return self.dut.u_fabric.u_fabric_chk
        except AttributeError as missing:
            raise TestFailure(f"fabric checker not in this build, so credit conservation is not checked: {missing}")

    def mark_forced(self, level, link, kind, forced=True):
        """Count a force on the flit or response ("flit", "rsp") of a link, or its release.

        Call it in the falling-edge time step of the first forced cycle and again after the
        release. The checker leaves that link's credit checks out while a force is counted
        and afterwards until the link's credits are home.
        """
        key = (level, link, kind)
        self.forced_links[key] += 1 if forced else -1
        if self.forced_links[key] < 0:
            raise TestFailure(f"release of link {key} without a force")
        vector = 0
        for (forced_level, forced_link, forced_kind), count in self.forced_links.items():
            if forced_kind == kind and count:
                vector |= 1 << (forced_level * self.num_ports + forced_link)
        checker = self.fabric_checker()
        if checker is not None:
            getattr(checker, f"forced_{kind}").value = vector

    def unsettled_links(self):
        """Live links that were forced and no longer are, whose credits are not yet home."""
        checker = self.fabric_checker()
        if checker is None:
            return []
        links = []
        for index in set_bits(unsigned(checker.link_unsettled)):
            level, link = divmod(index, self.num_ports)
            links.append(f"ejection link {link}" if level == 0 else f"level {level} link {link}")
        links += [f"injection link {port}" for port in set_bits(unsigned(checker.inject_unsettled))]
        return links


def flit_value(data, vc=0, head=False, tail=False, poison=False):
    """uk_flit_t, 39 bits: valid, vc, head, tail, poison, frame_parity, data[31:0], data_parity."""
    frame_parity = 1 ^ (vc ^ int(head) ^ int(tail) ^ int(poison))
    data_parity = 1 ^ (bin(data).count("1") & 1)
    value = 1
    for bit in (vc, int(head), int(tail), int(poison), frame_parity):
        value = value << 1 | bit
    return (value << 32 | data) << 1 | data_parity


class IrqWatch:
    """Cycles in which irq_o is high."""

    def __init__(self, tb):
        self.tb = tb
        self.high = []
        tb.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        if unsigned(self.tb.dut.irq_o):
            self.high.append(cycle)

    def since(self, cycle):
        return [high for high in self.high if high >= cycle]

    def stop(self):
        self.tb.cycle_hooks.remove(self.sample)


async def setup(dut, seed):
    tb = Testbench(dut, seed)
    await tb.start()
    await tb.cycles(5)
    return tb


__all__ = ["TEST_TIMEOUT_US", "IrqWatch", "Testbench", "TestFailure", "field", "flit_value", "scale", "set_bits", "setup", "unsigned"]
