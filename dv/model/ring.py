# Ring of six instances

import copy
import multiprocessing
from dataclasses import dataclass

import numpy as np

from . import cases, events, spec, system

RING_KEYS = ("traffic", "instances")
INSTANCE_KEYS = ("menu", "first_arm_at", "actions", "align_delay", "skew", "registers", "setup_extra",
                 "l1a_random", "ready_pct", "ready_pattern", "seed", "read_link_errors", "final_reads")
TIMING_STREAM = 2


def global_columns(instance):
    """Global phi of the 24 link columns of an instance."""
    return [events.global_phi(instance, col) for col in range(spec.NUM_COLS)]


class Images:
    """Raw towers and timing bits of the whole ring, one image per crossing."""

    def __init__(self, ring, seed):
        self.rng = np.random.default_rng([seed, 0])
        self.timing_rng = np.random.default_rng([seed, TIMING_STREAM])
        self.segments = ring.get("traffic", [{"kind": "empty"}])
        self.empty = events.Ring()
        self.saturated = events.saturated_ring()
        self.no_timing = np.zeros((spec.NUM_ROWS, spec.RING_PHI), dtype=np.int64)
        self.all_timing = np.ones((spec.NUM_ROWS, spec.RING_PHI), dtype=np.int64)
        self.images = []
        self.views = {}

    def segment(self, index):
        return next((s for s in self.segments if s.get("from", 0) <= index < s.get("to", 1 << 30)), None)

    def make(self, index):
        segment = self.segment(index)
        if segment is None:
            return self.empty, self.no_timing
        kind = segment.get("kind", "random")
        if kind == "empty":
            image = self.empty
        elif kind == "saturated":
            image = self.saturated
        elif kind == "random":
            image = events.random_ring(self.rng, segment.get("mix", {}))
        elif kind == "deposits":
            mix = segment.get("background")
            image = events.random_ring(self.rng, mix) if mix else events.Ring()
            for deposit in segment["deposits"]:
                if len(deposit) not in (4, 5):
                    raise ValueError(f"deposit {deposit} needs 4 or 5 values")
                eta, phi, em, had = deposit[:4]
                if not (0 <= eta < spec.NUM_ROWS and 0 <= phi < spec.RING_PHI):
                    raise ValueError(f"deposit {deposit} lies outside the ring")
                image.em[eta, phi] = em
                image.had[eta, phi] = had
        else:
            raise ValueError(f"unknown ring traffic kind {kind}")
        return image, self.make_timing(segment)

    def make_timing(self, segment):
        rule = segment.get("timing")
        marked = [d for d in segment.get("deposits", []) if len(d) == 5 and d[4]]
        if rule is None and not marked:
            return self.no_timing
        if rule == "all":
            return self.all_timing
        timing = np.zeros((spec.NUM_ROWS, spec.RING_PHI), dtype=np.int64)
        if isinstance(rule, dict):
            fraction = rule["fraction"]
            if not 0 <= fraction <= 1:
                raise ValueError(f"timing fraction {fraction} is not a probability")
            timing[:] = self.timing_rng.random(timing.shape) < fraction
        elif isinstance(rule, list):
            for eta, phi in rule:
                timing[eta, phi] = 1
        elif rule is not None:
            raise ValueError(f"unknown timing rule {rule}")
        for deposit in marked:
            timing[deposit[0], deposit[1]] = 1
        return timing

    def view(self, index, instance):
        """Towers and timing bits of one instance's 24 columns, shared between identical crossings."""
        # Draw the images in crossing order, so that every instance sees the same ring
        while len(self.images) <= index:
            self.images.append(self.make(len(self.images)))
        image, timing = self.images[index]
        key = (id(image), id(timing), instance)
        if key not in self.views:
            columns = global_columns(instance)
            self.views[key] = (image.em[:, columns].copy(), image.had[:, columns].copy(), timing[:, columns].copy())
        return self.views[key]


