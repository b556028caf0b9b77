import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import tb as top_bench
from faults import FLIT_DATA
from tb import CLOCK_PERIOD_PS, TEST_TIMEOUT_US, TestFailure
from test_recovery import recovery_run

STUCK_BIT = FLIT_DATA + 10
RESET_CYCLES = 5
CHECK_CYCLES = 64  # cycles checked after reset release

# Valid, ready and last of both streams, the APB response and the interrupt
CONTROL_OUTPUTS = [
    "tx_tile_tready_o",
    "tx_tile_status_valid_o",
    "rx_tile_tvalid_o",
    "rx_tile_tlast_o",
    "apb_pready_o",
    "apb_pslverr_o",
    "irq_o",
]


# LINK TAPS
# Synthesis splits a tap into one-bit nets that keep the name of its RTL scope. A tap is
# read and forced through all of its bits, so the testbench's fault injection runs as
# it does on the RTL.
TAP_WIDTHS = {"tap_flit": 39, "tap_rsp": 6}
listed_scopes = []


class NetBus:
    def __init__(self, bits):
        self.bits = bits  # least significant bit first

    @property
    def value(self):
        word = 0
        for index, bit in enumerate(self.bits):
            word |= int(bit.value) << index
        return word

    @value.setter
    def value(self, action):
        if isinstance(action, Release):
            for bit in self.bits:
                bit.value = Release()
        elif isinstance(action, Force):
            for index, bit in enumerate(self.bits):
                bit.value = Force(action.value >> index & 1)
        else:
            raise TestFailure(f"a tap takes Force or Release, not {action!r}")


def tap_bits(dut, level, link, name):
    # Icarus finds these names only once the module's objects have been listed.
    if not listed_scopes:
        for _ in dut.u_fabric:
            pass
        listed_scopes.append(dut.u_fabric)
    bits = []
    for index in range(TAP_WIDTHS[name]):
        full_name = f"g_tap[{level}].g_link[{link}].{name}[{index}]"
        try:
            bits.append(dut.u_fabric[full_name])
        except (AttributeError, KeyError) as missing:
            raise TestFailure(f"fabric net u_fabric.{full_name} not in the netlist: {missing}")
    return bits


def gate_link_tap(self, level, link, name):
    return NetBus(tap_bits(self.dut, level, link, name))


top_bench.Testbench._link_tap = gate_link_tap

# The bound checkers are not part of the netlist, so credit conservation is not checked.
top_bench.Testbench.checkers_in_build = False


def credit_returns(dut, num_ports):
    """Every bit of every link response in the fabric, which carry the credit returns."""
    levels = num_ports.bit_length()  # stages 0..m
    handles = {}
    for level in range(levels):
        for link in range(num_ports):
            for index, bit in enumerate(tap_bits(dut, level, link, "tap_rsp")):
                handles[f"u_fabric.g_tap[{level}].g_link[{link}].tap_rsp[{index}]"] = bit
    return handles


def unknown(handles):
    return [name for name, handle in handles.items() if set(str(handle.value)) - set("01")]


# The first test, so that the simulation starts from X.
@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_gates_reset_from_x(dut):
    num_ports = len(dut.tile_tx_tvalid_i)
    handles = {name: getattr(dut, name) for name in CONTROL_OUTPUTS}
    handles.update(credit_returns(dut, num_ports))

    # Idle inputs, reset not yet asserted and no clock edge: every flop holds X.
    for name in ("tile_tx_tvalid_i", "tile_tx_tdata_i", "tile_tx_tlast_i", "tile_tx_tdest_i",
                 "tile_tx_tuser_i", "tile_rx_tready_i", "apb_psel_i", "apb_penable_i",
                 "apb_pwrite_i", "apb_paddr_i", "apb_pwdata_i", "apb_pstrb_i", "apb_pprot_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 1
    dut.clk_i.value = 0
    await Timer(2, unit="ns")
    before = unknown(handles)
    dut._log.info(f"{len(before)} of {len(handles)} control signals unknown before reset")
    assert before, "no control signal is unknown before reset, so the netlist did not start from X"

    # Reset
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    failures = []
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk_i)
        for name in unknown(handles):
            failures.append(f"cycle {cycle + 1} after release: {name} = {handles[name].value}")
    for line in failures[:20]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} unknown control values after reset"
    dut._log.info(f"{len(handles)} control signals known for {CHECK_CYCLES} cycles after reset")


@cocotb.test(timeout_time=TEST_TIMEOUT_US, timeout_unit="us")
async def test_gates_recovery_link_fault(dut):
    stage, link = 2, 5
    await recovery_run(
        dut, 511, f"link fault on ({stage}, {link})",
        lambda faults: faults.stuck_bit(stage, link, STUCK_BIT, 1),
        {(stage, link)},
    )
