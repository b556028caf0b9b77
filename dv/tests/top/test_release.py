import pathlib

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from faults import FLIT_DATA, FLIT_HEAD, FLIT_TAIL, FLIT_VC, Faults, bit, check_no_labels, configure, fault_setup, is_valid
from partitions import ApbPort, command_result, wait_command
from tb import PRIVILEGED, TEST_TIMEOUT_US, TestFailure, setup, unsigned
from uk_model import Label
from uk_model.c_header import parse_header
from uk_model.config import PART_ERROR_ABORTED, SWITCH_EDGE_IDLE, abort_edge_outcome, partition_command_error
from uk_model.config import COMMIT_LABEL_EDGE, COMMIT_STEP_ONE_EDGE, HOLD_EDGE, label_commit_outcomes, region_holds_label
from uk_model.registers import (
    ABORT_RESULT_EDGE,
    APB_WAIT_STATES,
    IRQ_LINK_EVENT,
    IRQ_PART_DONE,
    PART_CMD_ABORT,
    PART_CMD_GO,
    part_abort,
    part_command,
    register_groups,
)

HEADER = pathlib.Path(__file__).resolve().parents[3] / "sw" / "uk_min_regs.h"
UNPRIVILEGED = 0
SPLIT = [0x1F] * 64  # 0-31 and 32-63
UPPER_QUARTERS = [0x1F] * 32 + [0x0F] * 32  # 0-31, 32-47 and 48-63


def header_registers(num_ports):
    """(name, address, register) for every register offset that the C header names."""
    constants, macros = parse_header(HEADER.read_text())
    groups = register_groups(num_ports)
    found = []
    for base, registers in groups.items():
        name = f"UK_{base}"
        if name in constants:
            found.append((name, constants[name], registers[0]))
        elif name in macros:
            found += [(f"{name}({index})", macros[name](index), register) for index, register in enumerate(registers)]
    return constants, found


# IDENTIFICATION
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_version_register(dut):
    tb = await setup(dut, seed=701)
    apb = ApbPort(tb)
    constants, _ = parse_header(HEADER.read_text())
    register = tb.registers["VERSION"]
    assert constants["UK_VERSION"] == register.address == 0x008

    value, error, _ = await apb.access(register.address)
    assert not error, "VERSION answered PSLVERR"
    assert value == register.reset == constants["UK_VERSION_VALUE"], f"VERSION {value:#010x}"
    major = (value & constants["UK_VERSION_MAJOR_MASK"]) >> constants["UK_VERSION_MAJOR_SHIFT"]
    minor = (value & constants["UK_VERSION_MINOR_MASK"]) >> constants["UK_VERSION_MINOR_SHIFT"]
    assert (major, minor) == (1, 0), f"version {major}.{minor}"

    _, error, _ = await apb.access(register.address, write=True, data=0xFFFF_FFFF)
    assert error, "a write to the read-only VERSION was taken"
    value, _, _ = await apb.access(register.address, prot=UNPRIVILEGED)
    assert value == register.reset, f"VERSION {value:#010x} after a refused write"
    await tb.drain(limit=100)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_header_registers_after_reset(dut):
    """Every register that the C header names reads its map reset value after reset."""
    tb = await setup(dut, seed=702)
    apb = ApbPort(tb)
    constants, named = header_registers(tb.num_ports)
    assert len({register.name for _, _, register in named}) == len(tb.registers), "the header misses registers"
    wrong = []
    for name, address, register in named:
        value, error, _ = await apb.access(address)
        expected = register.reads_as(register.reset)
        if error:
            wrong.append(f"{name} at {address:#05x} answered PSLVERR")
        elif value != expected:
            wrong.append(f"{name} at {address:#05x} reads {value:#x}, reset value {expected:#x}")
        for suffix in ("_RESET", "_VALUE"):
            if f"{name}{suffix}" in constants and constants[f"{name}{suffix}"] != expected:
                wrong.append(f"{name}{suffix} is {constants[name + suffix]:#x}, reset value {expected:#x}")
    tb.log.info(f"{len(named)} header registers read")
    assert not wrong, "\n".join(wrong)
    await tb.drain(limit=100)


