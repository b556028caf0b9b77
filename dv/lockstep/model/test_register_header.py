import pathlib
import re

from uk_ls_model.registers import REGISTERS, register_by_name

HEADER = pathlib.Path(__file__).resolve().parents[3] / "sw" / "uk_lockstep_regs.h"

NAMES = {register.name: f"UK_LS_{register.name}" for register in REGISTERS}
NAMES.update({f"DISSENT_COUNT{replica}": None for replica in range(3)})
RESET_MACROS = ["SKEW_LIMIT", "RESTART_TIMEOUT", "ACK_TIMEOUT", "RETIRE_THRESHOLD", "ROLLBACK_LIMIT", "EPOCH_LIMIT"]
IRQ_BITS = ["STOP", "DISSENT", "ROLLBACK", "RESYNC", "RETIRE", "MISMATCH", "CORRECTED", "UNCORRECTED", "COMMIT"]


def macros():
    text = HEADER.read_text()
    values = {}
    for name, value in re.findall(r"^#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", text, re.MULTILINE):
        values[name] = int(value, 0)
    return text, values


def test_addresses():
    _, values = macros()
    for register in REGISTERS:
        macro = NAMES[register.name]
        if macro is None:
            continue
        assert values.get(macro) == register.address, f"{macro} in the header, {register.address:#x} in the note"


def test_dissent_counter_macro():
    text, _ = macros()
    match = re.search(r"#define\s+UK_LS_DISSENT_COUNT\(r\)\s+\((0x[0-9A-Fa-f]+)u \+ 4u \* \(unsigned\)\(r\)\)", text)
    assert match and int(match.group(1), 16) == register_by_name("DISSENT_COUNT0").address


def test_reset_values_and_masks():
    _, values = macros()
    for name in RESET_MACROS:
        register = register_by_name(name)
        assert values[f"UK_LS_{name}_RESET"] == register.reset
        assert values[f"UK_LS_{name}_MASK"] == register.mask
    assert values["UK_LS_ID_VALUE"] == register_by_name("ID").reset
    assert values["UK_LS_PARAM_VALUE"] == register_by_name("PARAM").reset
    assert values["UK_LS_VERSION_VALUE"] == register_by_name("VERSION").reset
    assert values["UK_LS_STATUS_RESET"] == register_by_name("STATUS").reset


def test_status_and_record_fields():
    _, values = macros()
    assert values["UK_LS_STATUS_LIVE_MASK"] == 0x7 and values["UK_LS_STATUS_SYNC_MASK"] == 0x70
    assert values["UK_LS_STATUS_PENDING_MASK"] == 0x700 and values["UK_LS_STATUS_STATE_MASK"] == 0x7000
    assert values["UK_LS_STATUS_STOP_MASK"] == 0x30000
    assert values["UK_LS_STATUS_COMMITTED"] == 1 << 20
    assert values["UK_LS_STATUS_REPLAYING"] == 1 << 21
    assert values["UK_LS_STATUS_HALTED"] == 1 << 22
    assert values["UK_LS_RECORD_VALID"] == 1 << 31 and values["UK_LS_RECORD_CODE_MASK"] == 0x7 << 28
    assert values["UK_LS_RECORD_REPLICA_MASK"] == 0x3 << 26 and values["UK_LS_RECORD_OFFSET_MASK"] == 0x3FF << 16
    assert values["UK_LS_EPOCH_RELEASED_MASK"] == 0x3FF << 16
    assert values["UK_LS_COMMAND_RESTART"] == 1 << 8


def test_interrupt_bits():
    _, values = macros()
    for bit, name in enumerate(IRQ_BITS):
        assert values[f"UK_LS_IRQ_{name}"] == 1 << bit
    assert values["UK_LS_IRQ_ALL"] == register_by_name("IRQ_ENABLE").mask
