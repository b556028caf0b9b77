import pytest

from uk_model import (
    PRIMARY,
    SECONDARY,
    Config,
    Label,
    ModelUndefined,
    Packet,
    criterion_fails,
    expected_outcome,
    pair_reachable,
    partition_command_outcome,
    path_links,
    purged_links,
    select_path,
    unreachable_pairs,
)
from uk_model.config import PART_ERROR_ABORTED, PART_ERROR_NONE, PART_ERROR_REGION
from uk_model.registers import (
    PART_CMD_ABORT,
    access_refused,
    part_abort,
    part_command,
    register_by_name,
)

# PURGED LINKS


def test_purged_link_moves_pair_to_secondary():
    # Stage-1 link 2 at N = 8, the reference case, purged instead of labelled. A label
    # elsewhere keeps the stage-m boxes enabled.
    config = Config(num_ports=8, labels=[Label(stage=3, link=0)], purged=frozenset({(1, 2)}))
    assert select_path(config, 6, 3) == SECONDARY
    assert select_path(config, 7, 3) == PRIMARY


def test_purged_link_routes_like_a_label():
    stage, link = 3, 0b101101
    other = Label(stage=5, link=0b010010)
    labelled = Config(labels=[other, Label(stage=stage, link=link)])
    purged = Config(labels=[other], purged=frozenset({(stage, link)}))
    for source in range(64):
        for dest in range(64):
            assert select_path(labelled, source, dest) == select_path(purged, source, dest)
    assert unreachable_pairs(labelled) == unreachable_pairs(purged)


def test_purged_link_and_label_fail_the_criterion():
    # The pair fails the criterion as two labels, so with one of them purged the same pairs
    # are cut and refused with code 2.
    first, second = Label(stage=4, link=0b010100), Label(stage=2, link=0b010101)
    assert criterion_fails(first, second, 6)
    both = Config(labels=[first, second])
    purged = Config(labels=[first], purged=frozenset({(second.stage, second.link)}))
    cut = unreachable_pairs(both)
    assert cut and unreachable_pairs(purged) == cut
    source, dest = sorted(cut)[0]
    assert expected_outcome(purged, Packet(source, dest, [1])).status == 2
    # Without the purge the model would route across the dead link.
    assert pair_reachable(Config(labels=[first]), source, dest)


def test_purged_links_from_published_labels():
    faulted = {(1, 5), (2, 40), (3, 3), (4, 17), (5, 60), (2, 9), (3, 50), (4, 33), (5, 6)}
    labels = [Label(stage=stage, link=link) for stage, link in sorted(faulted)[:8]]
    assert purged_links(faulted, labels, 6) == {sorted(faulted)[8]}
    # A box label covers both outputs of its box, so neither is purged.
    box = Label(stage=3, link=0b000011, box=True)
    assert purged_links({(3, 3), (3, 11)}, [box], 6) == frozenset()
    # Level 0 is never labelled or purged: it is a stage-0 box fault.
    assert purged_links({(0, 4)}, [], 6) == frozenset()


def test_purge_is_copied_with_the_configuration():
    config = Config(purged=frozenset({(2, 7)}))
    assert config.copy().purged == {(2, 7)}
    assert config.link_purged(2, 7) and not config.link_purged(2, 6)


def test_purged_link_enables_no_stage_m_box():
    # Stage-m enables follow labels and bypassed stage-0 boxes only (register map), so a purge
    # alone leaves the secondary path missing and the pairs across it unreachable.
    config = Config(purged=frozenset({(3, 0)}))
    assert config.stagem_enable_mask() == 0
    across = [(s, d) for s in range(64) for d in range(64) if path_links(s, d, 6)[3] == 0]
    assert across and all(not pair_reachable(config, s, d) for s, d in across)


# RETRY LIMIT AND PARTITION ABORT


def test_retry_limit_resets_to_four():
    assert register_by_name("RETRY_LIMIT").reset == 4
    assert register_by_name("RETRY_LIMIT_ACTIVE").reset == 4
    # Four expiries at the reset timeout outlast the recovery bound of 1,500 cycles.
    assert 4 * register_by_name("RETRANS_TIMEOUT").reset > 1500 + 100


def test_abort_bit_never_refused():
    address = register_by_name("PART_CMD").address
    assert part_abort() == PART_CMD_ABORT == 1 << 30
    assert register_by_name("PART_CMD").mask >> 30 & 1
    assert access_refused(address, True, busy=True, data=part_command(0, 0x1F))
    assert not access_refused(address, True, busy=True, data=part_abort())
    assert not access_refused(address, True, busy=False, data=part_abort())
    assert access_refused(address, True, privileged=False, busy=True, data=part_abort())


def test_abort_keeps_old_masks():
    config = Config(free_mask=[0x1F] * 64)
    halves = [0x1F] * 32 + [0x0F] * 32
    code, after = partition_command_outcome(config, 32, 0x1F, halves, aborted=True)
    assert code == PART_ERROR_ABORTED and after.free_mask == config.free_mask
    code, after = partition_command_outcome(config, 32, 0x1F, halves)
    assert code == PART_ERROR_NONE and after.partition(40) == set(range(32, 48))
    # A rejected region reports code 1 whatever comes later.
    code, after = partition_command_outcome(config, 32, 0x0F, [0x0F] * 64, aborted=True)
    assert code == PART_ERROR_REGION and after.free_mask == config.free_mask
    with pytest.raises(ModelUndefined):
        partition_command_outcome(config, 32, 0x1F, halves, abort_meets_switch=True)
