import os
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster, ApbProt

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from uk_ls_model import Lockstep, Program, Settings, from_bus  # noqa: E402
from uk_ls_model.stream import DATA_WIDTH, DEST_WIDTH, USER_WIDTH  # noqa: E402

from ports import PORTS, COMMAND_CODES  # noqa: E402
from replica import RESTORING, RUNNING, Replica  # noqa: E402
import registers as regs  # noqa: E402

CLOCK_PERIOD_PS = 12500
TEST_TIMEOUT_US = 2500  # backstop of 200,000 cycles per test
NUM_REPLICAS = 3
TUSER_WIDTH = USER_WIDTH + 1
PRIVILEGED = ApbProt.PRIVILEGED | ApbProt.NONSECURE
SKEW_LIMIT = 64
ACK_TIMEOUT = 400
RESTART_TIMEOUT = 300


class TestFailure(AssertionError):
    pass


def unsigned(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def field(vector, index, width):
    return vector >> (index * width) & ((1 << width) - 1)


def markers_taken(tb):
    """(replica, checkpoint) of every marker taken at an ingress in the current cycle."""
    transfers = unsigned(tb.signal("in_tvalid")) & unsigned(tb.signal("in_tready"))
    user = unsigned(tb.signal("in_tuser"))
    data = unsigned(tb.signal("in_tdata"))
    return [(replica, field(data, replica, DATA_WIDTH) & 0xFFFF) for replica in range(NUM_REPLICAS)
            if transfers >> replica & 1 and field(user, replica, TUSER_WIDTH) >> USER_WIDTH & 1]


def place(vector, index, width, value):
    mask = ((1 << width) - 1) << (index * width)
    return vector & ~mask | (value << (index * width)) & mask


def scale():
    """Traffic volume factor, 1.0 in CI."""
    return float(os.environ.get("UK_TEST_SCALE", "1.0"))


class Testbench:
    """Three replica models, the egress sink and the APB master, all serviced from one edge coroutine."""

    def __init__(self, dut, seed, program=None, faults=(), settings=None, epochs=8, tready=1.0,
                 jitter=0.0, ack_delay=(2, 6), gap_cycles=3 * SKEW_LIMIT, skew_limit=SKEW_LIMIT,
                 ack_timeout=ACK_TIMEOUT, eager=False):
        self.dut = dut
        self.log = dut._log
        self.random = random.Random(seed)
        self.program = program or Program(seed, epochs)
        self.faults = list(faults)
        self.settings = settings or Settings(restart_timeout=RESTART_TIMEOUT)
        self.skew_limit = skew_limit
        self.ack_timeout = ack_timeout
        self.model = Lockstep(self.program, self.faults, self.settings)
        self.expected = self.model.run()
        self.replicas = [Replica(self, index, self.program, self.faults, gap_cycles, jitter, ack_delay=ack_delay,
                                 eager=eager)
                         for index in range(NUM_REPLICAS)]
        self.cycle = 0
        self.in_reset = False
        self.reset_release_cycle = None
        self.errors = []
        self.cycle_hooks = []
        self.counter_totals = {}  # counters read since the last reset, which each read clears
        self.records_exact = True  # cleared where a record's reason depends on timing
        self.unchecked = {}  # register name -> reason it is left out of the status check
        self.first_open = None  # edges from the release to the first tready and pready, when watched

        # egress
        self.tready_probability = tready
        self.tready = 0
        self.egress = []  # beats taken since the last reset
        self.egress_cycles = []
        self.egress_valid_rise = []  # cycle the beat at each egress index first showed valid
        self.egress_pending = False
        self.egress_before_reset = []
        self.packet_open = False

        # control
        self.requests = [0] * NUM_REPLICAS
        self.command_index = [0] * NUM_REPLICAS
        self.command_log = []  # (cycle, replica, kind, epoch, source)

        self.ports = PORTS
        apb_bus = Apb4Bus(dut, None, signals=PORTS["apb"], optional_signals=PORTS["apb_optional"])
        self.apb = ApbMaster(apb_bus, dut.clk_i, seednum=seed)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

    # HELPERS
    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.log.error(f"cycle {self.cycle}: {text}")

    def check(self):
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise TestFailure(f"{len(self.errors)} errors, first ones:\n{shown}")

    def command_code(self, name):
        return COMMAND_CODES[name]

    def command_name(self, code):
        return {value: key for key, value in COMMAND_CODES.items()}.get(code, f"code {code}")

    def signal(self, name):
        return getattr(self.dut, self.ports[name])

    # START AND RESET
    async def start(self, reset_cycles=5, configure=True):
        # A falling reset before the first clock edge clears every flop from its random value.
        self.dut.rst_ni.value = 1
        self._drive_idle()
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        self.in_reset = True
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())
        for replica in self.replicas:
            replica.halted = True
        cocotb.start_soon(self._edges())
        await self.cycles(reset_cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.reset_release_cycle = self.cycle + 1
        # Only test_ls_reset_access_first_cycle accesses before the ports open.
        await self.cycles(4)
        if configure:
            await self.configure()
            self.release()

    def release(self):
        for replica in self.replicas:
            replica.halted = False

    def _drive_idle(self):
        for name in ("in_tvalid", "in_tdata", "in_tlast", "in_tdest", "in_tuser", "ack", "out_tready"):
            self.signal(name).value = 0

    async def configure(self):
        await regs.configure(self, self.settings, self.skew_limit, self.ack_timeout)

    async def reset(self, cycles=4, quiet=True):
        """Reset the block alone in mid-traffic; the replicas run on and the model restarts from them.

        With quiet set the reset waits until no handshake is under way. Otherwise a replica
        caught restoring finishes its restore, and the model takes its state from then.
        """
        if quiet:
            await self.quiet_handshakes()
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.in_reset = True
        await self.cycles(cycles)
        await FallingEdge(self.dut.clk_i)
        states = [None if replica.state == RESTORING else self._replica_state(replica) for replica in self.replicas]
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.reset_release_cycle = self.cycle + 1
        while None in states:
            await RisingEdge(self.dut.clk_i)
            states = [state or (None if replica.state == RESTORING else self._replica_state(replica))
                      for state, replica in zip(states, self.replicas)]
        positions, attempts, requests = zip(*states)
        self._check_prefix()
        self.egress_before_reset.append(list(self.egress))
        self.egress, self.egress_cycles, self.egress_valid_rise = [], [], []
        self.egress_pending = False
        self.packet_open = False
        self.command_index = [0] * NUM_REPLICAS
        self.counter_totals = {}
        self.records_exact = False
        self.model = Lockstep(self.program, self.faults, self.settings, list(positions), list(attempts),
                              list(requests))
        self.expected = self.model.run()
        self.log.info(f"reset at positions {positions}, first commit at program epoch "
                      f"{sorted(self.expected.epoch_map.items())[:1]}")
        while self.cycle - self.reset_release_cycle < 4:
            await RisingEdge(self.dut.clk_i)

    @staticmethod
    def _replica_state(replica):
        return replica.position, dict(replica.stream.attempts), replica.stream.requests

    async def quiet_handshakes(self):
        while any(self.requests) or any(replica.state != RUNNING for replica in self.replicas):
            await RisingEdge(self.dut.clk_i)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    # EDGES
    async def _edges(self):
        dut = self.dut
        ready_port = self.signal("in_tready")
        valid_port = self.signal("out_tvalid")
        request_port = self.signal("request")
        pready_port = getattr(dut, PORTS["apb"]["pready"])
        irq_port = dut.irq_o
        offered = [None] * NUM_REPLICAS
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            ready = unsigned(ready_port)
            pready = unsigned(pready_port)
            # Ports are closed up to the 3rd edge after the release, sampled here at the
            # edges numbered 0, 1 and 2 from reset_release_cycle.
            since = None if self.reset_release_cycle is None else self.cycle - self.reset_release_cycle
            closed = self.in_reset or since in (0, 1, 2)
            if closed and ready:
                self.error(f"ingress tready {ready:#x} in reset or before the 3rd edge after it")
            if closed and pready:
                self.error("pready high in reset or before the 3rd edge after it")
            if self.in_reset and unsigned(irq_port):
                self.error("irq_o high in reset")
            if not closed and self.first_open is not None:
                if ready and self.first_open[0] is None:
                    self.first_open[0] = since
                if pready and self.first_open[1] is None:
                    self.first_open[1] = since
            for hook in list(self.cycle_hooks):
                hook(self.cycle)

            # egress sample
            valid = unsigned(valid_port)
            if self.in_reset and valid:
                self.error("egress tvalid in reset")
            if valid and not self.egress_pending:
                self.egress_valid_rise.append(self.cycle)
                self.egress_pending = True
            if valid and self.tready:
                self._egress_beat()
                self.egress_pending = False

            # control
            request = unsigned(request_port)
            command = unsigned(self.signal("command"))
            epoch = unsigned(self.signal("epoch"))
            source = unsigned(self.signal("source"))
            acknowledge = 0
            for index, replica in enumerate(self.replicas):
                bit = request >> index & 1
                if self.in_reset and bit:
                    self.error(f"request {index} high in reset")
                code = field(command, index, PORTS["command_width"])
                number = field(epoch, index, PORTS["epoch_width"])
                origin = field(source, index, 2)
                if bit and not self.requests[index]:
                    self._check_command(index, code, number, origin)
                self.requests[index] = bit
                acknowledge |= replica.control(bit, code, number, origin) << index

            # ingress
            data = last = dest = user = tvalid = 0
            for index, replica in enumerate(self.replicas):
                taken = offered[index] is not None and ready >> index & 1
                beat = replica.drive(taken and not self.in_reset)
                offered[index] = beat
                if beat is None:
                    continue
                tvalid |= 1 << index
                data = place(data, index, DATA_WIDTH, beat.data)
                last |= beat.last << index
                dest = place(dest, index, DEST_WIDTH, beat.dest)
                user = place(user, index, TUSER_WIDTH, beat.tuser)
            self.signal("in_tvalid").value = tvalid
            self.signal("in_tdata").value = data
            self.signal("in_tlast").value = last
            self.signal("in_tdest").value = dest
            self.signal("in_tuser").value = user
            self.signal("ack").value = acknowledge

            # egress back-pressure
            if self.tready_probability >= 1.0:
                tready = 1
            elif self.tready_probability <= 0.0:
                tready = 0
            else:
                tready = int(self.random.random() < self.tready_probability)
            self.tready = tready
            self.signal("out_tready").value = tready

    def _egress_beat(self):
        tuser = unsigned(self.signal("out_tuser"))
        beat = from_bus(unsigned(self.signal("out_tdata")), unsigned(self.signal("out_tlast")),
                        unsigned(self.signal("out_tdest")), tuser & ((1 << USER_WIDTH) - 1))
        index = len(self.egress)
        self.egress.append(beat)
        self.egress_cycles.append(self.cycle)
        if tuser >> USER_WIDTH & 1:
            self.error(f"egress beat {index} has the error flag set")
        expected = self.expected.egress
        if index >= len(expected):
            self.error(f"egress beat {index} {beat} beyond the {len(expected)} beats of the model")
        elif beat.stored() != expected[index].stored():
            self.error(f"egress beat {index} is {beat}, model {expected[index]}")

    def _check_command(self, index, code, epoch, source):
        kind = self.command_name(code)
        self.command_log.append((self.cycle, index, kind, epoch, source))
        expected = self.expected.commands_to(index)
        number = self.command_index[index]
        self.command_index[index] += 1
        if number >= len(expected):
            self.error(f"replica {index}: unexpected {kind} to epoch {epoch} source {source}")
            return
        want = expected[number]
        if (kind, epoch) != (want.kind, want.epoch) or (want.kind == "resync" and source != want.source):
            self.error(f"replica {index}: {kind} epoch {epoch} source {source}, model {want.kind} "
                       f"epoch {want.epoch} source {want.source}")

    def _check_prefix(self):
        expected = self.expected.egress
        if self.egress != [beat for beat in expected[:len(self.egress)]]:
            self.error("egress before reset is not a prefix of the model's stream")

    # COMPLETION
    def done(self):
        return (len(self.egress) >= len(self.expected.egress)
                and all(self.command_index[r] >= len(self.expected.commands_to(r)) for r in range(NUM_REPLICAS)))

    async def finish(self, limit=20000, settle=200):
        """Wait for the model's whole egress stream and every command; the cycle watchdog fails the test."""
        start = self.cycle
        while not self.done():
            if self.cycle - start > limit:
                raise TestFailure(
                    f"cycle watchdog: {len(self.egress)} of {len(self.expected.egress)} egress beats and "
                    f"commands {self.command_index} of "
                    f"{[len(self.expected.commands_to(r)) for r in range(NUM_REPLICAS)]} after {limit} cycles; "
                    f"errors {self.errors[:5]}")
            await RisingEdge(self.dut.clk_i)
            if self.errors:
                break
        await self.cycles(settle)
        self.check()
        self.log.info(f"{len(self.egress)} egress beats, {len(self.command_log)} commands, "
                      f"model events {dict(self.expected.counters)}")

    # REGISTERS
    async def check_registers(self):
        """Status, sets, checkpoint and counters against the model."""
        await regs.check_status(self)

    async def read(self, name_or_address, error=False):
        return await self.apb.read(regs.address(name_or_address), prot=PRIVILEGED, error_expected=error)

    async def write(self, name_or_address, value, error=False, prot=PRIVILEGED):
        await self.apb.write(regs.address(name_or_address), value, prot=prot, error_expected=error)


async def setup(dut, seed, **options):
    tb = Testbench(dut, seed, **options)
    await tb.start()
    return tb





# SHARED CHECKS
def assert_fault_free(tb, first=1):
    """The egress is the program's own stream from epoch first, the fault-free run."""
    reference = tb.program.stream(first)
    assert tb.expected.egress == reference, "model egress differs from the fault-free stream"
    assert [beat.stored() for beat in tb.egress] == [beat.stored() for beat in reference], (
        f"egress of {len(tb.egress)} beats differs from the fault-free stream of {len(reference)}")


def commands_seen(tb):
    return [(replica, kind) for _, replica, kind, _, _ in tb.command_log]


async def check_stopped_ports(tb, cycles=50):
    """In the stopped state every ingress holds tready low and no request is raised."""
    for _ in range(cycles):
        await RisingEdge(tb.dut.clk_i)
        ready = unsigned(tb.signal("in_tready"))
        request = unsigned(tb.signal("request"))
        if ready or request:
            tb.error(f"stopped, yet tready {ready:#x} and request {request:#x}")
    tb.check()