# RESET
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_reset_assertion_and_port_opening(dut):
    """Reset asserted between edges clears the outputs at once, and the ports open on the 3rd edge."""
    tb = await setup(dut, seed=703)
    held_port, source, dest = 40, 12, 34

    # Raise irq_o and hold a beat at a stalled egress.
    await tb.write("IRQ_ENABLE", IRQ_PART_DONE)
    await tb.write("PART_CMD", part_command(0, 0x3F))
    assert command_result(await wait_command(tb, 200)) == (True, False, 0)
    tb.egress_hold = 1 << held_port
    tb.random_packet(3, held_port, beats=16)
    for _ in range(300):
        await RisingEdge(dut.clk_i)
        if unsigned(dut.rx_tile_tvalid_o) >> held_port & 1:
            break
    else:
        raise TestFailure(f"cycle watchdog: no beat at egress {held_port}")
    assert unsigned(dut.irq_o) == 1, "irq_o low with the done bit enabled"

    # Assert reset a quarter of a cycle after an edge, with an APB read in setup.
    await RisingEdge(dut.clk_i)
    await Timer(3, unit="ns")
    dut.rst_ni.value = 0
    tb.in_reset = True
    tb.abandon_traffic()
    tb.egress_hold = 0
    dut.apb_psel_i.value = 1
    dut.apb_penable_i.value = 0
    dut.apb_pwrite_i.value = 0
    dut.apb_paddr_i.value = tb.registers["PARAM"].address
    dut.apb_pprot_i.value = PRIVILEGED
    await Timer(1, unit="ns")
    outputs = {
        "tx_tile_tready_o": dut.tx_tile_tready_o,
        "apb_pready_o": dut.apb_pready_o,
        "rx_tile_tvalid_o": dut.rx_tile_tvalid_o,
        "tx_tile_status_valid_o": dut.tx_tile_status_valid_o,
        "irq_o": dut.irq_o,
    }
    high = {name: unsigned(handle) for name, handle in outputs.items() if unsigned(handle)}
    assert not high, f"1 ns after the assertion, before any edge: {high}"

    await FallingEdge(dut.clk_i)
    dut.apb_penable_i.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        high = {name: unsigned(handle) for name, handle in outputs.items() if unsigned(handle)}
        assert not high, f"in reset: {high}"

    # Release, with a packet offered from the first cycle and the read still in its access phase.
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    tb.in_reset = False
    tb.reset_release_cycle = tb.cycle + 1
    tb.random_packet(source, dest, beats=2)
    seen = []
    for edge in range(1, 5):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        seen.append((edge, unsigned(dut.tx_tile_tready_o) >> source & 1, unsigned(dut.apb_pready_o),
                     unsigned(dut.rx_tile_tvalid_o), unsigned(dut.tx_tile_status_valid_o), unsigned(dut.irq_o)))
        if edge == 3 + APB_WAIT_STATES:
            read_data = unsigned(dut.apb_prdata_o)
            read_error = unsigned(dut.apb_pslverr_o)
    tb.log.info(f"(edge, tready[{source}], pready, egress valid, status valid, irq): {seen}")
    for edge, ready, pready, valid, status, irq in seen:
        assert not (valid or status or irq), f"edge {edge} after release: outputs {seen[edge - 1]}"
        # The read held in its access phase has its wait state in the first open cycle.
        opened = edge >= 3
        completing = edge >= 3 + APB_WAIT_STATES
        assert ready == opened and pready == completing, f"edge {edge} after release: tready {ready}, pready {pready}"
    assert not read_error and read_data == tb.registers["PARAM"].reset, f"PARAM {read_data:#x}, PSLVERR {read_error}"
    # The transfer is held through the edge that completes it.
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0

    tb.config.free_mask = [0x3F] * 64
    before = tb.board.good_copies
    await tb.drain(limit=2000)
    assert tb.board.good_copies - before == 1, "the packet offered at the release was not delivered once"


