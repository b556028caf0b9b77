from cocotb.triggers import RisingEdge

from uk_ls_model.registers import (
    COMMAND_RESTART,
    REGISTERS,
    SETTING_OF_SHADOW,
    counter_values,
    epoch_value,
    reads_as,
    record_values,
    register_by_name,
    score_value,
    status_value,
)

FIRST_READ = "PARAM"
STATUS_REPLAYING = 1 << 21
STATE_STOPPED = 4


def address(name_or_address):
    if isinstance(name_or_address, str):
        return register_by_name(name_or_address).address
    return name_or_address


def reset_value(name):
    register = register_by_name(name)
    return reads_as(register, register.reset)


async def configure(tb, settings, skew_limit, ack_timeout):
    """Write the seven shadows, commit them and read back the active copies."""
    values = {
        "SKEW_LIMIT": skew_limit,
        "RESTART_TIMEOUT": settings.restart_timeout,
        "ACK_TIMEOUT": ack_timeout,
        "RETIRE_THRESHOLD": settings.retire_threshold,
        "ROLLBACK_LIMIT": settings.rollback_limit,
        "EPOCH_LIMIT": settings.epoch_limit,
        "SINGLE_ENABLE": int(settings.single_allowed),
    }
    assert set(values) == set(SETTING_OF_SHADOW)
    for name, value in values.items():
        await tb.write(name, value)
    await tb.write("CFG_COMMIT", 1)
    for name, value in values.items():
        active = await tb.read(f"{name}_ACTIVE")
        if active != value:
            tb.error(f"{name}_ACTIVE reads {active:#x} after the commit of {value:#x}")


async def readmit(tb, replica):
    await tb.write("COMMAND", 1 << replica)


async def restart(tb):
    await tb.write("COMMAND", COMMAND_RESTART)


async def wait_stopped(tb, limit=5000):
    for _ in range(limit):
        if int(tb.dut.irq_o.value):
            status = await tb.read("STATUS")
            if status >> 12 & 0x7 == STATE_STOPPED:
                return status
        await RisingEdge(tb.dut.clk_i)
    raise AssertionError(f"the controller did not stop within {limit} cycles")


async def check_reset_values(tb):
    for register in REGISTERS:
        value = await tb.read(register.name)
        expected = reads_as(register, register.reset)
        if value != expected:
            tb.error(f"{register.name} reads {value:#x} after reset, reset value {expected:#x}")
    tb.check()


async def check_status(tb):
    """Status, checkpoint, scores, counters, records and interrupts against the model."""
    expected = tb.expected
    status = await tb.read("STATUS")
    want = status_value(expected)
    mask = ~STATUS_REPLAYING if expected.stopped else ~0
    if expected.stopped is None and status & STATUS_REPLAYING:
        tb.error(f"STATUS {status:#x} shows a replay after the last commit")
    if status & mask != want & mask:
        tb.error(f"STATUS {status:#x}, model {want:#x}")
    epoch = await tb.read("EPOCH")
    if epoch != epoch_value(expected):
        tb.error(f"EPOCH {epoch:#x}, model {epoch_value(expected):#x}")
    score = await tb.read("SCORE")
    if score != score_value(expected):
        tb.error(f"SCORE {score:#x}, model {score_value(expected):#x}")
    for name, value in counter_values(expected).items():
        if name in tb.unchecked:
            tb.log.info(f"{name} not checked: {tb.unchecked[name]}")
            continue
        tb.counter_totals[name] = tb.counter_totals.get(name, 0) + await tb.read(name)
        if tb.counter_totals[name] != value:
            tb.error(f"{name} totals {tb.counter_totals[name]} since reset, model {value}")
    if tb.records_exact:
        for name, value in record_values(expected).items():
            if name in tb.unchecked:
                tb.log.info(f"{name} not checked: {tb.unchecked[name]}")
                continue
            seen = await tb.read(name)
            if seen != value:
                tb.error(f"{name} {seen:#010x}, model {value:#010x}")
    irq = await tb.read("IRQ_STATUS")
    if irq != expected.irq and tb.records_exact and "IRQ_STATUS" not in tb.unchecked:
        tb.error(f"IRQ_STATUS {irq:#x}, model {expected.irq:#x}")
    enable = await tb.read("IRQ_ENABLE")
    level = int(tb.dut.irq_o.value)
    if level != int(bool(irq & enable)):
        tb.error(f"irq_o {level} with IRQ_STATUS {irq:#x} and IRQ_ENABLE {enable:#x}")
    tb.check()
