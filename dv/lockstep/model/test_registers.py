from uk_ls_model import Fault, Program, run
from uk_ls_model import faults as kinds
from uk_ls_model.registers import (
    REGISTERS,
    counter_values,
    epoch_value,
    record_values,
    register_by_name,
    status_value,
)


def test_map_is_word_aligned_and_unique():
    addresses = [register.address for register in REGISTERS]
    assert len(set(addresses)) == len(addresses)
    assert all(address % 4 == 0 and address < 1 << 12 for address in addresses)


def test_reset_values_fit_their_fields():
    for register in REGISTERS:
        assert register.reset & ~register.mask == 0, register.name


def test_status_after_reset():
    assert register_by_name("STATUS").reset == 0x77
    assert register_by_name("PARAM").reset == 0x00A3_0420


def test_status_of_a_run():
    program = Program(seed=51, epochs=6)
    result = run(program, [Fault(1, kinds.CORRUPT_BEAT, epoch=2, offset=0)])
    assert status_value(result) == 0x7 | 0x70 | 1 << 12 | 1 << 20
    assert epoch_value(result) == program.checkpoint(5)
    counters = counter_values(result)
    assert counters["DISSENT_COUNT1"] == 1 and counters["RESYNC_COUNT"] == 1 and counters["ROLLBACK_COUNT"] == 0
    record = record_values(result)["DISSENT_RECORD"]
    assert record == 1 << 31 | 0 << 28 | 1 << 26 | 0 << 16 | program.checkpoint(1)