# PARTITION COMMAND EDGES
async def go(tb, apb, base, mask, masks):
    for port in range(32, 64):
        await tb.write(f"PART_MASK{port}", masks[port])
    _, error, edge = await apb.access(tb.registers["PART_CMD"].address, write=True, data=part_command(base, mask))
    assert not error, "PART_CMD go refused while idle"
    return edge


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_partition_switch_and_abort_edges(dut):
    """On an idle region the masks switch on the 7th edge after the go, and an abort completing
    on the 6th edge or earlier wins."""
    tb = await setup(dut, seed=704)
    apb = ApbPort(tb)
    await tb.set_partitions(SPLIT)
    command = tb.registers["PART_CMD"].address
    active48 = tb.registers["PART_MASK_ACTIVE48"].address

    # Reads at the switch edge see the old mask, one edge later the new one.
    for offset in (SWITCH_EDGE_IDLE, SWITCH_EDGE_IDLE + 1):
        target = UPPER_QUARTERS if tb.config.free_mask[48] == 0x1F else SPLIT
        start = await go(tb, apb, 32, 0x1F, target)
        value, _, _ = await apb.access(active48, at=start + offset)
        expected = target[48] if offset > SWITCH_EDGE_IDLE else tb.config.free_mask[48]
        assert value == expected, f"PART_MASK_ACTIVE48 {value:#x} in a read at {offset} edges after the go"
        assert command_result(await wait_command(tb, 300)) == (True, False, 0)
        tb.config.free_mask[32:] = target[32:]

    outcomes = {}
    for delay in range(3, SWITCH_EDGE_IDLE + 4):
        target = UPPER_QUARTERS if tb.config.free_mask[48] == 0x1F else SPLIT
        code, after = abort_edge_outcome(tb.config, 32, 0x1F, target, delay)
        start = await go(tb, apb, 32, 0x1F, target)
        _, error, edge = await apb.access(command, write=True, data=part_abort(), at=start + delay)
        assert not error and edge == start + delay, f"abort {delay} edges after the go: PSLVERR {error}, edge {edge}"
        if code == PART_ERROR_ABORTED:
            status, _, _ = await apb.access(tb.registers["PART_STATUS"].address, at=edge + ABORT_RESULT_EDGE + 1)
            assert command_result(status) == (False, True, code) and not status & 1, \
                f"abort {delay} edges after the go: PART_STATUS {status:#x} {ABORT_RESULT_EDGE + 1} edges later"
        status = await wait_command(tb, 300)
        assert command_result(status) == (code == 0, code != 0, code), f"abort {delay} edges after the go: {status:#x}"
        for port in (32, 47, 48, 63):
            value = await tb.read(f"PART_MASK_ACTIVE{port}")
            assert value == after.free_mask[port], f"abort at {delay}: PART_MASK_ACTIVE{port} {value:#x}"
        tb.config.free_mask = list(after.free_mask)
        outcomes[delay] = code
    tb.log.info(f"result code by abort edge after the go: {outcomes}")

    # Traffic still follows the masks that the sweep left.
    for source in (33, 40, 50, 60):
        for dest in (34, 47, 49, 62, 5):
            tb.random_packet(source, dest, beats=3)
    await tb.drain(limit=3000)


