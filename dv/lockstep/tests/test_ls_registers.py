import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import registers as regs
from ports import PORTS
from replica import RUNNING
from tb import (RESTART_TIMEOUT, TEST_TIMEOUT_US, Testbench, TestFailure, assert_fault_free, markers_taken, setup,
                unsigned)
from uk_ls_model import Fault, Lockstep, Program, Record, Settings
from uk_ls_model import faults as kinds
from uk_ls_model.registers import REGISTERS, RO, RW, RW1C, WO, register_by_name
from cocotbext.apb import ApbProt

UNPRIVILEGED = ApbProt.NONSECURE
UNMAPPED = [0x00C, 0x04C, 0x074, 0x07C, 0x0A8, 0x100, 0xFFC, 0x011, 0x052]


async def idle_bench(dut, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start(configure=False)
    return tb


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_reset_values(dut):
    tb = await idle_bench(dut, 701)
    await regs.check_reset_values(tb)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_read_only_refuse_writes(dut):
    tb = await idle_bench(dut, 702)
    for register in REGISTERS:
        if register.access != RO:
            continue
        await tb.write(register.name, ~register.reset & 0xFFFF_FFFF, error=True)
        value = await tb.read(register.name)
        assert value == register.reset, f"{register.name} changed to {value:#x} by a refused write"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_counters_refuse_writes(dut):
    tb = await idle_bench(dut, 703)
    for register in REGISTERS:
        if register.access == "RC":
            await tb.write(register.name, 0xFFFF, error=True)
            assert await tb.read(register.name) == 0, f"{register.name} written"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_unmapped_addresses(dut):
    tb = await idle_bench(dut, 704)
    for address in UNMAPPED:
        await tb.read(address, error=True)
        await tb.write(address, 0x1234_5678, error=True)
    await regs.check_reset_values(tb)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_shadows_and_commit(dut):
    tb = await idle_bench(dut, 705)
    shadows = [register for register in REGISTERS if register.shadow]
    values = {"SKEW_LIMIT": 0xABCD, "RESTART_TIMEOUT": 0xF_1234, "ACK_TIMEOUT": 0x8_0001, "RETIRE_THRESHOLD": 0x5A,
              "ROLLBACK_LIMIT": 0xA5, "EPOCH_LIMIT": 700, "SINGLE_ENABLE": 1}
    for register in shadows:
        await tb.write(register.name, 0xFFFF_FFFF)
        assert await tb.read(register.name) == register.mask, f"{register.name} holds more than its field"
        await tb.write(register.name, values[register.name])
        assert await tb.read(register.name) == values[register.name]
        active = await tb.read(f"{register.name}_ACTIVE")
        assert active == register.reset, f"{register.name}_ACTIVE {active:#x} before the commit"
    await tb.write("CFG_COMMIT", 1)
    for register in shadows:
        active = await tb.read(f"{register.name}_ACTIVE")
        assert active == values[register.name], f"{register.name}_ACTIVE {active:#x} after the commit"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_commit_refused_for_epoch_limit(dut):
    tb = await idle_bench(dut, 706)
    await tb.write("SKEW_LIMIT", 77)
    for bad in (0, 1021, 1023):
        await tb.write("EPOCH_LIMIT", bad)
        await tb.write("CFG_COMMIT", 1, error=True)
        assert await tb.read("SKEW_LIMIT_ACTIVE") == 1024, "a refused commit changed the configuration"
        assert await tb.read("EPOCH_LIMIT_ACTIVE") == 1020
    for good in (1, 1020):
        await tb.write("EPOCH_LIMIT", good)
        await tb.write("CFG_COMMIT", 1)
        assert await tb.read("EPOCH_LIMIT_ACTIVE") == good
    await tb.write("CFG_COMMIT", 0)
    assert await tb.read("SKEW_LIMIT_ACTIVE") == 77


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_strobes(dut):
    tb = await idle_bench(dut, 707)
    await tb.write("SKEW_LIMIT", 0x1234)
    await tb.apb.write(regs.address("SKEW_LIMIT"), 0xABCD, strb=0b0010, prot=ApbProt.PRIVILEGED | ApbProt.NONSECURE)
    assert await tb.read("SKEW_LIMIT") == 0xAB34
    # A commit whose strobe is low does nothing.
    await tb.apb.write(regs.address("CFG_COMMIT"), 1, strb=0b1110, prot=ApbProt.PRIVILEGED | ApbProt.NONSECURE)
    assert await tb.read("SKEW_LIMIT_ACTIVE") == 1024
    await tb.write("CFG_COMMIT", 1)
    assert await tb.read("SKEW_LIMIT_ACTIVE") == 0xAB34


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_unprivileged(dut):
    tb = await idle_bench(dut, 708)
    await tb.write("SKEW_LIMIT", 0x55, error=True, prot=UNPRIVILEGED)
    await tb.write("IRQ_ENABLE", 0x1FF, error=True, prot=UNPRIVILEGED)
    assert await tb.apb.read(regs.address("SKEW_LIMIT"), prot=UNPRIVILEGED) == 1024
    assert await tb.apb.read(regs.address("IRQ_ENABLE"), prot=UNPRIVILEGED) == 1


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_write_only_read_as_zero(dut):
    tb = await idle_bench(dut, 709)
    for register in REGISTERS:
        if register.access == WO:
            assert await tb.read(register.name) == 0, f"{register.name} reads a value"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_restart_refused_while_running(dut):
    # A restart with readmit bits, outside the stopped state, is refused as a whole.
    faults = [Fault(2, kinds.CORRUPT_BEAT, epoch=1, offset=0), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1)]
    tb = await setup(dut, seed=710, faults=faults)
    await tb.finish()
    assert tb.expected.live == (True, True, False)
    await tb.write("COMMAND", 1 << 8 | 1 << 2, error=True)
    status = await tb.read("STATUS")
    assert status >> 8 & 0x7 == 0 and status & 0x7 == 0x3, f"STATUS {status:#x} after a refused restart"
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_readmit_is_pending_until_commit(dut):
    # C is retired at the first commit. The replicas wait in front of epoch 3, C is
    # readmitted, shows as pending, and is resynchronized at the commit of epoch 3.
    faults = [Fault(2, kinds.CORRUPT_MARKER, epoch=0, value=1 << 20), Fault(2, kinds.NO_ACK, request=0),
              Fault(2, kinds.NO_ACK, request=1)]
    tb = Testbench(dut, seed=711, faults=faults)
    for replica in tb.replicas:
        replica.hold_epoch = 3
    await tb.start()
    tb.model = Lockstep(tb.program, tb.faults, tb.settings)
    assert tb.model.run_to_commit(2)
    tb.model.readmit(2)
    tb.expected = tb.model.run()
    assert tb.expected.live == (True, True, True)
    while len(tb.egress) < len(tb.program.stream(1, 2)):
        await tb.cycles(1)
    await tb.cycles(100)
    await tb.write("COMMAND", 1 << 2)
    status = await tb.read("STATUS")
    assert status >> 8 & 0x7 == 0x4 and status & 0x7 == 0x3, f"STATUS {status:#x} after the readmit"
    for replica in tb.replicas:
        replica.hold_epoch = None
    await tb.finish()
    assert_fault_free(tb)
    await tb.check_registers()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_irq_status_enable_clear(dut):
    tb = await setup(dut, seed=712, faults=[Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0)])
    await tb.finish()
    irq = await tb.read("IRQ_STATUS")
    assert irq == tb.expected.irq, f"IRQ_STATUS {irq:#x}, model {tb.expected.irq:#x}"
    assert irq & 0b1010 == 0b1010, "dissent and resync bits"
    assert int(dut.irq_o.value) == 0, "irq_o high with only the stop source enabled"
    await tb.write("IRQ_ENABLE", 1 << 1)
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    assert int(dut.irq_o.value) == 1, "irq_o low with an enabled source set"
    await tb.write("IRQ_STATUS", 1 << 1)
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    assert int(dut.irq_o.value) == 0, "irq_o high after the source was cleared"
    assert await tb.read("IRQ_STATUS") == irq & ~(1 << 1)
    await tb.write("IRQ_ENABLE", 0xFFFF_FFFF)
    assert await tb.read("IRQ_ENABLE") == 0x1FF


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_counters_clear_on_read(dut):
    faults = [Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0), Fault(1, kinds.CORRUPT_BEAT, epoch=3, offset=0)]
    tb = await setup(dut, seed=713, faults=faults, settings=Settings(retire_threshold=0, restart_timeout=300))
    await tb.finish()
    assert await tb.read("DISSENT_COUNT1") == 2
    assert await tb.read("DISSENT_COUNT1") == 0
    assert await tb.read("RESYNC_COUNT") == 2
    assert await tb.read("RESYNC_COUNT") == 0
    assert await tb.apb.read(regs.address("ROLLBACK_COUNT"), prot=UNPRIVILEGED) == 0
    assert_fault_free(tb)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_access_types_listed(dut):
    # Every register of the map is one of the listed access types, so the tests above
    # reach each of them.
    tb = await idle_bench(dut, 714)
    assert {register.access for register in REGISTERS} <= {RW, RO, WO, RW1C, "RC"}
    assert register_by_name("IRQ_STATUS").access == RW1C
    await tb.cycles(2)


