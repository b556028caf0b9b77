import cocotb
from cocotb.triggers import RisingEdge

import registers as regs
from tb import TEST_TIMEOUT_US, Testbench, assert_fault_free, setup
from uk_ls_model import Fault, Lockstep, Settings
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