# ACCESS RULES WHILE A COMMAND WAITS
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_busy_access_rules(dut):
    """A command held by a stalled consumer refuses the busy writes, takes CFG_COMMIT and an abort."""
    tb = await setup(dut, seed=705)
    apb = ApbPort(tb)
    await tb.set_partitions(SPLIT)
    tb.random_packet(2, 50)  # outside 0-31, refused
    tb.egress_hold = 1 << 40
    tb.random_packet(33, 40, beats=16)
    await tb.cycles(200)

    # A clearing read clears whatever its privilege.
    value, error, _ = await apb.access(tb.registers["STATUS_COUNT2"].address, prot=UNPRIVILEGED)
    assert not error and value == 1, f"unprivileged STATUS_COUNT2 read {value:#x}, PSLVERR {error}"
    assert await tb.read("STATUS_COUNT2") == 0, "an unprivileged clearing read did not clear"

    for port in range(32, 64):
        await tb.write(f"PART_MASK{port}", UPPER_QUARTERS[port])
    await tb.write("PART_CMD", part_command(32, 0x1F))
    await tb.cycles(50)
    assert await tb.read("PART_STATUS") & 1, "the command did not wait for the stalled consumer"

    refused = {
        "PART_TIMEOUT": (tb.registers["PART_TIMEOUT"].address, 100, 0xF),
        "PART_MASK40": (tb.registers["PART_MASK40"].address, 0x07, 0xF),
        "PART_CMD go": (tb.registers["PART_CMD"].address, part_command(32, 0x1F), 0xF),
        "PART_CMD abort, strobe 3 low": (tb.registers["PART_CMD"].address, PART_CMD_ABORT, 0x7),
    }
    for name, (address, data, strobe) in refused.items():
        _, error, _ = await apb.access(address, write=True, data=data, strobe=strobe)
        assert error, f"{name} taken while busy"
    assert await tb.read("PART_TIMEOUT") == 0 and await tb.read("PART_MASK40") == UPPER_QUARTERS[40]

    await tb.write("FAULT_THRESHOLD", 7)
    _, error, _ = await apb.access(tb.registers["CFG_COMMIT"].address, write=True, data=1)
    assert not error, "CFG_COMMIT refused while a command is busy"
    assert await tb.read("FAULT_THRESHOLD_ACTIVE") == 7
    assert await tb.read("PART_STATUS") & 1

    _, error, _ = await apb.access(tb.registers["PART_CMD"].address, write=True, data=PART_CMD_ABORT | PART_CMD_GO)
    assert not error, "abort refused while busy"
    status = await wait_command(tb, 100)
    assert command_result(status) == (False, True, PART_ERROR_ABORTED), f"PART_STATUS {status:#x} after the abort"
    assert await tb.read("PART_MASK_ACTIVE48") == 0x1F
    tb.egress_hold = 0
    await tb.drain(limit=3000)

    # While idle the abort bit is no error, and with the go it starts a command.
    _, error, _ = await apb.access(tb.registers["PART_CMD"].address, write=True, data=PART_CMD_ABORT)
    assert not error and await tb.read("PART_STATUS") == status
    await tb.write("PART_CMD", PART_CMD_ABORT | part_command(32, 0x1F))
    assert command_result(await wait_command(tb, 300)) == (True, False, 0)
    assert await tb.read("PART_MASK_ACTIVE48") == 0x0F
    tb.config.free_mask = list(UPPER_QUARTERS)
    for source in (33, 47, 48, 63):
        tb.random_packet(source, source ^ 0x08)
        tb.random_packet(source, source ^ 0x10)  # refused
    await tb.drain(limit=3000)