# READMIT AT A MARKER VOTE
# Command arrival in cycles from the vote of the marker, the cycle after the marker is
# accepted. The report's cycle (1) comes first. Past +4 the sweep covers the 8-cycle
# latency bound, so that -4 to +4 around the vote is reached wherever the vote falls.
READMIT_OFFSETS = (1, 0, 2, -1, 3, -2, 4, -3, -4, 5, 6, 7, 8, 9, 10)
READMIT_FIRST_EPOCH = 2
READMIT_STRIDE = 3  # fault epoch, its successor, then the check in front of the next marker
STATUS_THREE_RUNNING = 1 << 20 | 1 << 12 | 0x7 << 4 | 0x7
STATUS_ONE_RETIRED = 1 << 20 | 1 << 12 | 0x5 << 4 | 0x5
STATUS_SETS_AND_STATE = 0x0073_7777


class PortLog:
    """Marker transfers at the ingress and completed COMMAND writes, sampled at each falling edge.

    Cycle n is the cycle after rising edge n. A transfer in cycle n is taken by edge n + 1.
    """

    def __init__(self, tb):
        self.tb = tb
        self.markers = []  # (cycle, replica, checkpoint)
        self.commands = []  # cycle of the access phase
        cocotb.start_soon(self._watch())

    def clear(self):
        self.markers.clear()
        self.commands.clear()

    async def _watch(self):
        tb = self.tb
        bus = {**PORTS["apb"], **PORTS["apb_optional"]}
        apb = {name: getattr(tb.dut, bus[name]) for name in ("psel", "penable", "pwrite", "pready", "paddr")}
        command_address = regs.address("COMMAND")
        while True:
            await FallingEdge(tb.dut.clk_i)
            if tb.in_reset:
                continue
            self.markers += [(tb.cycle, replica, checkpoint) for replica, checkpoint in markers_taken(tb)]
            access = all(unsigned(apb[name]) for name in ("psel", "penable", "pwrite", "pready"))
            if access and unsigned(apb["paddr"]) == command_address:
                self.commands.append(tb.cycle)


