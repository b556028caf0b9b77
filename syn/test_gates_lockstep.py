import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from tb import CLOCK_PERIOD_PS, NUM_REPLICAS, TEST_TIMEOUT_US, assert_fault_free, commands_seen, setup

RESET_CYCLES = 5
CHECK_CYCLES = 64  # cycles checked after reset release
PORTS_OPEN_CYCLE = 3  # first cycle after the 3rd edge from the release

# Valid, ready and last of every stream, the egress error flag, the replica requests, the
# APB response and the interrupt, as (port, bit)
CONTROL_OUTPUTS = [
    *[("ls_replica_tready_o", replica) for replica in range(NUM_REPLICAS)],
    *[("ls_replica_request_o", replica) for replica in range(NUM_REPLICAS)],
    ("ls_sink_tvalid_o", 0),
    ("ls_sink_tlast_o", 0),
    ("ls_sink_tuser_o", 6),
    ("apb_pready_o", 0),
    ("apb_pslverr_o", 0),
    ("irq_o", 0),
]

# Outputs that the interface note leaves undefined while their valid or request is low, as
# (port, low bits)
QUALIFIED_OUTPUTS = [
    ("ls_replica_command_o", 3), ("ls_replica_epoch_o", 48), ("ls_replica_source_o", 6),
    ("ls_sink_tdata_o", 32), ("ls_sink_tdest_o", 6), ("ls_sink_tuser_o", 6), ("apb_prdata_o", 32),
]

IDLE_INPUTS = [
    "replica_ls_tvalid_i", "replica_ls_tdata_i", "replica_ls_tlast_i", "replica_ls_tdest_i",
    "replica_ls_tuser_i", "replica_ls_acknowledge_i", "sink_ls_tready_i", "apb_psel_i",
    "apb_penable_i", "apb_pwrite_i", "apb_paddr_i", "apb_pwdata_i", "apb_pstrb_i", "apb_pprot_i",
]


def sample(dut):
    """Each control output bit as '0', '1', 'x' or 'z'."""
    levels = {}
    for port, bit in CONTROL_OUTPUTS:
        text = str(getattr(dut, port).value).lower()
        levels[f"{port}[{bit}]"] = text[len(text) - 1 - bit]
    return levels


def spec_violations(levels, since_release):
    """Levels that the interface note gives in reset (since_release None) and after release."""
    readies = [f"ls_replica_tready_o[{replica}]" for replica in range(NUM_REPLICAS)]
    requests = [f"ls_replica_request_o[{replica}]" for replica in range(NUM_REPLICAS)]
    wanted = {}
    if since_release is None or since_release < PORTS_OPEN_CYCLE:
        wanted.update(dict.fromkeys(readies + requests + ["ls_sink_tvalid_o[0]", "apb_pready_o[0]", "irq_o[0]"], "0"))
    else:
        # Every ingress is aligning and drops beats with tready high.
        wanted.update(dict.fromkeys(readies, "1"))
    if levels["ls_sink_tvalid_o[0]"] == "0":
        wanted.update(dict.fromkeys(["ls_sink_tlast_o[0]", "ls_sink_tuser_o[6]"], "0"))
    return [f"{name} = {levels[name]}, the interface note gives {level}"
            for name, level in wanted.items() if levels[name] != level]


# The first test, so that the simulation starts from X.
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_gates_lockstep_reset_from_x(dut):
    # Idle inputs, reset not yet asserted and no clock edge: every flop holds X.
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.rst_ni.value = 1
    dut.clk_i.value = 0
    await Timer(2, unit="ns")
    before = [name for name, level in sample(dut).items() if level not in "01"]
    dut._log.info(f"{len(before)} of {len(CONTROL_OUTPUTS)} control outputs unknown before reset: {before}")
    assert before, "no control output is unknown before reset, so the netlist did not start from X"

    # Reset, checked from the first falling edge
    failures = []
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        levels = sample(dut)
        failures += [f"reset cycle {cycle + 1}: {name} = {level}" for name, level in levels.items()
                     if level not in "01"]
        failures += [f"reset cycle {cycle + 1}: {text}" for text in spec_violations(levels, None)]
    dut.rst_ni.value = 1

    # Release
    for cycle in range(1, CHECK_CYCLES + 1):
        await FallingEdge(dut.clk_i)
        levels = sample(dut)
        failures += [f"cycle {cycle} after release: {name} = {level}" for name, level in levels.items()
                     if level not in "01"]
        failures += [f"cycle {cycle} after release: {text}" for text in spec_violations(levels, cycle)]
    for line in failures[:20]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} unknown or wrong control levels in and after reset"
    dut._log.info(f"{len(CONTROL_OUTPUTS)} control outputs known for {RESET_CYCLES} cycles in reset "
                  f"and {CHECK_CYCLES} cycles after release")
    unknown = [f"{port}[{width - 1}:0]" for port, width in QUALIFIED_OUTPUTS
               if set(str(getattr(dut, port).value).lower()[-width:]) - set("01")]
    dut._log.info(f"qualified outputs with unknown bits, not checked: {unknown or 'none'}")


# The stimulus and checks of test_ls_vote_three_equal. The egress is compared beat by beat
# with the reference model, and the registers with its counters.
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_gates_lockstep_three_equal(dut):
    tb = await setup(dut, seed=101)
    await tb.finish()
    assert_fault_free(tb)
    assert commands_seen(tb) == []
    await tb.check_registers()
    dut._log.info(f"{len(tb.egress)} egress beats in {tb.cycle} cycles")
