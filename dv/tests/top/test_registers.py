import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.apb import ApbProt

from partitions import ApbPort, command_result, inject_heads, write_refused
from tb import PRIVILEGED, TEST_TIMEOUT_US, IrqWatch, setup, unsigned
from uk_model import Label
from uk_model.config import SWITCH_EDGE_IDLE
from uk_model.registers import (
    APB_WAIT_STATES,
    IRQ_FIREWALL,
    IRQ_LABEL,
    IRQ_OVERFLOW,
    IRQ_PART_DONE,
    IRQ_PART_ERROR,
    IRQ_STATUS_EVENT,
    access_refused,
    firewall_event,
    part_command,
    written_value,
)

UNMAPPED = [0x00C, 0x028, 0x03C, 0x068, 0x07C, 0x0C0, 0x400, 0xFFC]
UNALIGNED = [0x001, 0x012, 0x073, 0x105, 0x302]
UNPRIVILEGED = ApbProt.NONSECURE
ALL_PROT = 0b111
SPLIT = [0x1F] * 64  # 0-31 and 32-63


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_register_reset_values(dut):
    tb = await setup(dut, seed=601)
    checked = 0
    for register in tb.registers.values():
        assert register.reset is not None, f"{register.name} has no reset value in the model"
        value = await tb.read(register.address)
        expected = register.reads_as(register.reset)
        assert value == expected, f"{register.name} = {value:#x}, reset value {expected:#x}"
        checked += 1
    tb.log.info(f"{checked} reset values checked")
    assert checked == len(tb.registers)
    assert unsigned(dut.irq_o) == 0
    await tb.drain(limit=100)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_register_access_rules(dut):
    tb = await setup(dut, seed=602)
    read_write = [r for r in tb.registers.values() if r.access == "RW"]
    for register in read_write:
        await tb.write(register.address, 0xFFFFFFFF)
        value = await tb.read(register.address)
        expected = written_value(register, register.reset, 0xFFFFFFFF)
        assert value == expected, f"{register.name} reads {value:#x} after all ones, expected {expected:#x}"
        await tb.write(register.address, 0)
        value = await tb.read(register.address)
        expected = written_value(register, expected, 0)
        assert value == expected, f"{register.name} reads {value:#x} after zero, expected {expected:#x}"
        await tb.write(register.address, register.reset)
    tb.log.info(f"{len(read_write)} read-write registers checked")

    # Shadow writes alone change nothing that is active.
    assert await tb.read("PART_MASK_ACTIVE17") == 0x3F
    assert await tb.read("STAGEM_ENABLE") == 0
    assert await tb.read("LABEL5") == 0

    # Refused accesses answer PSLVERR and change nothing.
    for address in UNMAPPED + UNALIGNED:
        assert access_refused(address, write=False) and access_refused(address, write=True)
        await tb.read(address, error=True)
        await tb.write(address, 0x1234, error=True)
    read_only = [r for r in tb.registers.values() if r.access in ("RO", "RC")]
    for register in read_only:
        assert access_refused(register.address, write=True)
        await tb.write(register.address, 0xFFFFFFFF, error=True)
    for register in read_only:
        if register.access == "RO":
            value = await tb.read(register.address)
            assert value == register.reset, f"{register.name} = {value:#x} after a refused write"
    for name in ("CFG_COMMIT", "PART_CMD", "FAULT_COMMIT"):
        assert await tb.read(name) == 0, f"write-only {name} does not read as 0"

    # Unprivileged writes are refused, unprivileged reads allowed.
    await tb.write("WATCHDOG_LIMIT", 0x77, error=True, prot=UNPRIVILEGED)
    await tb.write("SW_LABEL0", Label(stage=2, link=5).to_register(), error=True, prot=UNPRIVILEGED)
    await tb.write("FAULT_COMMIT", 1, error=True, prot=UNPRIVILEGED)
    assert await tb.apb.read(tb.registers["WATCHDOG_LIMIT"].address, prot=UNPRIVILEGED) == 512
    assert await tb.apb.read(tb.registers["ID"].address, prot=UNPRIVILEGED) == tb.registers["ID"].reset
    assert await tb.read("SW_LABEL0") == 0
    await tb.write("WATCHDOG_LIMIT", 0x78, prot=ALL_PROT)
    assert await tb.read("WATCHDOG_LIMIT") == 0x78

    # Shadow masks and commands are refused while a command is busy. The command keeps
    # every mask as it is, so it is legal and runs its whole sequence.
    await tb.write("PART_CMD", part_command(0, 0x3F))
    assert access_refused(tb.registers["PART_MASK3"].address, write=True, busy=True)
    assert await write_refused(tb, "PART_MASK3", 0x07), "PART_MASK written while a command is busy"
    status = await tb.read("PART_STATUS")
    while status & 1:
        status = await tb.read("PART_STATUS")
    assert command_result(status) == (True, False, 0), f"PART_STATUS {status:#x}"
    assert await tb.read("PART_MASK3") == 0x3F, "a refused write during busy changed PART_MASK"
    await tb.drain(limit=100)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_register_strobes(dut):
    tb = await setup(dut, seed=604)
    register = tb.registers["WATCHDOG_LIMIT"]
    value = register.reset
    for data, strobe in ((0xABCD, 0b0001), (0x1234, 0b0010), (0xFFFF, 0b0000), (0x5678, 0b1100)):
        await tb.apb.write(register.address, data, strb=strobe, prot=PRIVILEGED)
        value = written_value(register, value, data, strobe)
        read = await tb.read(register.address)
        assert read == value, f"WATCHDOG_LIMIT {read:#x} after {data:#x} with strobes {strobe:#06b}, expected {value:#x}"

    # Action bits whose strobe is low do nothing.
    label = Label(stage=2, link=5)
    await tb.write("SW_LABEL0", label.to_register())
    # Labels are published after the stage-m boxes have switched in, well within the 200
    # cycles that commit_faults allows, so both waits below use that figure.
    await tb.apb.write(tb.registers["FAULT_COMMIT"].address, 1, strb=0b1110, prot=PRIVILEGED)
    await tb.cycles(200)
    assert await tb.read("LABEL0") == 0, "FAULT_COMMIT acted with its strobe low"
    await tb.write("PART_MASK8", 0x1F)
    await tb.apb.write(tb.registers["PART_CMD"].address, part_command(0, 0x3F), strb=0b0111, prot=PRIVILEGED)
    await tb.cycles(10)
    assert await tb.read("PART_STATUS") == 0, "PART_CMD acted with the go strobe low"
    assert await tb.read("PART_MASK_ACTIVE8") == 0x3F

    # The same writes with every strobe act.
    await tb.write("FAULT_COMMIT", 1)
    await tb.cycles(200)
    assert await tb.read("LABEL0") == label.to_register()
    await tb.write("IRQ_ENABLE", 0)
    irq = await tb.read("IRQ_STATUS")
    assert irq & IRQ_LABEL, f"IRQ_STATUS {irq:#x} after a label commit"
    await tb.apb.write(tb.registers["IRQ_STATUS"].address, IRQ_LABEL, strb=0b1110, prot=PRIVILEGED)
    assert await tb.read("IRQ_STATUS") & IRQ_LABEL, "write-one-to-clear acted with its strobe low"
    await tb.drain(limit=100)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_shadow_and_active(dut):
    tb = await setup(dut, seed=605)
    # Partition masks
    for port in range(32, 64):
        await tb.write(f"PART_MASK{port}", 0x0E)
    assert await tb.read("PART_MASK40") == 0x0F, "bit 0 of a shadow mask reads 0"
    assert await tb.read("PART_MASK_ACTIVE40") == 0x3F
    for port in range(32):
        await tb.write(f"PART_MASK{port}", 0x1F)
    await tb.write("PART_CMD", part_command(0, 0x3F))
    status = await tb.read("PART_STATUS")
    while status & 1:
        status = await tb.read("PART_STATUS")
    assert command_result(status) == (True, False, 0), f"PART_STATUS {status:#x}"
    for port in (0, 31, 32, 63):
        expected = 0x1F if port < 32 else 0x0F
        assert await tb.read(f"PART_MASK_ACTIVE{port}") == expected
    tb.config.free_mask = [0x1F] * 32 + [0x0F] * 32

    # Labels, box faults and the force bit
    labels = [Label(stage=2, link=37), None, Label(stage=0, link=3), Label(stage=7, link=3)]
    for index, label in enumerate(labels):
        await tb.write(f"SW_LABEL{index}", label.to_register() if label else 0)
    await tb.write("STAGE0_BOX_FAULT", 1 << 28)
    await tb.write("STAGEM_BOX_FAULT", 1 << 3)
    for index, label in enumerate(labels):
        assert await tb.read(f"SW_LABEL{index}") == (label.to_register() if label else 0)
        assert await tb.read(f"LABEL{index}") == 0, "a label was published before its commit"
    assert await tb.read("STAGE0_BYPASS") == 0 and await tb.read("STAGEM_ENABLE") == 0
    await tb.write("FAULT_COMMIT", 1)
    tb.config.labels = labels + [None] * 4
    tb.config.stage0_box_fault = 1 << 28
    tb.config.stagem_box_fault = 1 << 3
    await tb.cycles(20)
    for index, label in enumerate(labels):
        held = label is not None and 1 <= label.stage <= 6
        expected = label.to_register() if held else 0
        assert await tb.read(f"LABEL{index}") == expected, f"LABEL{index}"
    assert await tb.read("STAGE0_BYPASS") == 1 << 28
    assert tb.config.stagem_enable_mask() == 0xFFFF0000
    assert await tb.read("STAGEM_ENABLE") == tb.config.stagem_enable_mask()
    assert await tb.read("STAGEM_ACTIVE") == tb.config.stagem_enable_mask()
    assert await tb.read("STAGE0_ACTIVE") == 0xFFFFFFFF & ~(1 << 28)

    await tb.write("STAGEM_FORCE", 1)
    assert await tb.read("STAGEM_FORCE") == 1
    assert await tb.read("STAGEM_ENABLE") == tb.config.stagem_enable_mask(), "force acted before its commit"
    await tb.write("FAULT_COMMIT", 1)
    tb.config.stagem_force = True
    await tb.cycles(20)
    expected = tb.config.stagem_enable_mask()
    assert expected == 0xFFFFFFFF & ~(1 << 3)
    assert await tb.read("STAGEM_ENABLE") == expected
    assert await tb.read("STAGEM_ACTIVE") == expected

    # Timer registers read back their shadow
    for name, value in (("RETRANS_TIMEOUT", 2000), ("RETRY_LIMIT", 3), ("LEAK_PERIOD", 100)):
        await tb.write(name, value)
        assert await tb.read(name) == value
    await tb.write("CFG_COMMIT", 1)
    assert await tb.read("RETRANS_TIMEOUT") == 2000
    await tb.drain(limit=100)