def marker_position(program, epoch):
    return (epoch, len(program.epoch(epoch)) - 1)


def hold_all(tb, position):
    for replica in tb.replicas:
        replica.hold_position = position


async def wait_held(tb, epoch, limit=5000):
    """Every replica waits in front of the marker of epoch, and the sink has every beat before it."""
    position = marker_position(tb.program, epoch)
    sent = len(tb.program.stream(1, epoch))
    for _ in range(limit):
        held = all(replica.beat is None and replica.position >= position and replica.state == RUNNING
                   for replica in tb.replicas)
        if held and not any(tb.requests) and len(tb.egress) == sent:
            await tb.cycles(8)
            return
        await RisingEdge(tb.dut.clk_i)
    raise TestFailure(f"cycle watchdog: not held in front of the marker of epoch {epoch} after {limit} cycles, "
                      f"positions {[replica.position for replica in tb.replicas]}, egress {len(tb.egress)} of "
                      f"{sent}; errors {tb.errors[:5]}")


async def readmit_near_marker(tb, offset, next_hold):
    """Readmit replica 1 so that the command reaches the controller offset cycles after the marker vote.

    The replicas wait in front of the marker. Let go at the falling edge of cycle n, they
    present the marker in cycle n + 1, and a write queued at the falling edge of cycle m is in
    its access phase in cycle m + 2 and reaches the controller in cycle m + 3.
    """
    lead = offset - 1
    release_step, write_step = max(0, -lead), max(0, lead)
    write = None
    await FallingEdge(tb.dut.clk_i)
    for step in range(max(release_step, write_step) + 1):
        if step:
            await FallingEdge(tb.dut.clk_i)
        if step == write_step:
            write = cocotb.start_soon(tb.write("COMMAND", 1 << 1))
        if step == release_step:
            hold_all(tb, next_hold)
    await write