def instance_case(case, instance):
    """The case as one instance of the ring plays it."""
    ring = case["ring"]
    unknown = set(ring) - set(RING_KEYS)
    if unknown:
        raise ValueError(f"unknown ring keys {sorted(unknown)}")
    single = {key: copy.deepcopy(value) for key, value in case.items() if key not in ("ring", "traffic")}
    single["instance"] = instance
    overrides = ring.get("instances", {}).get(str(instance), {})
    unknown = set(overrides) - set(INSTANCE_KEYS)
    if unknown:
        raise ValueError(f"unknown keys {sorted(unknown)} for instance {instance}")
    single.update(copy.deepcopy(overrides))
    return single


def builders(case):
    if "traffic" in case:
        raise ValueError("a ring case places its traffic under ring")
    if case.get("setup_before_traffic"):
        raise ValueError("a ring case cannot play its setup before the traffic")
    singles = [instance_case(case, k) for k in range(spec.NUM_INSTANCES)]
    built = [cases.Builder(single) for single in singles]
    images = Images(case["ring"], case.get("seed", 1))

    # Every instance of the ring runs with the ALIGN_DELAY of its latest link unless it sets its own
    align = case.get("align_delay")
    if align is None:
        align = max(max(max(b.skews) + 11, spec.ALIGN_DELAY_MIN) for b in built)
    for single, builder in zip(singles, built):
        if "align_delay" not in single:
            builder.align_delay = align
        builder.images = images
    return singles, built, images


def inputs_of(players, instance):
    """Words that an instance samples from its neighbours, in its own cycles F(n) - 10 and F(n) - 4."""
    low = players[(instance - 1) % spec.NUM_INSTANCES]
    high = players[(instance + 1) % spec.NUM_INSTANCES]

    def word(player, t, side):
        words = player.outputs(t)
        return None if words is None else words[side]

    def sample(crossing):
        jet_cycle = crossing.frame_time - spec.NB_JET_LEAD
        piece_cycle = crossing.frame_time - spec.NB_PIECE_LEAD
        return ((word(low, jet_cycle, spec.SIDE_HIGH), word(low, piece_cycle, spec.SIDE_HIGH)),
                (word(high, jet_cycle, spec.SIDE_LOW), word(high, piece_cycle, spec.SIDE_LOW)))
    return sample


def play(scripts, slow):
    """Play the six scripts together, cycle by cycle, with the neighbour ports wired as a ring."""
    for commands in scripts:
        for cmd in commands:
            cmd.result = None
    players = []
    for instance, commands in enumerate(scripts):
        players.append(system.Player(commands, system.Timing(slow=slow), inputs=None))
    for instance, player in enumerate(players):
        player.inputs = inputs_of(players, instance)
        player.start()
    starts = [[start for start, _ in player.xs] for player in players]
    if any(other != starts[0] for other in starts):
        raise system.CaseError("the instances of a ring do not share their strobes")
    t = 0
    active = list(players)
    while active:
        for player in active:
            player.step(t)
        t += 1
        active = [player for player in active if player.running(t)]
    return [player.finish() for player in players]


@dataclass
class SlowView:
    """What the slow play leaves for the timing check: its snapshot and the largest occupancy."""
    view: tuple
    occupancy_max: int


def slow_views(scripts):
    predictions = play(scripts, slow=True)
    return [SlowView(cases.snapshot(commands, prediction), prediction.occupancy_max)
            for commands, prediction in zip(scripts, predictions)]


def generate(case, parallel=True):
    """Return the script, prediction and builder of every instance of a ring case. With parallel,
    the slow play runs in a second process beside the fast one."""
    singles, built, _ = builders(case)
    scripts = [builder.build() for builder in built]
    pool = None
    if parallel:
        pool = multiprocessing.get_context("fork").Pool(1)
        pending = pool.apply_async(slow_views, (scripts,))
    fast = play(scripts, slow=False)
    fast_views = [cases.snapshot(commands, prediction) for commands, prediction in zip(scripts, fast)]
    if pool is not None:
        slow = pending.get()
        pool.close()
        pool.join()
    else:
        slow = slow_views(scripts)
    outcome = []
    for instance in range(spec.NUM_INSTANCES):
        try:
            outcome.append(cases.conclude(singles[instance], built[instance], scripts[instance], fast[instance],
                                          fast_views[instance], slow[instance]))
        except system.CaseError as error:
            raise system.CaseError(f"instance {instance}: {error}") from error
    return outcome