async def raise_events(tb):
    """Raise every interrupt source that this release builds. Returns the bits raised."""
    await tb.set_partitions(SPLIT)
    await tb.write("SW_LABEL0", Label(stage=3, link=9).to_register())
    await tb.write("FAULT_COMMIT", 1)
    await tb.write("PART_MASK0", 0x0F)
    await tb.write("PART_CMD", part_command(0, 0x0F))  # cuts 0-31, error
    tb.random_packet(5, 50)  # outside, status event
    await inject_heads(tb, [(40, 8, 0)])  # exchange in the forced stage-5 box 8
    await tb.drain(limit=500)
    return IRQ_FIREWALL | IRQ_LABEL | IRQ_PART_DONE | IRQ_PART_ERROR | IRQ_STATUS_EVENT


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_interrupt_status_and_enable(dut):
    tb = await setup(dut, seed=603)
    raised = await raise_events(tb)
    status = await tb.read("IRQ_STATUS")
    assert status == raised, f"IRQ_STATUS {status:#x}, expected {raised:#x} (overflow is not built)"
    assert not status & IRQ_OVERFLOW and await tb.read("FAULT_STATUS") == 0
    assert unsigned(dut.irq_o) == 0, "irq_o high with every enable clear"

    for bit in range(6):
        await tb.write("IRQ_ENABLE", 1 << bit)
        await tb.cycles(2)
        assert unsigned(dut.irq_o) == raised >> bit & 1, f"irq_o with enable bit {bit}"
    await tb.write("IRQ_ENABLE", 0x3F)
    await tb.write("IRQ_STATUS", 0)
    assert await tb.read("IRQ_STATUS") == raised, "writing zeros cleared a bit"
    remaining = raised
    for bit in range(6):
        if not raised >> bit & 1:
            continue
        await tb.write("IRQ_STATUS", 1 << bit)
        remaining &= ~(1 << bit)
        value = await tb.read("IRQ_STATUS")
        assert value == remaining, f"IRQ_STATUS {value:#x} after clearing bit {bit}, expected {remaining:#x}"
        await tb.cycles(2)
        assert unsigned(dut.irq_o) == int(remaining != 0)

    assert await tb.read("STATUS_COUNT5") == 1
    assert await tb.read("STATUS_COUNT5") == 0
    event = await tb.read("FIREWALL_EVENT")
    assert event == firewall_event(stage=5, box=8, port_input=1, count=1), f"FIREWALL_EVENT {event:#x}"
    assert await tb.read("FIREWALL_EVENT") == 0


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_interrupt_clear_collision(dut):
    """A write-one-to-clear in the cycle of a new event of the same bit leaves the bit set."""
    tb = await setup(dut, seed=606)
    await tb.write("IRQ_ENABLE", IRQ_PART_DONE)
    apb = ApbPort(tb)
    watch = IrqWatch(tb)
    address = tb.registers["PART_CMD"].address
    clear_address = tb.registers["IRQ_STATUS"].address
    outcomes = {}
    # A command that keeps every mask is legal on an idle network, so its done comes at a
    # fixed edge after the go (the 21st, once the fault manager has published); the clears
    # sweep across it.
    for delay in range(3, 30):
        _, error, go = await apb.access(address, write=True, data=part_command(0, 0x3F))
        assert not error
        _, error, edge = await apb.access(clear_address, write=True, data=IRQ_PART_DONE, at=go + delay)
        assert not error and edge == go + delay
        await tb.cycles(34)
        left = await tb.read("IRQ_STATUS") & IRQ_PART_DONE
        status = await tb.read("PART_STATUS")
        assert command_result(status) == (True, False, 0), f"PART_STATUS {status:#x}"
        if not left:
            # A clear that won must follow an event that software could see.
            assert watch.since(go), f"clear {delay} cycles after the go lost the done event"
        outcomes[delay] = bool(left)
        await tb.write("IRQ_STATUS", IRQ_PART_DONE)
        await tb.cycles(2)
    tb.log.info(f"done bit left set, by clear delay after the go: {outcomes}")
    assert any(outcomes.values()) and not all(outcomes.values()), "the clears never met the event"
    await tb.drain(limit=100)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_status_count_read_collision(dut):
    """Clearing reads of STATUS_COUNT under a stream of reports lose and double nothing."""
    tb = await setup(dut, seed=607)
    await tb.set_partitions(SPLIT)
    apb = ApbPort(tb)
    address = tb.registers["STATUS_COUNT7"].address
    for index in range(60):
        tb.send(7, 40 + index % 8, [index])  # outside 0-31, refused
    counted = 0
    edges = []
    while not tb.idle() or len(edges) < 4:
        # A random idle cycle between reads moves their phase against the reports.
        if tb.random.random() < 0.5:
            await tb.cycles(1)
        value, error, edge = await apb.access(address)
        assert not error
        counted += value
        edges.append(edge)
    await tb.cycles(20)
    counted += await tb.read("STATUS_COUNT7")
    reports = [event[0] for event in tb.status_events if event[1] == 7]
    await tb.drain(limit=200)
    assert len(reports) == 60
    assert counted == len(reports), f"clearing reads counted {counted} of {len(reports)} reports"
    met = sum(1 for edge in edges if edge in reports)
    tb.log.info(f"{len(reports)} reports, {len(edges)} clearing reads, {met} reads clearing in a report cycle")
    assert met, "no clearing read met a report"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_firewall_event_record(dut):
    tb = await setup(dut, seed=608)
    await tb.set_partitions(SPLIT)

    # Reports in one cycle: the lowest box input is recorded and the others counted.
    await inject_heads(tb, [(39, 7, 0), (34, 2, 0), (5, 37, 0), (2, 34, 0)])
    event = await tb.read("FIREWALL_EVENT")
    assert event == firewall_event(stage=5, box=2, port_input=0, count=4), f"FIREWALL_EVENT {event:#x}"
    assert await tb.read("FIREWALL_EVENT") == 0

    # The count of later events saturates at 15.
    await inject_heads(tb, [(source, source - 32, 0) for source in range(40, 60)])
    event = await tb.read("FIREWALL_EVENT")
    assert event == firewall_event(stage=5, box=8, port_input=1, count=20), f"FIREWALL_EVENT {event:#x}"

    # Clearing reads while reports arrive one a cycle: every report is in exactly one record.
    apb = ApbPort(tb)
    address = tb.registers["FIREWALL_EVENT"].address
    worms = [(source, source - 32, 2 * (source - 32)) for source in range(32, 52)]
    injection = cocotb.start_soon(inject_heads(tb, worms))
    counted = 0
    while not injection.done():
        value, _, _ = await apb.access(address)
        counted += (value >> 31 & 1) + (value & 0xF)
    value, _, _ = await apb.access(address)
    counted += (value >> 31 & 1) + (value & 0xF)
    assert counted == len(worms), f"records hold {counted} of {len(worms)} firewall reports"
    await tb.drain(limit=100)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_status_interrupt(dut):
    tb = await setup(dut, seed=603)
    await tb.set_partitions([0x1F] * 64)
    await tb.write("IRQ_STATUS", 0x3F)
    await tb.write("IRQ_ENABLE", 1 << 5)
    assert unsigned(dut.irq_o) == 0
    tb.random_packet(2, 50)
    await tb.drain(limit=2000)
    assert (await tb.read("IRQ_STATUS")) >> 5 & 1
    assert unsigned(dut.irq_o) == 1
    await tb.write("IRQ_STATUS", 1 << 5)
    assert not (await tb.read("IRQ_STATUS")) >> 5 & 1
    await tb.cycles(2)
    assert unsigned(dut.irq_o) == 0
    assert await tb.read("STATUS_COUNT2") == 1
    assert await tb.read("STATUS_COUNT2") == 0