def readmit_model(tb, fault_epochs, at_fault_commit):
    """The model with replica 1 readmitted before the marker of each fault epoch, or after it."""
    model = Lockstep(tb.program, tb.faults, tb.settings)
    for number, (epoch, early) in enumerate(zip(fault_epochs, at_fault_commit)):
        if early:
            for _ in range(100_000):
                if model.result.counters[("retire", 1)] > number:
                    break
                model.step()
        else:
            model.run_to_commit(epoch)
        model.readmit(1)
    return model.run()


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ls_reg_readmit_at_marker_vote(dut):
    # With a retire threshold of 1, replica 1 dissents at offset 0 of a fault epoch and is
    # retired. The replicas then wait in front of that epoch's marker and are let go with a
    # readmit placed at one offset of the sweep around the marker's vote. The interface note
    # leaves the order free there: the replica is resynchronized at that commit or at the
    # next one. Either way it is healthy, so it must never dissent again, and in front of
    # the marker two epochs on it must be live and in sync with a score of 0. The model is
    # run with the commit that each resync request names.
    fault_epochs = [READMIT_FIRST_EPOCH + READMIT_STRIDE * number for number in range(len(READMIT_OFFSETS))]
    epochs = fault_epochs[-1] + READMIT_STRIDE + 1
    program = Program(715, epochs, packets=(2, 3), beats=(8, 12), checkpoint_base=0x66E2)
    faults = [Fault(1, kinds.CORRUPT_BEAT, epoch=epoch, offset=0, value=1 << 7) for epoch in fault_epochs]
    settings = Settings(retire_threshold=1, restart_timeout=RESTART_TIMEOUT)
    tb = Testbench(dut, seed=715, program=program, faults=faults, settings=settings)
    tb.expected = readmit_model(tb, fault_epochs, [False] * len(fault_epochs))
    assert tb.expected.live == (True, True, True) and tb.expected.counters[("leave", 1)] == len(fault_epochs)

    def check_command(index, code, epoch, source):
        kind = tb.command_name(code)
        tb.command_log.append((tb.cycle, index, kind, epoch, source))
        number = tb.command_index[index]
        tb.command_index[index] += 1
        if index != 1 or kind != "resync" or number >= len(fault_epochs):
            tb.error(f"replica {index}: unexpected {kind} to checkpoint {epoch:#06x} source {source}")
            return
        fault_epoch = fault_epochs[number]
        allowed = (program.checkpoint(fault_epoch), program.checkpoint(fault_epoch + 1))
        if epoch not in allowed or source != 0:
            tb.error(f"replica 1: readmit {number} resynced to checkpoint {epoch:#06x} from {source}, "
                     f"expected {allowed[0]:#06x} or {allowed[1]:#06x} from 0")

    tb._check_command = check_command
    hold_all(tb, marker_position(program, fault_epochs[0]))
    await tb.start()
    log = PortLog(tb)
    measured = {}

    for number, (fault_epoch, offset) in enumerate(zip(fault_epochs, READMIT_OFFSETS)):
        await wait_held(tb, fault_epoch)
        status = await tb.read("STATUS")
        if status & STATUS_SETS_AND_STATE != STATUS_ONE_RETIRED:
            tb.error(f"readmit {number}: STATUS {status:#010x} before the readmit, replica 1 should be retired "
                     f"by its dissent in epoch {fault_epoch} ({STATUS_ONE_RETIRED:#010x})")
        log.clear()
        await readmit_near_marker(tb, offset, marker_position(program, fault_epoch + 2))
        await wait_held(tb, fault_epoch + 2)

        # placement seen at the ports
        accepted = [cycle for cycle, replica, checkpoint in log.markers
                    if replica != 1 and checkpoint == program.checkpoint(fault_epoch)]
        if len(accepted) != 2 or len(log.commands) != 1:
            tb.error(f"readmit {number}: marker transfers {accepted} and COMMAND writes {log.commands}")
        else:
            measured[number] = log.commands[0] - max(accepted)
            tb.log.info(f"readmit {number} at checkpoint {program.checkpoint(fault_epoch):#06x}: planned "
                        f"{offset:+d}, measured {measured[number]:+d} cycles from the marker vote")

        # replica 1 back without a second dissent
        checkpoint = program.checkpoint(fault_epoch + 1)
        expected = {
            "STATUS": STATUS_THREE_RUNNING,
            "EPOCH": len(program.data_beats(fault_epoch + 2)) << 16 | checkpoint,
            "SCORE": 0,
            "DISSENT_RECORD": Record(0, 1, 0, program.checkpoint(fault_epoch - 1)).value(),
        }
        for name, value in expected.items():
            seen = await tb.read(name)
            if name == "STATUS":
                seen &= STATUS_SETS_AND_STATE
            if seen != value:
                tb.error(f"readmit {number} at {offset:+d}: {name} {seen:#010x} in front of the marker of "
                         f"checkpoint {program.checkpoint(fault_epoch + 2):#06x}, expected {value:#010x}")
        last = number == len(fault_epochs) - 1
        hold_all(tb, None if last else marker_position(program, fault_epochs[number + 1]))

    missing = [offset for offset in range(-4, 5) if offset not in measured.values()]
    if missing:
        tb.error(f"readmits measured at {sorted(measured.values())} cycles from the marker vote, none at {missing}")
    await tb.finish()

    # free order as the resync requests settled it
    resyncs = [(epoch, source) for _, replica, kind, epoch, source in tb.command_log if replica == 1]
    early = [epoch == program.checkpoint(fault_epoch) for (epoch, _), fault_epoch in zip(resyncs, fault_epochs)]
    tb.log.info(f"resynchronized at the fault epoch's own commit: {early}")
    tb.expected = readmit_model(tb, fault_epochs, early)
    assert [(command.epoch, command.source) for command in tb.expected.commands] == resyncs
    assert_fault_free(tb)
    await tb.check_registers()
