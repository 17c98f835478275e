# Accepts whose latency-buffer slot is written soon after them

import os

from model import cases, fixed, spec

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
CASE = os.path.join(ROOT, "dv", "tests", "cases", "readout_resync_write.json")
NEW_FRAME_LEAD = 4


def test_each_accept_takes_the_held_or_the_new_frame_by_its_lead():
    case = cases.load(CASE)
    _, prediction, _ = cases.generate(case)
    frames = [c for c in prediction.crossings if not c.lost and c.frame_time is not None]
    leads = {}
    for event, words in zip(prediction.events, prediction.outputs.events):
        # Find the slot's first frame after the accept and the one before it
        slot = [c for c in frames if c.seq % spec.LATBUF_XINGS == event.slot]
        later = min((c for c in slot if c.frame_time > event.accept_time), key=lambda c: c.frame_time)
        held = max((c for c in slot if c.frame_time < later.frame_time), key=lambda c: c.frame_time)
        lead = later.frame_time - event.accept_time
        expected = later if lead <= NEW_FRAME_LEAD else held
        print(f"event {event.number}: slot {event.slot}, frame begins {lead} cycles after the accept, "
              f"carries crossing {expected.seq} of ID {expected.bcid}")
        assert words == fixed.event_words(event.number, expected.bcid, case["instance"], False, expected.beats)
        leads[lead] = leads.get(lead, 0) + 1

    # Every lead from 1 to 12 cycles is placed once
    assert sorted(leads) == list(range(1, 13)) and set(leads.values()) == {1}
