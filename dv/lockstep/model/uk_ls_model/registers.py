from dataclasses import dataclass

RW, RO, WO, RW1C, RC = "RW", "RO", "WO", "RW1C", "RC"

ID_VALUE = 0x554B_4C31
PARAM_VALUE = 10 << 20 | 3 << 16 | 4 << 8 | 32
VERSION_VALUE = 0x0000_0100
EPOCH_LIMIT_MAX = 1020
COMMAND_RESTART = 1 << 8
NUM_IRQS = 9


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    access: str
    reset: int = 0
    mask: int = 0xFFFF_FFFF  # bits that hold a value
    shadow: bool = False


REGISTERS = [
    Register("ID", 0x000, RO, ID_VALUE),
    Register("PARAM", 0x004, RO, PARAM_VALUE),
    Register("VERSION", 0x008, RO, VERSION_VALUE, 0xFFFF),
    Register("SKEW_LIMIT", 0x010, RW, 1024, 0xFFFF, True),
    Register("RESTART_TIMEOUT", 0x014, RW, 65536, 0xF_FFFF, True),
    Register("ACK_TIMEOUT", 0x018, RW, 65536, 0xF_FFFF, True),
    Register("RETIRE_THRESHOLD", 0x01C, RW, 4, 0xFF, True),
    Register("ROLLBACK_LIMIT", 0x020, RW, 4, 0xFF, True),
    Register("EPOCH_LIMIT", 0x024, RW, EPOCH_LIMIT_MAX, 0x3FF, True),
    Register("SINGLE_ENABLE", 0x028, RW, 0, 0x1, True),
    Register("CFG_COMMIT", 0x02C, WO, 0, 0x1),
    Register("SKEW_LIMIT_ACTIVE", 0x030, RO, 1024, 0xFFFF),
    Register("RESTART_TIMEOUT_ACTIVE", 0x034, RO, 65536, 0xF_FFFF),
    Register("ACK_TIMEOUT_ACTIVE", 0x038, RO, 65536, 0xF_FFFF),
    Register("RETIRE_THRESHOLD_ACTIVE", 0x03C, RO, 4, 0xFF),
    Register("ROLLBACK_LIMIT_ACTIVE", 0x040, RO, 4, 0xFF),
    Register("EPOCH_LIMIT_ACTIVE", 0x044, RO, EPOCH_LIMIT_MAX, 0x3FF),
    Register("SINGLE_ENABLE_ACTIVE", 0x048, RO, 0, 0x1),
    Register("COMMAND", 0x050, WO, 0, 0x107),
    Register("STATUS", 0x054, RO, 0x0000_0077, 0x0073_7777),
    Register("EPOCH", 0x058, RO, 0, 0x03FF_FFFF),
    Register("SCORE", 0x05C, RO, 0, 0x00FF_FFFF),
    Register("DISSENT_RECORD", 0x060, RO),
    Register("SPLIT_RECORD", 0x064, RO),
    Register("MISMATCH_RECORD", 0x068, RO),
    Register("CORRECTED_RECORD", 0x06C, RO),
    Register("UNCORRECTED_RECORD", 0x070, RO),
    Register("DISSENT_COUNT0", 0x080, RC, 0, 0xFFFF),
    Register("DISSENT_COUNT1", 0x084, RC, 0, 0xFFFF),
    Register("DISSENT_COUNT2", 0x088, RC, 0, 0xFFFF),
    Register("ROLLBACK_COUNT", 0x08C, RC, 0, 0xFFFF),
    Register("RESYNC_COUNT", 0x090, RC, 0, 0xFFFF),
    Register("RETIRE_COUNT", 0x094, RC, 0, 0xFFFF),
    Register("CORRECTED_COUNT", 0x098, RC, 0, 0xFFFF),
    Register("UNCORRECTED_COUNT", 0x09C, RC, 0, 0xFFFF),
    Register("IRQ_STATUS", 0x0A0, RW1C, 0, (1 << NUM_IRQS) - 1),
    Register("IRQ_ENABLE", 0x0A4, RW, 0x001, (1 << NUM_IRQS) - 1),
]

SHADOWS = [register.name for register in REGISTERS if register.shadow]
SETTING_OF_SHADOW = {
    "SKEW_LIMIT": "skew_limit",
    "RESTART_TIMEOUT": "restart_timeout",
    "ACK_TIMEOUT": "ack_timeout",
    "RETIRE_THRESHOLD": "retire_threshold",
    "ROLLBACK_LIMIT": "rollback_limit",
    "EPOCH_LIMIT": "epoch_limit",
    "SINGLE_ENABLE": "single_allowed",
}


def register_by_name(name):
    for register in REGISTERS:
        if register.name == name:
            return register
    raise KeyError(name)


def register_at(address):
    for register in REGISTERS:
        if register.address == address:
            return register
    return None


def reads_as(register, value):
    """What a read returns after value was the register's content."""
    return 0 if register.access == WO else value & register.mask


def status_value(result):
    """STATUS from the model's state; bit 21 (replaying) is left to the caller."""
    value = 0
    for replica in range(3):
        value |= int(result.live[replica]) << replica
        value |= int(replica in result.insync) << (4 + replica)
        value |= int(result.pending[replica]) << (8 + replica)
    from .controller import STOP_CODES
    value |= result.state << 12
    value |= STOP_CODES[result.stop_reason] << 16
    value |= int(result.synchronized) << 20
    value |= int(result.halted) << 22
    return value


def epoch_value(result):
    committed = result.committed_epoch if result.committed_epoch is not None else 0
    return (result.release_count & 0x3FF) << 16 | committed


def score_value(result):
    return sum(min(score, 0xFF) << (8 * replica) for replica, score in enumerate(result.score))


def counter_values(result):
    counters = result.counters
    values = {f"DISSENT_COUNT{replica}": counters[("leave", replica)] for replica in range(3)}
    values["ROLLBACK_COUNT"] = counters["rollback"]
    values["RESYNC_COUNT"] = counters["resync"]
    values["RETIRE_COUNT"] = counters["retire"]
    values["CORRECTED_COUNT"] = 0
    values["UNCORRECTED_COUNT"] = 0
    return {name: min(value, 0xFFFF) for name, value in values.items()}


def record_values(result):
    names = {"DISSENT": "DISSENT_RECORD", "SPLIT": "SPLIT_RECORD", "MISMATCH": "MISMATCH_RECORD"}
    values = {name: 0 for name in names.values()}
    for kind, record in result.records.items():
        values[names[kind]] = record.value()
    return values
