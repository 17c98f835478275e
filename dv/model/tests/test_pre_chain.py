# Chain of preprocessors into one instance

import numpy as np
import pytest

from model import gen_pre_chain as chain, pre_cycle, preproc as pre, system

# Instance link: (core column, owning instance, link of its preprocessor, CORE_ID, HALO_ID, HALO_ENABLE)
WORKED = {
    0: (12, -1, pre_cycle.HALO, 16, 0, 1),
    3: (15, -1, pre_cycle.HALO, 19, 3, 1),
    4: (0, 0, pre_cycle.CORE, 4, 20, 1),
    11: (7, 0, pre_cycle.CORE, 11, 0, 0),
    19: (15, 0, pre_cycle.CORE, 19, 3, 1),
    20: (0, 1, pre_cycle.HALO, 4, 20, 1),
    23: (3, 1, pre_cycle.HALO, 7, 23, 1),
}


@pytest.mark.parametrize("link", sorted(WORKED))
def test_link_sources(link):
    column, owner, which, core_id, halo_id, halo_enable = WORKED[link]
    assert chain.link_source(link) == (column, owner, which)
    assert chain.link_ids(column) == (core_id, halo_id, halo_enable)


def test_feeding_link_carries_the_instance_link_id():
    for link in range(24):
        column, _, which = chain.link_source(link)
        core_id, halo_id, halo_enable = chain.link_ids(column)
        assert (core_id if which == pre_cycle.CORE else halo_id) == link
        assert which == pre_cycle.CORE or halo_enable


def small_case(**fields):
    case = {"kind": "pre_chain", "seed": 3, "crossings": 40, "orbit_length": 16, "adc_delay": 0,
            "instance_bc0_delay": 0, "align_delay": 60, "lag": 4, "phase": 9,
            "jets": {"from": 10, "to": 30, "every": 5, "per_crossing": 1, "amplitude": [300, 600]}}
    case.update(fields)
    return case


def play_links(case, total):
    built = chain.build_pres(case, total, np.random.default_rng(case["seed"]))
    models = []
    for link, (_, _, settings_sets, script, _, _) in enumerate(built):
        model = pre_cycle.PreCycleModel(script, settings_sets.values())
        model.run()
        models.append((model, chain.link_source(link)[2]))
    return built[0][4].start, models


@pytest.mark.parametrize("adc_delay, bc0_delay, offset", [(0, 0, 49), (3, 0, 52), (9, 1, 48)])
def test_offset_of_every_link(adc_delay, bc0_delay, offset):
    total = 44
    case = small_case(adc_delay=adc_delay, instance_bc0_delay=bc0_delay)
    first, models = play_links(case, total)
    images, faults, skews, clean = chain.read_links(models, first, -bc0_delay, 16, total)
    assert skews == [offset] * 24
    assert images.em.shape == (total, 32, 24)

    # The first six decisions are flagged, and so silent to the instance
    for link in range(24):
        assert faults[0][link] == system.FAULT_SILENT
    assert all(cycle == clean[0] for cycle in clean)


def test_towers_follow_the_decisions():
    total = 44
    first, models = play_links(small_case(), total)
    images, faults, skews, _ = chain.read_links(models, first, 0, 16, total)
    for link in (0, 9, 23):
        model, which = models[link]
        for record in model.frames_out:
            header = record["cycle"]
            index, rest = divmod(header - first - skews[link], pre.XING)
            if rest or not 0 <= index < total or faults.get(index, {}).get(link) is not None:
                continue
            et = record["decisions"].et
            assert np.array_equal(images.em[index, :, link], et[0::2])
            assert np.array_equal(images.had[index, :, link], et[1::2])


def test_broken_crc_is_refused():
    total = 44
    first, models = play_links(small_case(), total)
    model, which = models[5]
    cycle = max(at for at, (start, _, record) in model.links[which].items() if start and not record["error"])
    start, word, record = model.links[which][cycle + 9]
    model.links[which][cycle + 9] = (start, word ^ 1, record)
    with pytest.raises(pre_cycle.PreCaseError, match="CRC"):
        chain.read_links(models, first, 0, 16, total)


def test_wrong_lag_is_refused(tmp_path):
    with pytest.raises(pre_cycle.PreCaseError, match="lag"):
        chain.generate(small_case(lag=5), str(tmp_path / "case"), "probe")
