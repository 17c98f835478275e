# Prescales against a direct count

import random

from model import global_stage as gs

THRESHOLD = 1000


def sums_frames(et, bcid=0, inst_menu_id=0):
    # Input 0 carries the whole ring ET in beat 6
    frames = []
    for index in range(6):
        beats = [0] * 10
        beats[0] = bcid | (index << 12) | (inst_menu_id << 16) | (1 << 56)
        if index == 0:
            beats[6] = et
        frames.append(beats)
    return frames


def et_menu(prescales, menu_id=0):
    """Condition k passes when the ring ET reaches THRESHOLD + k, with prescale prescales[k]."""
    menu = gs.GlobalMenu(menu_id=menu_id)
    for index, prescale in enumerate(prescales):
        menu.conds[index] = gs.Condition(enable=True, kind=4, thr=THRESHOLD + index, prescale=prescale)
    return menu


def frame_words(beats):
    frame = sum(beat << (128 * number) for number, beat in enumerate(beats))
    return (frame >> 64) & 0xFFFFFFFF, (frame >> 96) & 0xFFFFFFFF, (frame >> 14) & 1, (frame >> 13) & 1


def direct_count(passing, prescale, since_switch):
    """Bits after prescale: the P-th, 2P-th and so on of the passing crossings since the switch."""
    bits = []
    seen = 0
    for crossing, passes in enumerate(passing):
        if crossing in since_switch:
            seen = 0
        if passes:
            seen += 1
        bits.append(bool(passes and prescale > 0 and seen % prescale == 0))
    return bits


def run_sequence(prescales, ets, switches=()):
    stage = gs.GlobalStage(et_menu(prescales))
    observed = []
    for crossing, et in enumerate(ets):
        if crossing in switches:
            stage.switch(et_menu(prescales, menu_id=crossing))
        result = stage.crossing(sums_frames(et), 0, True)
        passed, accepted, request, first = frame_words(result.beats)
        assert first == (crossing in switches)
        assert request == (accepted != 0) == result.request
        assert passed == result.passed and accepted == result.accepted
        observed.append((passed, accepted))
    return stage, observed


def check_against_count(prescales, ets, switches=()):
    stage, observed = run_sequence(prescales, ets, switches)
    for index, prescale in enumerate(prescales):
        passing = [et >= THRESHOLD + index for et in ets]
        expected = direct_count(passing, prescale, set(switches))
        for crossing, (passed, accepted) in enumerate(observed):
            assert bool(passed >> index & 1) == passing[crossing]
            assert bool(accepted >> index & 1) == expected[crossing], (
                f"condition {index} P={prescale} crossing {crossing}: accepted {accepted >> index & 1}")
        assert stage.cond_passed[index] == sum(passing)
        assert stage.cond_accepted[index] == sum(expected)
    assert stage.request_count == sum(1 for _, accepted in observed if accepted)


def test_zero_one_three():
    # Conditions 0, 1 and 2 with P = 0, 1, 3, passing in every crossing
    ets = [THRESHOLD + 40] * 12
    stage, observed = run_sequence([0, 1, 3], ets)
    assert [accepted & 1 for _, accepted in observed] == [0] * 12
    assert [accepted >> 1 & 1 for _, accepted in observed] == [1] * 12
    assert [accepted >> 2 & 1 for _, accepted in observed] == [0, 0, 1] * 4
    assert stage.prescale_counters[0] == 0
    print("prescale: P = 0 never fires, P = 1 always, P = 3 on every third passing crossing")


def test_failing_crossings_leave_the_counter():
    # P = 3 with passing crossings spread among failing ones
    ets = [THRESHOLD, 0, 0, THRESHOLD, 0, THRESHOLD, THRESHOLD, 0, THRESHOLD, THRESHOLD]
    _, observed = run_sequence([3], ets)
    assert [accepted & 1 for _, accepted in observed] == [0, 0, 0, 0, 0, 1, 0, 0, 0, 1]
    print("prescale: crossings that do not pass leave the P = 3 count alone")


def test_restart_at_switch():
    # Two passing crossings of P = 3 before the switch are lost, the switch crossing counts first
    ets = [THRESHOLD] * 8
    _, observed = run_sequence([3], ets, switches=(2,))
    assert [accepted & 1 for _, accepted in observed] == [0, 0, 0, 0, 1, 0, 0, 1]
    print("prescale: a switch restarts the count at its first crossing")


def test_random_sequences():
    rng = random.Random(41)
    for case in range(40):
        prescales = [rng.choice((0, 1, 2, 3, 5, 7, (1 << 24) - 1)) for _ in range(32)]
        ets = [rng.choice((0, THRESHOLD + rng.randrange(32), THRESHOLD + 31)) for _ in range(60)]
        switches = tuple(sorted(rng.sample(range(60), rng.randrange(0, 4))))
        check_against_count(prescales, ets, switches)
    print("prescale: 40 random sequences of 60 crossings over 32 conditions match the direct count")


def test_disabled_condition():
    menu = et_menu([1])
    menu.conds[0].enable = False
    stage = gs.GlobalStage(menu)
    result = stage.crossing(sums_frames(THRESHOLD * 5), 0, True)
    assert result.passed == 0 and result.accepted == 0 and not result.request
    print("prescale: a condition without ENABLE never passes")
