import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from partitions import ApbPort, commit_labels, issue_command
from tb import TEST_TIMEOUT_US, setup, unsigned
from uk_model import Label


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    tb = await setup(dut, seed=501)
    tb.tready_probability = 0.7
    await tb.set_partitions([0x1F] * 64)
    for source in range(tb.num_ports):
        for _ in range(4):
            tb.random_packet(source, tb.random.randrange(tb.num_ports), beats=16)
    await tb.cycles(150)
    assert tb.board.good_copies < tb.board.expected_copies(), "traffic ended before the reset"

    # Reset with worms in flight, then offer new packets and an APB read from the first cycle.
    before = tb.board.good_copies
    await tb.reset(cycles=4, abandon=True)
    tb.config.free_mask = [0x3F] * 64
    for source in range(tb.num_ports):
        tb.random_packet(source, (source * 7 + 3) % 64)
    identity = await tb.read("ID")
    assert identity == tb.registers["ID"].reset
    assert await tb.read("PART_MASK_ACTIVE40") == 0x3F
    await tb.drain(limit=10000)
    assert tb.board.good_copies - before == tb.num_ports


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_access_first_cycle_after_reset(dut):
    tb = await setup(dut, seed=502)
    # Start the APB setup phase at the release edge itself.
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    tb.in_reset = True
    await tb.cycles(3)
    await FallingEdge(dut.clk_i)
    read = cocotb.start_soon(tb.read("PARAM"))
    dut.rst_ni.value = 1
    tb.in_reset = False
    tb.reset_release_cycle = tb.cycle + 1
    tb.random_packet(12, 34, beats=3)
    value = await read
    assert value == tb.registers["PARAM"].reset
    waited = tb.cycle - tb.reset_release_cycle
    tb.log.info(f"first APB read done {waited} cycles after reset release")
    await tb.drain(limit=2000)
    await RisingEdge(dut.clk_i)
    tb.check()


async def check_reset_state(tb, names):
    for name in names:
        register = tb.registers[name]
        value = await tb.read(name)
        assert value == register.reads_as(register.reset), f"{name} = {value:#x} after reset, reset value {register.reset:#x}"


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_reset_mid_command(dut):
    tb = await setup(dut, seed=503)
    await tb.set_partitions([0x1F] * 64)
    tb.tready_probability = 0.0
    for source in range(32, 40):
        tb.random_packet(source, source + 16, beats=8)
    await tb.cycles(60)
    await issue_command(tb, [0x0F] * 64, base=32, region=0x1F)
    assert await tb.read("PART_STATUS") & 1, "command not busy, so the reset meets no command"

    await tb.reset(cycles=3, abandon=True)
    tb.config.free_mask = [0x3F] * 64
    tb.tready_probability = 1.0
    await check_reset_state(tb, ["PART_STATUS", "PART_TIMEOUT", "IRQ_STATUS", "PART_MASK32", "PART_MASK_ACTIVE32",
                                 "PART_MASK_ACTIVE48", "STATUS_COUNT32"])
    # A new command runs from the reset state and the old map is gone.
    await tb.set_partitions([0x0F] * 64)
    for source in (32, 47, 48, 63):
        tb.random_packet(source, source ^ 0x08)
        tb.random_packet(source, source ^ 0x10)  # refused
    await tb.drain(limit=3000)
    assert sum(1 for record in tb.board.records if record.outcome.status == 1) == 4


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_reset_mid_recovery(dut):
    tb = await setup(dut, seed=504)
    tb.tready_probability = 0.8
    for source in range(tb.num_ports):
        for _ in range(3):
            tb.random_packet(source, tb.random.randrange(tb.num_ports), beats=16)
    await tb.cycles(80)
    # Labels on busy links: their pairs move to secondary paths and resend.
    labels = [Label(stage=3, link=0b010110), Label(stage=5, link=0b101001, box=True)]
    await commit_labels(tb, labels)
    await tb.cycles(6)
    assert tb.board.good_copies < tb.board.expected_copies(), "traffic ended before the reset"

    await tb.reset(cycles=4, abandon=True)
    tb.config.labels = [None] * 8
    await check_reset_state(tb, ["LABEL0", "LABEL1", "SW_LABEL0", "STAGEM_ENABLE", "STAGEM_ACTIVE", "STAGE0_ACTIVE",
                                 "CRITERION_FAIL", "FAULT_STATUS", "IRQ_STATUS", "FIREWALL_EVENT"])
    before = tb.board.good_copies
    for source in range(tb.num_ports):
        tb.random_packet(source, (source * 5 + 11) % 64)
    await tb.drain(limit=5000)
    assert tb.board.good_copies - before == tb.num_ports


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_write_and_beat_first_cycle_after_reset(dut):
    tb = await setup(dut, seed=505)
    apb = ApbPort(tb)
    accepted = []
    tb.cycle_hooks.append(lambda cycle: accepted.append(cycle) if unsigned(dut.tx_tile_tready_o) >> 9 & 1 and
                          unsigned(dut.tile_tx_tvalid_i) >> 9 & 1 else None)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    tb.in_reset = True
    await tb.cycles(3)
    # The write's setup phase and the first beat are offered at the release.
    release = tb.cycle + 1
    write = cocotb.start_soon(apb.access(tb.registers["RETRY_LIMIT"].address, write=True, data=5))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    tb.in_reset = False
    tb.reset_release_cycle = release
    tb.random_packet(9, 41, beats=4)
    _, error, edge = await write
    assert not error
    assert edge >= release + 2, f"write completed at edge {edge}, reset released before edge {release}"
    assert await tb.read("RETRY_LIMIT") == 5, "the write in the first cycle after reset was lost"
    await tb.drain(limit=2000)
    assert accepted and accepted[0] >= release + 2, f"first beat accepted at {accepted[:1]}, release {release}"
    tb.log.info(f"write completed {edge - release} and first beat taken {accepted[0] - release} edges after release")
