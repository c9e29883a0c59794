from bittrue.core import EVIDENCE_HOLD, HeadStep


def run(head, cycles, locked=(1, 1, 1, 1), error_high=(0, 0, 0, 0)):
    seen = []
    for _ in range(cycles):
        seen.append(head.outputs())
        head.step(list(locked), list(error_high))
    return seen


def test_two_locked_beams_open_every_locked_span():
    # error_high and phase lock are registered, then the evidence counts, then the head flag, so
    # the flag shows in the fourth cycle after the evidence and reaches only the locked beams
    head = HeadStep(4)
    run(head, 5, locked=(1, 1, 1, 0))
    seen = run(head, 1, locked=(1, 1, 1, 0), error_high=(0, 1, 1, 0))
    seen += run(head, 5, locked=(1, 1, 1, 0))
    assert seen[:3] == [[0, 0, 0, 0]] * 3
    assert seen[3] == [1, 1, 1, 0]

    # the flag lasts as long as both counts, EVIDENCE_HOLD cycles
    seen += run(head, EVIDENCE_HOLD, locked=(1, 1, 1, 0))
    assert sum(1 for value in seen if value[0]) == EVIDENCE_HOLD
    assert seen[-1] == [0, 0, 0, 0]


def test_one_beam_alone_opens_no_other_span():
    head = HeadStep(4)
    run(head, 5)
    assert all(value == [0, 0, 0, 0] for value in run(head, 300, error_high=(1, 0, 0, 0)))


def test_evidence_counts_only_in_phase_lock():
    head = HeadStep(4)
    run(head, 5, locked=(1, 0, 0, 1))
    assert all(value == [0, 0, 0, 0]
               for value in run(head, 50, locked=(1, 0, 0, 1), error_high=(0, 1, 1, 0)))


def test_evidence_further_apart_than_the_hold_is_not_common():
    for gap, opens in ((EVIDENCE_HOLD - 1, 1), (EVIDENCE_HOLD, 0)):
        head = HeadStep(4)
        seen = run(head, 1, error_high=(1, 0, 0, 0))
        seen += run(head, gap - 1)
        seen += run(head, 1, error_high=(0, 0, 1, 0))
        seen += run(head, 10)
        assert any(value[0] for value in seen) == bool(opens)
