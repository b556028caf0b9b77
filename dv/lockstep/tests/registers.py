from dataclasses import dataclass

from cocotb.triggers import RisingEdge


class RegisterMapError(AssertionError):
    pass


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    reset: int
    access: str  # RW, RO, W1C, WO
    mask: int = 0xFFFF_FFFF


REGISTERS = []
FIRST_READ = "ID"


def register(name):
    for entry in REGISTERS:
        if entry.name == name:
            return entry
    raise RegisterMapError(f"register {name} is not in the testbench's map")


def address(name_or_address):
    if isinstance(name_or_address, str):
        return register(name_or_address).address
    return name_or_address


def reset_value(name):
    return register(name).reset


async def configure(tb, settings, skew_limit, ack_timeout):
    raise RegisterMapError("configuration registers not mapped yet")


async def readmit(tb, replica):
    raise RegisterMapError("readmit register not mapped yet")


async def restart(tb):
    raise RegisterMapError("restart register not mapped yet")


async def wait_stopped(tb, limit=2000):
    for _ in range(limit):
        if tb.dut.irq_o.value:
            return
        await RisingEdge(tb.dut.clk_i)
    raise RegisterMapError(f"irq_o not raised within {limit} cycles of the stop")


async def check_reset_values(tb):
    if not REGISTERS:
        raise RegisterMapError("register map empty")
    for entry in REGISTERS:
        value = await tb.read(entry.name)
        assert value == entry.reset, f"{entry.name} reads {value:#x} after reset, reset value {entry.reset:#x}"


async def check_status(tb):
    raise RegisterMapError("status registers not mapped yet")