# FAULT COMMITS THAT MEET
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_fault_commit_during_publication(dut):
    """A FAULT_COMMIT while the previous one is still being published: the state ends at the second."""
    tb = await setup(dut, seed=706)
    apb = ApbPort(tb)
    first, second = Label(stage=3, link=9), Label(stage=2, link=40, box=True)
    label0 = tb.registers["SW_LABEL0"].address
    commit = tb.registers["FAULT_COMMIT"].address
    await apb.access(label0, write=True, data=first.to_register())
    _, _, edge = await apb.access(commit, write=True, data=1)
    await apb.access(label0, write=True, data=second.to_register(), at=edge + 3)
    _, error, second_edge = await apb.access(commit, write=True, data=1, at=edge + 6)
    assert not error and second_edge == edge + 6
    early, _, _ = await apb.access(tb.registers["LABEL0"].address, at=edge + 9)
    tb.log.info(f"LABEL0 {early:#x} three edges after the second commit")
    tb.config.labels = [second] + [None] * 7

    await tb.cycles(300)
    assert await tb.read("LABEL0") == second.to_register()
    for index in range(1, 8):
        assert await tb.read(f"LABEL{index}") == 0
    expected = tb.config.stagem_enable_mask()
    assert await tb.read("STAGEM_ENABLE") == expected and await tb.read("STAGEM_ACTIVE") == expected
    for source in range(0, 64, 3):
        tb.random_packet(source, (source * 11 + 7) % 64, beats=4)
    await tb.drain(limit=5000)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_partition_command_edges(dut):
    """Hold, rejection and done of a command on an idle network, at their edges after the go.

    A result reported on edge X is shown by PART_STATUS from edge X + 1, so a read at edge
    X + 2 returns it and one at edge X + 1 still reads busy (ApbPort edges).
    """
    tb = await setup(dut, seed=707)
    apb = ApbPort(tb)
    command = tb.registers["PART_CMD"].address
    status_address = tb.registers["PART_STATUS"].address
    everyone = (1 << tb.num_ports) - 1
    reported = {"rejected": 2, "done": 21}

    # The hold closes every ingress of the region from the 2nd edge.
    ready = []
    watching = [True]

    async def watch_ready():
        while watching[0]:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            ready.append((tb.cycle, unsigned(dut.tx_tile_tready_o)))

    await tb.cycles(2)
    before = unsigned(dut.tx_tile_tready_o)
    assert before == everyone, f"tready {before:#x} on an idle network"
    cocotb.start_soon(watch_ready())
    _, error, start = await apb.access(command, write=True, data=part_command(0, 0x3F))
    assert not error
    status = await wait_command(tb, 300)
    watching[0] = False
    assert command_result(status) == (True, False, 0)
    closed = [cycle - start for cycle, vector in ready if vector != everyone]
    assert closed and closed[0] == 2, f"ingress closed from edge {closed[:1]} after the go, expected 2"
    assert all(vector == 0 for cycle, vector in ready if cycle - start in closed), "a port open during the hold"
    tb.log.info(f"ingress closed after edges {closed[0]} to {closed[-1]} after the go")

    # Rejected (ports 0 to 15 would not agree on their masks) and done on an idle region.
    masks = [0x3F] * 64
    masks[0] = 0x0F
    assert partition_command_error(tb.config, 0, 0x3F, masks) == 1
    await tb.write("PART_MASK0", 0x0F)
    for name, expected_code in (("rejected", 1), ("done", 0)):
        if name == "done":
            await tb.write("PART_MASK0", 0x3F)
        for offset in (reported[name] + 1, reported[name] + 2):
            _, error, start = await apb.access(command, write=True, data=part_command(0, 0x3F))
            assert not error
            status, _, _ = await apb.access(status_address, at=start + offset)
            if offset == reported[name] + 1:
                assert status & 1, f"{name}: PART_STATUS {status:#x} in a read at {offset} edges after the go"
            else:
                assert command_result(status) == (expected_code == 0, expected_code != 0, expected_code) and \
                    not status & 1, f"{name}: PART_STATUS {status:#x} in a read at {offset} edges after the go"
            await wait_command(tb, 300)
    assert await tb.read("PART_MASK_ACTIVE0") == 0x3F
    await tb.drain(limit=100)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_partition_timeout_against_switch(dut):
    """On an idle region the switch is taken in the 5th cycle of the hold, so a PART_TIMEOUT of
    4 or less ends the command with code 2 and nothing switched, and 5 or more lets it switch."""
    tb = await setup(dut, seed=708)
    await tb.set_partitions(SPLIT)
    hold_cycles = SWITCH_EDGE_IDLE - 2
    outcomes = {}
    for timeout in (1, hold_cycles - 1, hold_cycles, hold_cycles + 1, 100):
        target = UPPER_QUARTERS if tb.config.free_mask[48] == 0x1F else SPLIT
        await tb.write("PART_TIMEOUT", timeout)
        for port in range(32, 64):
            await tb.write(f"PART_MASK{port}", target[port])
        await tb.write("PART_CMD", part_command(32, 0x1F))
        status = await wait_command(tb, 300)
        expected = 2 if timeout < hold_cycles else 0
        outcomes[timeout] = command_result(status)[2]
        assert command_result(status) == (expected == 0, expected != 0, expected), \
            f"PART_TIMEOUT {timeout}: PART_STATUS {status:#x}"
        if expected == 0:
            tb.config.free_mask[32:] = target[32:]
        for port in (32, 47, 48, 63):
            value = await tb.read(f"PART_MASK_ACTIVE{port}")
            assert value == tb.config.free_mask[port], f"PART_TIMEOUT {timeout}: PART_MASK_ACTIVE{port} {value:#x}"
    tb.log.info(f"result code by PART_TIMEOUT: {outcomes}")
    for source in (33, 40, 50, 60):
        tb.random_packet(source, source ^ 0x10)
        tb.random_packet(source, source ^ 0x04)
    await tb.drain(limit=3000)


