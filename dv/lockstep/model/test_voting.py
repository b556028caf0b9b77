import pytest

from uk_ls_model import AGREED, LONE, SPLIT, Beat, classify

A, B, C = 0, 1, 2
GOOD = Beat(0x1234, 1, 5, 3)
BAD = Beat(0x1235, 1, 5, 3)
WORSE = Beat(0x1236, 1, 5, 3)


def test_three_equal_forward():
    outcome, beat, agreeing, leaving = classify({A: GOOD, B: GOOD, C: GOOD}, [A, B, C], [])
    assert (outcome, beat, agreeing, leaving) == (AGREED, GOOD, {A, B, C}, set())


@pytest.mark.parametrize("odd", [A, B, C])
def test_three_two_equal_odd_leaves(odd):
    heads = {replica: (BAD if replica == odd else GOOD) for replica in (A, B, C)}
    outcome, beat, agreeing, leaving = classify(heads, [A, B, C], [])
    assert (outcome, beat, leaving) == (AGREED, GOOD, {odd})
    assert agreeing == {A, B, C} - {odd}


def test_three_all_different_split():
    assert classify({A: GOOD, B: BAD, C: WORSE}, [A, B, C], [])[0] == SPLIT


@pytest.mark.parametrize("field", ["data", "last", "dest", "user", "marker"])
def test_every_field_is_compared(field):
    changed = {"data": Beat(0x1234 ^ 1 << 31, 1, 5, 3), "last": Beat(0x1234, 0, 5, 3),
               "dest": Beat(0x1234, 1, 5 ^ 32, 3), "user": Beat(0x1234, 1, 5, 3 ^ 32),
               "marker": Beat(0x1234, 1, 5, 3, 1)}[field]
    outcome, _, _, leaving = classify({A: GOOD, B: GOOD, C: changed}, [A, B, C], [])
    assert (outcome, leaving) == (AGREED, {C})


def test_three_in_sync_one_timed_out_pair_agrees():
    outcome, beat, agreeing, leaving = classify({A: GOOD, C: GOOD}, [A, B, C], [B])
    assert (outcome, beat, agreeing, leaving) == (AGREED, GOOD, {A, C}, {B})


def test_three_in_sync_one_timed_out_pair_differs():
    assert classify({A: GOOD, C: BAD}, [A, B, C], [B])[0] == SPLIT


def test_two_in_sync_equal_forward():
    outcome, beat, agreeing, leaving = classify({B: GOOD, C: GOOD}, [B, C], [])
    assert (outcome, beat, agreeing, leaving) == (AGREED, GOOD, {B, C}, set())


def test_two_in_sync_different_split():
    assert classify({B: GOOD, C: BAD}, [B, C], [])[0] == SPLIT


def test_lone_head_of_three_is_discarded():
    outcome, beat, agreeing, leaving = classify({A: GOOD}, [A, B, C], [B, C])
    assert (outcome, beat, leaving) == (LONE, None, {A})


def test_lone_head_of_two_splits():
    assert classify({B: GOOD}, [B, C], [C])[0] == SPLIT


def test_only_one_in_sync_splits():
    assert classify({C: GOOD}, [C], [])[0] == SPLIT


def test_framing_error_never_agrees():
    framed = Beat(0x1234, 0, 5, 3, 1)
    outcome, _, _, leaving = classify({A: framed, B: GOOD, C: GOOD}, [A, B, C], [])
    assert (outcome, leaving) == (AGREED, {A})
    assert classify({A: framed, B: framed, C: framed}, [A, B, C], [])[0] == SPLIT