class ApbWatch:
    """Completed APB transfers as (completing edge, wait states, error), from the bus alone."""

    def __init__(self, tb):
        self.tb = tb
        self.transfers = []
        self.errors = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        waits = 0
        while self.running:
            # Values after the falling edge are the ones the next rising edge samples.
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            edge = self.tb.cycle + 1
            ready = unsigned(dut.apb_pready_o)
            error = unsigned(dut.apb_pslverr_o)
            if error and not ready:
                self.errors.append(f"edge {edge}: PSLVERR without PREADY")
            if not (unsigned(dut.apb_psel_i) and unsigned(dut.apb_penable_i)):
                if ready:
                    self.errors.append(f"edge {edge}: PREADY outside an access phase")
                waits = 0
            elif ready:
                self.transfers.append((edge, waits, error))
                waits = 0
            else:
                waits += 1


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_apb_wait_states(dut):
    """Every transfer has exactly the interface note's wait states, and a read returns the
    state of its wait-state cycle, one edge before it completes."""
    tb = await setup(dut, seed=609)
    watch = ApbWatch(tb)
    apb = ApbPort(tb)

    # Reads and writes of every kind through the cocotbext-apb master, refused ones too
    for register in tb.registers.values():
        await tb.read(register.address)
    for name in ("WATCHDOG_LIMIT", "IRQ_ENABLE", "PART_MASK5", "SW_LABEL3", "IRQ_STATUS", "LINK_EVENT9"):
        await tb.write(name, tb.registers[name].reset or 0)
    for address in UNMAPPED[:3] + UNALIGNED[:2]:
        await tb.read(address, error=True)
    await tb.write("ID", 0, error=True)
    await tb.write("WATCHDOG_LIMIT", 0x40, error=True, prot=UNPRIVILEGED)

    # Back to back through ApbPort, each acting on the edge asked for
    # A write acts on its completing edge and a read samples on the edge before it, so
    # with the setup phase in the cycle after a completion they act 2 + APB_WAIT_STATES and
    # 2 edges after it.
    completed = tb.cycle + 2
    for name, write in (("WATCHDOG_LIMIT", True), ("WATCHDOG_LIMIT", False), ("CFG_COMMIT", True),
                        ("WATCHDOG_LIMIT_ACTIVE", False), ("ID", False)):
        at = completed + 2 + (APB_WAIT_STATES if write else 0)
        data = 1 if name == "CFG_COMMIT" else 0x300
        value, error, acted = await apb.access(tb.registers[name].address, write=write, data=data, at=at)
        assert not error and acted == at and apb.waits == APB_WAIT_STATES, f"{name}: edge {acted}, asked {at}"
        if name.startswith("WATCHDOG_LIMIT") and not write:
            assert value == 0x300, f"{name} read {value:#x}"
        completed = acted + (0 if write else APB_WAIT_STATES)

    # Sample edge: the masks switch on the SWITCH_EDGE_IDLE-th edge after the go, so a read
    # sampling on that edge sees the old mask and completes one edge later.
    active48 = tb.registers["PART_MASK_ACTIVE48"].address
    samples = []
    for offset, masks in ((SWITCH_EDGE_IDLE, SPLIT), (SWITCH_EDGE_IDLE + 1, [0x3F] * 64)):
        old = tb.config.free_mask[48]
        for port in range(64):
            if masks[port] != tb.config.free_mask[port]:
                await tb.write(f"PART_MASK{port}", masks[port])
        _, error, start = await apb.access(tb.registers["PART_CMD"].address, write=True, data=part_command(0, 0x3F))
        assert not error
        value, _, acted = await apb.access(active48, at=start + offset)
        completed = [transfer for transfer in watch.transfers if transfer[0] > acted][:1]
        samples.append((offset, value, completed))
        expected = masks[48] if offset > SWITCH_EDGE_IDLE else old
        assert value == expected, f"PART_MASK_ACTIVE48 {value:#x} read at edge {offset} after the go, expected {expected:#x}"
        assert completed and completed[0][0] == acted + APB_WAIT_STATES, \
            f"read sampling on edge {acted} completed at {completed[:1]}"
        status = await tb.read("PART_STATUS")
        while status & 1:
            status = await tb.read("PART_STATUS")
        assert command_result(status) == (True, False, 0), f"PART_STATUS {status:#x}"
        tb.config.free_mask = list(masks)

    watch.running = False
    waits = sorted({transfer[1] for transfer in watch.transfers})
    tb.log.info(f"{len(watch.transfers)} transfers, wait states {waits}, sample reads {samples}")
    assert not watch.errors, "; ".join(watch.errors[:5])
    assert len(watch.transfers) > len(tb.registers) and waits == [APB_WAIT_STATES], f"wait states seen: {waits}"
    await tb.drain(limit=100)