async def watch_ready(tb, ports, seen, running):
    """(edge, tready of the ports) after every edge while running."""
    bits = sum(1 << port for port in ports)
    while running[0]:
        await RisingEdge(tb.dut.clk_i)
        await ReadOnly()
        seen.append((tb.cycle, unsigned(tb.dut.tx_tile_tready_o) & bits))


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_label_commit_against_partition_switch(dut):
    """FAULT_COMMITs of a label in the region swept across a command on an idle region.

    The label aborts the command when its update is between its two steps while the command
    waits (model, label_commit_outcomes). A label whose step one comes after the switch
    does not, and is published after done under the new partitions. Either way the label is
    published no earlier than the 14th edge and the masks match the result.
    """
    tb = await setup(dut, seed=709)
    apb = ApbPort(tb)
    await tb.set_partitions(SPLIT)
    command = tb.registers["PART_CMD"].address
    commit = tb.registers["FAULT_COMMIT"].address
    label0 = tb.registers["LABEL0"].address
    label = Label(stage=2, link=40)
    region = range(32, 64)
    everyone = sum(1 << port for port in region)
    assert region_holds_label(tb.config, label, 32, 0x1F)
    outcomes = {}
    for offset in (-80, -12, -6, 3, 5, 6, 7, 10):
        target = UPPER_QUARTERS if tb.config.free_mask[48] == 0x1F else SPLIT
        for port in region:
            await tb.write(f"PART_MASK{port}", target[port])
        await tb.write("SW_LABEL0", label.to_register())
        tb.config.labels = [label] + [None] * 7
        seen, running = [], [True]
        cocotb.start_soon(watch_ready(tb, region, seen, running))
        reads = []

        async def read_label(at=None):
            value, _, edge = await apb.access(label0, at=at)
            reads.append((edge, value))

        # LABEL0 is read every 4th edge from the commit, around the go, until it shows the label.
        if offset < 0:
            _, _, edge = await apb.access(commit, write=True, data=1)
            start = edge - offset
            # A read takes 3 + APB_WAIT_STATES edges and the go needs 2 + APB_WAIT_STATES
            # ahead of its edge.
            while tb.cycle + 6 + APB_WAIT_STATES <= start and not any(value for _, value in reads):
                await read_label()
            await apb.access(command, write=True, data=part_command(32, 0x1F), at=start)
        else:
            _, _, start = await apb.access(command, write=True, data=part_command(32, 0x1F))
            _, _, edge = await apb.access(commit, write=True, data=1, at=start + offset)
        assert edge - start == offset, f"commit at {edge - start}, wanted {offset}"
        while not any(value for _, value in reads):
            await read_label()
            if tb.cycle - start > 1000:
                raise TestFailure(f"commit {offset} edges from the go: label not published after 1000 cycles")
        status = await wait_command(tb, 2000)
        running[0] = False
        done, error, code = command_result(status)
        outcomes[offset] = code

        # Edges from the go: hold, release, and the label's publication as LABEL0 showed it.
        held = [cycle - start for cycle, ready in seen if ready == 0]
        assert held and held[0] == HOLD_EDGE, f"commit {offset} edges from the go: hold from edge {held[:1]}"
        released = next((cycle - start for cycle, ready in seen if cycle - start > held[0] and ready == everyone), None)
        assert released is not None, f"commit {offset} edges from the go: hold never released"
        assert all(value in (0, label.to_register()) for _, value in reads), f"LABEL0 reads {reads}"
        earliest = max((cycle for cycle, value in reads if value == 0), default=edge) - start
        latest = min(cycle for cycle, value in reads if value) - start - 1
        assert earliest <= latest, f"commit {offset} edges from the go: LABEL0 reads {reads}"
        assert latest >= offset + COMMIT_LABEL_EDGE, \
            f"commit {offset} edges from the go: label published by edge {latest}, before its 14th edge"

        allowed = label_commit_outcomes(tb.config, 32, 0x1F, target, label, offset, (earliest, latest))
        codes = [allowed_code for allowed_code, _ in allowed]
        tb.log.info(f"commit {offset}: hold {held[0]} to {released}, label published after edge "
                    f"{earliest} to {latest}, code {code}, allowed {codes}")
        matches = [after for allowed_code, after in allowed if allowed_code == code]
        assert matches and (done, error) == (code == 0, code != 0), \
            f"commit {offset} edges from the go: PART_STATUS {status:#x}, allowed codes {codes}"
        tb.config.free_mask = list(matches[0].free_mask)
        for port in (32, 47, 48, 63):
            value = await tb.read(f"PART_MASK_ACTIVE{port}")
            assert value == tb.config.free_mask[port], f"commit {offset}: PART_MASK_ACTIVE{port} {value:#x}"
        if offset + COMMIT_STEP_ONE_EDGE > SWITCH_EDGE_IDLE:
            assert code == 0 and earliest > released, \
                f"commit {offset} edges from the go: label published after edge {earliest}, done on {released}"

        # Published under the partitions that the result left.
        await tb.cycles(150)
        assert await tb.read("LABEL0") == label.to_register(), f"commit {offset} edges from the go: label lost"
        for name in ("STAGEM_ENABLE", "STAGEM_ACTIVE"):
            value = await tb.read(name)
            expected = tb.config.stagem_enable_mask()
            assert value == expected, f"commit {offset} edges from the go: {name} {value:#x}, model {expected:#x}"

        # Clear the label before the next round.
        await tb.write("SW_LABEL0", 0)
        await tb.write("FAULT_COMMIT", 1)
        tb.config.labels = [None] * 8
        await tb.cycles(150)
        assert await tb.read("LABEL0") == 0 and await tb.read("STAGEM_ENABLE") == 0
    tb.log.info(f"result code by FAULT_COMMIT edge against the go: {outcomes}")

    for source in (33, 40, 50, 60):
        tb.random_packet(source, source ^ 0x10)
        tb.random_packet(source, source ^ 0x04)
    await tb.drain(limit=3000)


# PORT LINK EVENTS
def body_flit(value):
    return is_valid(value) and not bit(value, FLIT_HEAD) and not bit(value, FLIT_TAIL) and not bit(value, FLIT_VC)


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_ejection_parity_and_misroute_events(dut):
    """A parity error and a misrouted head on an ejection link set their LINK_EVENT bits at the
    receiving port only, publish no label, and the packets are delivered again."""
    tb = await fault_setup(dut, seed=710)
    tb.board.allow_error_copies = True  # the upset packet ends with tuser[0] and is resent
    faults = Faults(tb)
    await configure(tb, timeout=200)
    cases = (
        ("parity", 1 << 8, lambda dest: faults.flip_flits(0, dest, 1 << (FLIT_DATA + 5), count=1, select=body_flit)),
        ("misroute", 1 << 9, lambda dest: faults.misroute_heads(0, dest, count=1)),
    )
    for (name, expected, inject), (source, dest) in zip(cases, ((9, 44), (50, 17))):
        await tb.write("IRQ_STATUS", 0x1FF)
        tamper = inject(dest)
        tb.random_packet(source, dest, beats=5)
        await tb.drain(limit=3000)
        tamper.stop()
        assert tamper.changed == 1, f"the ejection {name} upset did not happen"
        await tb.cycles(8)
        events = {port: await tb.read(f"LINK_EVENT{port}") for port in (source, dest)}
        assert events == {source: 0, dest: expected}, f"ejection {name} on link {dest}: LINK_EVENT {events}"
        ports = (await tb.read("LINK_EVENT_PORTS_LO"), await tb.read("LINK_EVENT_PORTS_HI"))
        assert ports == ((1 << dest, 0) if dest < 32 else (0, 1 << (dest - 32))), f"LINK_EVENT_PORTS {ports}"
        assert await tb.read("IRQ_STATUS") & IRQ_LINK_EVENT, f"ejection {name}: no link event interrupt"
        await tb.write(f"LINK_EVENT{dest}", 0xF0F)
        await check_no_labels(tb, f"after an ejection {name} event")
