# Bit-exact trigger path

import copy
from dataclasses import dataclass, field

import numpy as np

from . import spec

ROWS = spec.NUM_ROWS
COLS = spec.NUM_COLS
CORE = slice(spec.CORE_FIRST, spec.CORE_FIRST + spec.CORE_COLS)
RECIP_FRAC = 20
RHO_FRAC = 8
RHO_SHIFT = RECIP_FRAC - RHO_FRAC + spec.CAL_EXACT_FRAC


def round_shift(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


@dataclass
class Jet:
    et: int
    eta: int
    phi: int
    sat: bool

    @property
    def position(self):
        return 16 * self.eta + self.phi

    def key(self):
        return (self.et << 9) | (511 - self.position)


@dataclass
class EGamma:
    et: int
    eta: int
    phi: int
    iso: bool
    hoe: bool
    sat: bool

    @property
    def position(self):
        return 16 * self.eta + self.phi

    def key(self):
        return (self.et << 9) | (511 - self.position)


@dataclass
class Tau:
    et: int
    eta: int
    phi: int
    iso: bool
    sat: bool

    @property
    def position(self):
        return 16 * self.eta + self.phi

    def key(self):
        return (self.et << 9) | (511 - self.position)


@dataclass
class LargeJet:
    et: int
    eta: int
    phi: int
    subjets: int
    sat: bool
    total: int = 0
    seed: int = 0
    members: tuple = ()
    merged: tuple = ()


@dataclass
class Piece:
    kind: int
    rank: int
    et: int
    eta: int
    phi: int
    total: int = 0
    subjets: int = 0
    sat: bool = False
    members: tuple = ()


@dataclass
class Sums:
    et: int = 0
    et_sat: bool = False
    ht: int = 0
    ht_sat: bool = False
    ex: int = 0
    ey: int = 0


@dataclass
class OotCounts:
    flagged: int = 0
    rejected: int = 0
    rejected_et: int = 0


@dataclass
class Anomaly:
    score: int = 0
    flag: bool = False
    sat: bool = False
    sums: np.ndarray = None
    regions: np.ndarray = None
    region_sat: np.ndarray = None
    a: np.ndarray = None
    h: np.ndarray = None
    z: int = 0


@dataclass
class Result:
    em: np.ndarray = None
    had: np.ndarray = None
    sat: np.ndarray = None
    below: np.ndarray = None
    et: np.ndarray = None
    exact: np.ndarray = None
    flagged: np.ndarray = None
    rejected: np.ndarray = None
    oot: OotCounts = field(default_factory=OotCounts)
    wsum: np.ndarray = None
    wsat: np.ndarray = None
    rho: np.ndarray = None
    pileup: np.ndarray = None
    jet_et: np.ndarray = None
    jet_seeds: np.ndarray = None
    eg_seeds: np.ndarray = None
    tau_seeds: np.ndarray = None
    tau_et: np.ndarray = None
    tau_cone: np.ndarray = None
    tau_pileup: np.ndarray = None
    tau_iso_sum: np.ndarray = None
    tau_iso: np.ndarray = None
    tau_sat: np.ndarray = None
    tau_cand_mask: np.ndarray = None
    jet_cands: list = field(default_factory=list)
    eg_cands: list = field(default_factory=list)
    jets_sorted: list = field(default_factory=list)
    egs_sorted: list = field(default_factory=list)
    jets_kept: list = field(default_factory=list)
    egs_kept: list = field(default_factory=list)
    jets_sent: list = field(default_factory=list)
    egs_sent: list = field(default_factory=list)
    taus_sorted: list = field(default_factory=list)
    taus_sent: list = field(default_factory=list)
    pieces: list = field(default_factory=list)
    lrjets_all: list = field(default_factory=list)
    lrjets_sorted: list = field(default_factory=list)
    lrjets_sent: list = field(default_factory=list)
    sums: Sums = None
    anomaly: Anomaly = field(default_factory=Anomaly)


# Calibration
def calibrate_part(raw, gain, offset):
    raw = np.asarray(raw, dtype=np.int64)
    value = raw * np.asarray(gain, dtype=np.int64)[:, None] + np.asarray(offset, dtype=np.int64)[:, None]
    full_exact = spec.CAL_FULL_SCALE << spec.CAL_EXACT_FRAC
    saturated = raw == spec.RAW_SATURATED
    rounded = np.minimum(spec.CAL_FULL_SCALE, round_shift(np.maximum(value, 0), spec.CAL_EXACT_FRAC))
    cal = np.where(saturated, spec.CAL_FULL_SCALE, np.where(value < 0, 0, rounded))
    exact = np.where(saturated, full_exact, np.minimum(np.maximum(value, 0), full_exact))
    return cal, exact, saturated


def tower_mask(menu, bad_links):
    hot = (np.asarray(menu.hot_mask, dtype=np.int64)[None, :] >> np.arange(ROWS)[:, None]) & 1
    bad = (bad_links >> np.arange(COLS)) & 1
    return (hot | bad[None, :]).astype(bool)


def calibrate_towers(raw_em, raw_had, menu, bad_links=0):
    """Return the masked towers before rejection and their exact ET x in 1/1024 GeV."""
    em, em_exact, em_sat = calibrate_part(raw_em, menu.em_gain, menu.em_offset)
    had, had_exact, had_sat = calibrate_part(raw_had, menu.had_gain, menu.had_offset)
    exact = em_exact + had_exact
    below = exact < 32 * menu.pu_thr
    sat = em_sat | had_sat
    masked = tower_mask(menu, bad_links)
    em = np.where(masked, 0, em)
    had = np.where(masked, 0, had)
    exact = np.where(masked, 0, exact)
    sat = sat & ~masked
    below = below & ~masked
    return em, had, sat, below, exact


def residual(em, had, exact):
    """Tower residual t = x - 32 (EM + HAD), which the calibrated stream carries in 6 signed bits."""
    return np.asarray(exact, dtype=np.int64) - ((np.asarray(em, dtype=np.int64) + had) << spec.CAL_EXACT_FRAC)


# Out-of-time rejection
def timing_bits(timing):
    if timing is None:
        return np.zeros((ROWS, COLS), dtype=bool)
    timing = np.asarray(timing)
    if timing.shape != (ROWS, COLS) or not np.isin(timing, (0, 1)).all():
        raise ValueError("timing must be a 32 x 24 array of 0 and 1")
    return timing.astype(bool)


def out_of_time(exact, sat, menu, bad_links=0, timing=None):
    """Return the flagged and the rejected towers."""
    flagged = timing_bits(timing) & ~tower_mask(menu, bad_links)
    if menu.oot_mode == spec.OOT_BELOW:
        selected = exact < 32 * menu.oot_thr
    else:
        selected = np.full((ROWS, COLS), menu.oot_mode == spec.OOT_ALL)
    return flagged, flagged & selected & ~sat


def oot_counts(et, flagged, rejected):
    return OotCounts(flagged=int(flagged[:, CORE].sum()), rejected=int(rejected[:, CORE].sum()),
                     rejected_et=int(np.where(rejected, et, 0)[:, CORE].sum()))


# Leave the saturation flags alone because a saturated tower is never rejected
def reject(em, had, sat, below, rejected, menu):
    em = np.where(rejected, 0, em)
    had = np.where(rejected, 0, had)
    below = np.where(rejected, menu.pu_thr > 0, below)
    return em, had, sat, below


def calibrate(raw_em, raw_had, menu, bad_links=0, timing=None):
    em, had, sat, below, exact = calibrate_towers(raw_em, raw_had, menu, bad_links)
    _, rejected = out_of_time(exact, sat, menu, bad_links, timing)
    return reject(em, had, sat, below, rejected, menu)


# Window sums over core centres
def pad_rows(array, half):
    pad = np.zeros((half, array.shape[1]), dtype=array.dtype)
    return np.vstack([pad, array, pad])


def window_sum(values, size):
    half = (size - 1) // 2
    padded = pad_rows(values.astype(np.int64), half)
    rows = np.zeros((ROWS, COLS), dtype=np.int64)
    for dr in range(size):
        rows += padded[dr:dr + ROWS]
    total = np.zeros((ROWS, spec.CORE_COLS), dtype=np.int64)
    for dc in range(-half, half + 1):
        total += rows[:, spec.CORE_FIRST + dc:spec.CORE_FIRST + dc + spec.CORE_COLS]
    return total


def jet_window_sum(exact, size):
    """Jet window sums in LSB from the exact tower ET, summed exactly and rounded once."""
    return round_shift(window_sum(exact, size), spec.CAL_EXACT_FRAC)


def window_any(flags, size):
    return window_sum(flags.astype(np.int64), size) > 0


# Pileup density and window pileup
def row_sums(values, half):
    """Sum over rows r - half to r + half, rows outside 0 to 31 left out."""
    return np.convolve(values, np.ones(2 * half + 1, dtype=np.int64), mode="same")


def pileup(exact, below, size):
    """Density rho with 8 fraction bits below the LSB and the window pileup PU, from the exact
    tower ET x in 1/1024 GeV."""
    core_exact = exact[:, CORE].astype(np.int64)
    core_below = below[:, CORE]
    count = core_below.sum(axis=1)
    total = np.where(core_below, core_exact, 0).sum(axis=1)
    recip = np.asarray(spec.RECIP, dtype=np.int64)[count]
    rho = np.where(count == 0, 0, round_shift(total * recip, RHO_SHIFT))
    pu = round_shift(size * row_sums(rho, (size - 1) // 2), 8)
    return rho, pu


# Tie rule over an N x N window
def local_max(values, size, instance):
    half = (size - 1) // 2
    padded = pad_rows(values.astype(np.int64), half)
    centre = values[:, CORE].astype(np.int64)
    passing = np.ones(centre.shape, dtype=bool)
    row_equal = np.all(values == values[:, :1], axis=1)
    first_phi = np.zeros(centre.shape, dtype=bool)
    first_phi[:, 0] = True
    for dr in range(-half, half + 1):
        for dc in range(-half, half + 1):
            if dr == 0 and dc == 0:
                continue
            other = padded[half + dr:half + dr + ROWS, spec.CORE_FIRST + dc:spec.CORE_FIRST + dc + spec.CORE_COLS]
            before = dr < 0 or (dr == 0 and dc < 0)
            ok = centre > other if before else centre >= other
            if dr == 0 and instance == 0:
                ok = np.where(row_equal[:, None], first_phi, ok)
            passing &= ok
    return passing


def jet_seeds(et, menu, instance):
    centre = et[:, CORE]
    return (centre > 0) & (centre >= menu.jet_seed_thr) & local_max(et, menu.window, instance)


def eg_seeds(em, menu, instance):
    centre = em[:, CORE]
    return (centre > 0) & (centre >= menu.eg_seed_thr) & local_max(em, 3, instance)


def tau_seeds(et, menu, instance):
    centre = et[:, CORE]
    return (centre > 0) & (centre >= menu.tau_seed_thr) & local_max(et, 3, instance)


def tower(array, row, col):
    if 0 <= row < ROWS:
        return int(array[row, col])
    return 0


def egamma_candidates(em, had, sat, seeds, menu, ring3, ring5):
    cands = []
    for row, phi in zip(*np.nonzero(seeds)):
        col = phi + spec.CORE_FIRST
        best = None
        for nrow, ncol in ((row - 1, col), (row, col - 1), (row, col + 1), (row + 1, col)):
            if best is None or tower(em, nrow, ncol) > tower(em, *best):
                best = (nrow, ncol)
        energy = int(em[row, col]) + tower(em, *best)
        hadronic = int(had[row, col]) + tower(had, *best)
        iso_ring = int(ring5[row, phi] - ring3[row, phi])
        saturated = bool(sat[row, col]) or bool(tower(sat, *best))
        if energy >= menu.eg_thr:
            cands.append(EGamma(et=energy, eta=int(row), phi=int(phi),
                                iso=64 * iso_ring <= menu.eg_iso_cut * energy,
                                hoe=64 * hadronic <= menu.eg_hoe_cut * energy,
                                sat=saturated))
    return cands


# Taus
def ring_pileup(rho, cone):
    numerator = cone * row_sums(rho, (cone - 1) // 2) - 3 * row_sums(rho, 1)
    return round_shift(numerator, 8)


def make_tau(result, row, phi):
    return Tau(et=int(result.tau_et[row, phi]), eta=int(row), phi=int(phi),
               iso=bool(result.tau_iso[row, phi]), sat=bool(result.tau_sat[row, phi]))


def tau_candidates(result):
    return [make_tau(result, row, phi) for row, phi in zip(*np.nonzero(result.tau_cand_mask))]


# Sort the keys in NumPy, because a crossing can hold a tau seed at most positions
def tau_list(result):
    rows, phis = np.nonzero(result.tau_cand_mask)
    keys = (result.tau_et[rows, phis] << 9) | (511 - (16 * rows + phis))
    best = np.argsort(-keys)[:spec.TAU_SORT_K]
    return [make_tau(result, rows[index], phis[index]) for index in best]


def taus(result, et, sat, menu, instance, windows):
    cone = menu.tau_cone_size
    result.tau_seeds = tau_seeds(et, menu, instance)
    result.tau_et = windows(3)
    result.tau_cone = windows(cone)
    result.tau_sat = window_any(sat, 3)
    if menu.tau_pu_enable:
        result.tau_pileup = ring_pileup(result.rho, cone)
    else:
        result.tau_pileup = np.zeros(ROWS, dtype=np.int64)
    result.tau_iso_sum = np.maximum(0, result.tau_cone - result.tau_et - result.tau_pileup[:, None])
    result.tau_iso = (result.tau_iso_sum << menu.tau_iso_shift) <= menu.tau_iso_cut * result.tau_et
    result.tau_cand_mask = result.tau_seeds & (result.tau_et >= menu.tau_thr)
    if menu.tau_iso_only:
        result.tau_cand_mask &= result.tau_iso


# Overlap removal
def qualifies(eg, menu):
    if menu.olr_qual_et and eg.et < menu.olr_eg_min_et:
        return False
    if menu.olr_qual_iso and not eg.iso:
        return False
    if menu.olr_qual_hoe and not eg.hoe:
        return False
    return True


def delta_r2(eg, jet, menu, deta):
    return deta[eg.eta][jet.eta] + menu.dphi2[abs(eg.phi - jet.phi)]


def overlap_removal(jets, egs, menu, deta):
    matched = set()
    if menu.olr_enable:
        for e_index, eg in enumerate(egs):
            if not qualifies(eg, menu):
                continue
            for j_index, jet in enumerate(jets):
                if delta_r2(eg, jet, menu, deta) <= menu.olr_cut:
                    matched.add((e_index, j_index))
    if menu.olr_jet_priority:
        removed = {e for e, _ in matched}
        return list(jets), [eg for index, eg in enumerate(egs) if index not in removed]
    removed = {j for _, j in matched}
    return [jet for index, jet in enumerate(jets) if index not in removed], list(egs)


# Large-radius jets
def lrjet_near(jets, menu):
    """dR2 <= LRJ_CUT between every pair of ranked jets, the diagonal left False."""
    eta = np.array([jet.eta for jet in jets], dtype=np.int64)
    phi = np.array([jet.phi for jet in jets], dtype=np.int64)
    deta2 = np.asarray(menu.lrj_deta2, dtype=np.int64)[np.abs(eta[:, None] - eta[None, :])]
    dphi2 = np.asarray(menu.dphi2, dtype=np.int64)[np.abs(phi[:, None] - phi[None, :])]
    near = deta2 + dphi2 <= menu.lrj_cut
    if menu.lrj_merge:
        near &= np.abs(phi[:, None] - phi[None, :]) <= spec.LRM_REACH
    np.fill_diagonal(near, False)
    return near


def lrjet_seeds(jets, menu):
    """Return the subjet, seed and near flags of the ranked jets."""
    count = len(jets)
    et = np.array([jet.et for jet in jets], dtype=np.int64)
    subjet = et >= menu.lrj_subjet_thr
    cand = subjet & (et >= menu.lrj_seed_thr)
    near = lrjet_near(jets, menu)
    earlier = np.triu(np.ones((count, count), dtype=bool), 1)

    # Settle the greedy chain one rank per pass, because seed j depends only on the seeds above it
    seed = cand.copy()
    for _ in range(count):
        blocked = (seed[:, None] & near & earlier).any(axis=0)
        seed = cand & ~blocked
    return subjet, seed, near


def lrjet_members(jets, menu):
    """Return the seed flags and the seed x jet membership matrix."""
    count = len(jets)
    subjet, seed, near = lrjet_seeds(jets, menu)
    joins = seed[:, None] & (near | np.eye(count, dtype=bool)) & subjet[None, :]
    owner = np.argmax(joins, axis=0)
    owned = joins.any(axis=0)
    members = owned[None, :] & (owner[None, :] == np.arange(count)[:, None])
    return seed, members


def lrjet_slot_et(total):
    rounded = (total + (1 << (spec.LRJ_ET_SHIFT - 1))) >> spec.LRJ_ET_SHIFT
    return min(spec.LRJ_ET_MAX, rounded), rounded > spec.LRJ_ET_MAX


def large_jets(jets, menu):
    """Return every large-radius candidate and the list of the best four."""
    if not jets:
        return [], []
    seed, members = lrjet_members(jets, menu)
    et = np.array([jet.et for jet in jets], dtype=np.int64)
    sat = np.array([jet.sat for jet in jets], dtype=bool)
    totals = members @ et
    counts = members.sum(axis=1)
    sats = (members & sat[None, :]).any(axis=1)
    found = []
    for index in np.nonzero(seed & (totals >= menu.lrj_thr))[0]:
        slot_et, clipped = lrjet_slot_et(int(totals[index]))
        found.append(LargeJet(et=slot_et, eta=jets[index].eta, phi=jets[index].phi, subjets=int(counts[index]),
                              sat=bool(sats[index]) or clipped, total=int(totals[index]), seed=int(index),
                              members=tuple(int(j) for j in np.nonzero(members[index])[0])))
    ordered = sorted(found, key=lambda lrjet: (-lrjet.total, lrjet.seed))
    return found, ordered[:spec.OUT_LRJETS]


def local_pieces(jets, menu):
    """Return the piece of every ranked jet: a local seed, an unassigned subjet or none."""
    pieces = []
    if not jets:
        return pieces
    seed, members = lrjet_members(jets, menu)
    subjet = np.array([jet.et >= menu.lrj_subjet_thr for jet in jets], dtype=bool)
    owned = members.any(axis=0)
    for rank, jet in enumerate(jets):
        piece = Piece(kind=spec.PIECE_NONE, rank=rank, et=jet.et, eta=jet.eta, phi=jet.phi)
        if seed[rank]:
            ranks = tuple(int(j) for j in np.nonzero(members[rank])[0])
            piece.kind = spec.PIECE_SEED
            piece.total = sum(jets[j].et for j in ranks)
            piece.subjets = len(ranks)
            piece.sat = any(jets[j].sat for j in ranks)
            piece.members = ranks
        elif subjet[rank] and not owned[rank]:
            piece.kind = spec.PIECE_SUBJET
            piece.total = jet.et
            piece.subjets = 1
            piece.sat = jet.sat
            piece.members = (rank,)
        pieces.append(piece)
    return pieces


def facing(pieces, side):
    """Pieces of the half that faces one side: core phi 0 to 7 low, 8 to 15 high."""
    low = side == spec.SIDE_LOW
    return [piece for piece in pieces if piece.kind != spec.PIECE_NONE and (piece.phi < spec.HALF_COLS) == low]


@dataclass
class Boundary:
    """Outcome of one boundary for the pieces of both sides, lower instance first."""
    kept: np.ndarray
    target: np.ndarray
    total: np.ndarray
    subjets: np.ndarray
    sat: np.ndarray


def resolve_boundary(lower, upper, lower_instance, upper_instance, menu):
    """Apply the boundary rule to the pieces of instance k (core phi 8 to 15) and k + 1 (0 to 7).

    Piece i of the result is lower[i] for i < len(lower), then upper. target holds the index of
    the kept seed that a piece merges into, or -1."""
    pieces = list(lower) + list(upper)
    count = len(pieces)
    if count == 0:
        nothing = np.zeros(0, dtype=np.int64)
        return Boundary(kept=nothing.astype(bool), target=nothing, total=nothing, subjets=nothing,
                        sat=nothing.astype(bool))
    side = np.array([0] * len(lower) + [1] * len(upper), dtype=np.int64)
    kind = np.array([p.kind for p in pieces], dtype=np.int64)
    et = np.array([p.et for p in pieces], dtype=np.int64)
    eta = np.array([p.eta for p in pieces], dtype=np.int64)
    phi = np.array([p.phi for p in pieces], dtype=np.int64)
    total = np.array([p.total for p in pieces], dtype=np.int64)
    subjets = np.array([p.subjets for p in pieces], dtype=np.int64)
    sat = np.array([p.sat for p in pieces], dtype=bool)
    instance = np.where(side == 0, lower_instance, upper_instance)
    ring_phi = (spec.CORE_COLS * instance + phi) % spec.RING_PHI

    # Pairs across the boundary within R
    cross = side[:, None] != side[None, :]
    p = np.where(side[:, None] == 0, phi[:, None], phi[None, :])
    q = np.where(side[:, None] == 0, phi[None, :], phi[:, None])
    distance = spec.CORE_COLS + q - p
    dphi2 = np.asarray(menu.dphi2, dtype=np.int64)[np.clip(distance, 0, spec.CORE_COLS - 1)]
    deta2 = np.asarray(menu.lrj_deta2, dtype=np.int64)[np.abs(eta[:, None] - eta[None, :])]
    near = cross & (distance <= spec.LRM_REACH) & (deta2 + dphi2 <= menu.lrj_cut)

    # Ring order: ET down, then eta up, then global phi up
    order = np.lexsort((ring_phi, eta, -et))
    place = np.empty(count, dtype=np.int64)
    place[order] = np.arange(count)
    before = place[:, None] < place[None, :]

    # Keep the seeds that no kept seed of the other side before them reaches, settling one step per pass
    seed = kind == spec.PIECE_SEED
    kept = seed.copy()
    for _ in range(count):
        blocked = (kept[:, None] & near & before).any(axis=0)
        settled = seed & ~blocked
        if np.array_equal(settled, kept):
            break
        kept = settled

    # Merge each other piece into the first kept seed of the other side within R
    hosts = kept[:, None] & near
    rank_of_host = np.where(hosts, place[:, None], count)
    first = np.argmin(rank_of_host, axis=0)
    target = np.where(~kept & (kind != spec.PIECE_NONE) & hosts.any(axis=0), first, -1)

    final_total = np.where(kept, total, 0)
    final_subjets = np.where(kept, subjets, 0)
    final_sat = kept & sat
    for index in np.nonzero(target >= 0)[0]:
        host = target[index]
        final_total[host] += total[index]
        final_subjets[host] += subjets[index]
        final_sat[host] |= sat[index]
    if (final_total >= (1 << spec.LRM_SUM_BITS)).any():
        raise AssertionError("merged sum beyond 26 bits")
    return Boundary(kept=kept, target=target, total=final_total,
                    subjets=np.minimum(final_subjets, spec.LRM_SUBJETS_MAX), sat=final_sat)


def merged_large_jets(jets, pieces, menu, instance, low=None, high=None):
    """Return the large-radius candidates of one instance and the list of the best four.

    low and high are the pieces that the neighbours sent for the facing halves, or None for an
    absent side."""
    found = []
    neighbours = ((spec.SIDE_LOW, low, (instance - 1) % spec.NUM_INSTANCES),
                  (spec.SIDE_HIGH, high, (instance + 1) % spec.NUM_INSTANCES))
    for side, theirs, other in neighbours:
        mine = facing(pieces, side)
        if theirs is None:
            outcome = [(piece, piece.total, piece.subjets, piece.sat, ()) for piece in mine
                       if piece.kind == spec.PIECE_SEED]
        else:
            theirs = facing(theirs, spec.SIDE_HIGH if side == spec.SIDE_LOW else spec.SIDE_LOW)
            if side == spec.SIDE_LOW:
                lower, upper, offset = theirs, mine, len(theirs)
                boundary = resolve_boundary(lower, upper, other, instance, menu)
            else:
                lower, upper, offset = mine, theirs, 0
                boundary = resolve_boundary(lower, upper, instance, other, menu)
            everyone = list(lower) + list(upper)
            outcome = []
            for number, piece in enumerate(mine):
                index = offset + number
                if not boundary.kept[index]:
                    continue
                merged = tuple((side, everyone[j].rank) for j in np.nonzero(boundary.target == index)[0])
                outcome.append((piece, int(boundary.total[index]), int(boundary.subjets[index]),
                                bool(boundary.sat[index]), merged))
        for piece, total, subjets, saturated, merged in outcome:
            if total < menu.lrj_thr:
                continue
            slot_et, clipped = lrjet_slot_et(total)
            found.append(LargeJet(et=slot_et, eta=piece.eta, phi=piece.phi, subjets=subjets,
                                  sat=saturated or clipped, total=total, seed=piece.rank,
                                  members=piece.members, merged=merged))
    found.sort(key=lambda lrjet: lrjet.seed)
    ordered = sorted(found, key=lambda lrjet: (-lrjet.total, lrjet.seed))
    return found, ordered[:spec.OUT_LRJETS]


def large_radius(result, menu):
    result.pieces = local_pieces(result.jets_sent, menu)
    result.lrjets_all, result.lrjets_sorted = large_jets(result.jets_sent, menu)
    result.lrjets_sent = result.lrjets_sorted[:min(spec.OUT_LRJETS, menu.lrj_count)]


def merge(result, menu, instance, low=None, high=None):
    """Return a copy of a crossing's result with the large-radius list after both boundaries."""
    merged = copy.copy(result)
    merged.lrjets_all, merged.lrjets_sorted = merged_large_jets(result.jets_sent, result.pieces, menu, instance,
                                                                low, high)
    merged.lrjets_sent = merged.lrjets_sorted[:min(spec.OUT_LRJETS, menu.lrj_count)]
    return merged


# Energy sums
def energy_sums(et, sat, jet_cands, menu, instance):
    core_et = et[:, CORE].astype(np.int64)
    core_sat = sat[:, CORE]
    used = core_et >= menu.sum_tower_thr
    sums = Sums()
    sums.et = int(np.where(used, core_et, 0).sum())
    sums.et_sat = bool((used & core_sat).any())
    column = np.where(used, core_et, 0).sum(axis=0)
    ax = sum(int(column[p]) * spec.COS[16 * instance + p] for p in range(spec.CORE_COLS))
    ay = sum(int(column[p]) * spec.SIN[16 * instance + p] for p in range(spec.CORE_COLS))
    sums.ex = (ax + (1 << 14)) >> 15
    sums.ey = (ay + (1 << 14)) >> 15
    ht_jets = [jet for jet in jet_cands if jet.et >= menu.ht_thr]
    sums.ht = sum(jet.et for jet in ht_jets)
    sums.ht_sat = any(jet.sat for jet in ht_jets)
    return sums


# Anomaly score
def anomaly_region_sums(et, sat):
    """S_i and the saturation of each region i = 4k + m over the core towers, from the tower ET
    and saturation flags after the hot mask, bad links and rejection (32 x 24 arrays)."""
    side = spec.ANOMALY_REGION_SIDE
    shape = (spec.ANOMALY_REGION_ROWS, side, spec.ANOMALY_REGIONS_PER_ROW, side)
    core_et = np.asarray(et, dtype=np.int64)[:, CORE].reshape(shape)
    core_sat = np.asarray(sat, dtype=bool)[:, CORE].reshape(shape)
    return core_et.sum(axis=(1, 3)).reshape(-1), core_sat.any(axis=(1, 3)).reshape(-1)


def anomaly_regions(et, sat):
    """Region values x_i and their saturation, 32 each."""
    sums, region_sat = anomaly_region_sums(et, sat)
    rounded = np.minimum(spec.ANOMALY_REGION_MAX, round_shift(sums, spec.ANOMALY_REGION_SHIFT))
    return np.where(region_sat, spec.ANOMALY_REGION_MAX, rounded).astype(np.int64), region_sat


def check_weights(weights):
    weights = np.asarray(weights, dtype=np.int64)
    if weights.shape != (spec.ANOMALY_HIDDEN, spec.ANOMALY_REGIONS):
        raise ValueError(f"anomaly weights must be a {spec.ANOMALY_HIDDEN} x {spec.ANOMALY_REGIONS} array, "
                         f"not {weights.shape}")
    weight_max = (1 << (spec.ANOMALY_WEIGHT_BITS - 1)) - 1
    if weights.min() < -weight_max - 1 or weights.max() > weight_max:
        raise ValueError(f"anomaly weights must be signed {spec.ANOMALY_WEIGHT_BITS}-bit values")
    return weights


def anomaly_layer1(x, weights, bias, shift1):
    """a_j and h_j of the 16 hidden units; weights[j][i] is W[j][i]."""
    a = np.asarray(bias, dtype=np.int64) + check_weights(weights) @ np.asarray(x, dtype=np.int64)
    h = np.minimum(spec.ANOMALY_HIDDEN_MAX, round_shift(np.maximum(a, 0), shift1))
    return a, h


def anomaly_layer2(h, out_weight, offset, shift2):
    """z and the score."""
    z = int(offset) + int(np.asarray(out_weight, dtype=np.int64) @ np.asarray(h, dtype=np.int64))
    return z, min(spec.ANOMALY_SCORE_MAX, round_shift(max(0, z), shift2))


def anomaly_network(x, weights, menu, region_sat=None):
    """The score of region values x under the menu's network, whatever its ENABLE bit."""
    x = np.asarray(x, dtype=np.int64)
    if x.shape != (spec.ANOMALY_REGIONS,) or x.min() < 0 or x.max() > spec.ANOMALY_REGION_MAX:
        raise ValueError(f"anomaly regions must be {spec.ANOMALY_REGIONS} values of 0 to {spec.ANOMALY_REGION_MAX}")
    a, h = anomaly_layer1(x, weights, menu.anomaly_bias, menu.anomaly_shift1)
    z, score = anomaly_layer2(h, menu.anomaly_out_weight, menu.anomaly_offset, menu.anomaly_shift2)
    sat = bool(np.any(region_sat)) if region_sat is not None else False
    return Anomaly(score=score, flag=score >= menu.anomaly_thr, sat=sat, regions=x, region_sat=region_sat,
                   a=a, h=h, z=z)


def anomaly(et, sat, menu, weights):
    """The score of a crossing from its masked towers; all zero with ENABLE clear."""
    if not menu.anomaly_enable:
        return Anomaly()
    if weights is None:
        raise ValueError("the anomaly score needs the weights of the selected bank")
    x, region_sat = anomaly_regions(et, sat)
    result = anomaly_network(x, weights, menu, region_sat)
    result.sums = anomaly_region_sums(et, sat)[0]
    return result


def anomaly_from_raw(raw_em, raw_had, menu, weights, bad_links=0, timing=None):
    """The score of a crossing from its raw link towers, through calibration and rejection."""
    em, had, sat, _ = calibrate(raw_em, raw_had, menu, bad_links, timing)
    return anomaly(em + had, sat, menu, weights)


def weights_from_words(words):
    """W[j][i] from the 8 x 16 words of one bank."""
    weights = np.zeros((spec.ANOMALY_HIDDEN, spec.ANOMALY_REGIONS), dtype=np.int64)
    for row in range(spec.ANOMALY_REGION_ROWS):
        for word in range(spec.ANOMALY_ROW_WORDS):
            for byte in range(4):
                unit, region = spec.anomaly_w_byte(row, word, byte)
                weights[unit, region] = spec.signed(int(words[row][word]) >> (8 * byte), spec.ANOMALY_WEIGHT_BITS)
    return weights


def weight_words(weights):
    """The 8 x 16 words of one bank that hold W[j][i]."""
    weights = check_weights(weights)
    words = [[0] * spec.ANOMALY_ROW_WORDS for _ in range(spec.ANOMALY_REGION_ROWS)]
    for row in range(spec.ANOMALY_REGION_ROWS):
        for word in range(spec.ANOMALY_ROW_WORDS):
            for byte in range(4):
                unit, region = spec.anomaly_w_byte(row, word, byte)
                words[row][word] |= (int(weights[unit, region]) & 0xFF) << (8 * byte)
    return words


def run(raw_em, raw_had, menu, instance, bad_links=0, deta=None, timing=None, weights=None):
    """Compute one crossing; deta is the 32 x 32 table of the selected bank, timing the 32 x 24
    timing bits (none set when it is None) and weights the 16 x 32 anomaly weights W[j][i] of
    the selected bank, needed with ANOMALY_CFG.ENABLE set."""
    result = Result()
    em, had, sat, below, exact = calibrate_towers(raw_em, raw_had, menu, bad_links)
    result.flagged, result.rejected = out_of_time(exact, sat, menu, bad_links, timing)
    result.oot = oot_counts(em + had, result.flagged, result.rejected)
    em, had, sat, below = reject(em, had, sat, below, result.rejected, menu)
    exact = np.where(result.rejected, 0, exact)
    et = em + had
    result.em, result.had, result.sat, result.below, result.et = em, had, sat, below, et
    result.exact = exact

    sums = {}

    def windows(size):
        if size not in sums:
            sums[size] = window_sum(et, size)
        return sums[size]

    # Jets
    size = menu.window
    result.wsum = jet_window_sum(exact, size)
    result.wsat = window_any(sat, size)
    result.rho, result.pileup = pileup(exact, below, size)
    if menu.pu_enable:
        result.jet_et = np.maximum(0, result.wsum - result.pileup[:, None])
    else:
        result.jet_et = result.wsum.copy()
    result.jet_seeds = jet_seeds(et, menu, instance)
    for row, phi in zip(*np.nonzero(result.jet_seeds)):
        jet_et = int(result.jet_et[row, phi])
        if jet_et >= menu.jet_thr:
            result.jet_cands.append(Jet(et=jet_et, eta=int(row), phi=int(phi), sat=bool(result.wsat[row, phi])))

    # E/gamma
    result.eg_seeds = eg_seeds(em, menu, instance)
    result.eg_cands = egamma_candidates(em, had, sat, result.eg_seeds, menu, windows(3), windows(5))

    # Taus
    taus(result, et, sat, menu, instance, windows)

    # Sorting and overlap removal
    result.jets_sorted = sorted(result.jet_cands, key=lambda jet: jet.key(), reverse=True)[:spec.JET_SORT_K]
    result.egs_sorted = sorted(result.eg_cands, key=lambda eg: eg.key(), reverse=True)[:spec.EG_SORT_K]
    result.taus_sorted = tau_list(result)
    if deta is None:
        if menu.olr_enable:
            raise ValueError("overlap removal needs the delta-eta table")
        deta = [[0] * ROWS for _ in range(ROWS)]
    result.jets_kept, result.egs_kept = overlap_removal(result.jets_sorted, result.egs_sorted, menu, deta)
    result.jets_sent = result.jets_kept[:min(spec.OUT_JETS, menu.jet_count)]
    result.egs_sent = result.egs_kept[:min(spec.OUT_EGS, menu.eg_count)]
    result.taus_sent = result.taus_sorted[:min(spec.OUT_TAUS, menu.tau_count)]
    large_radius(result, menu)

    result.sums = energy_sums(et, sat, result.jet_cands, menu, instance)
    result.anomaly = anomaly(et, sat, menu, weights)
    return result


# Frame packing
def jet_slot(jet):
    return 1 | (jet.et << 1) | (jet.phi << 22) | (jet.eta << 26) | (int(jet.sat) << 31)


def eg_slot(eg):
    return (1 | (eg.et << 1) | (eg.phi << 15) | (eg.eta << 19) | (int(eg.iso) << 24)
            | (int(eg.hoe) << 25) | (int(eg.sat) << 26))


def tau_slot(tau):
    return 1 | (tau.et << 1) | (tau.phi << 19) | (tau.eta << 23) | (int(tau.iso) << 28) | (int(tau.sat) << 29)


def lrjet_slot(lrjet):
    return (1 | (lrjet.et << 1) | (lrjet.phi << 18) | (lrjet.eta << 22) | (lrjet.subjets << 27)
            | (int(lrjet.sat) << 31))


def frame_beats(result, bcid, instance, menu_id, bad_links, bcid_locked, menu_switch, seq, absent=(False, False)):
    beats = [0] * spec.FRAME_BEATS
    beats[0] = (bcid | (instance << 12) | (menu_id << 16) | (bad_links << 32) | (int(bcid_locked) << 56)
                | (int(menu_switch) << 57) | (int(result.anomaly.flag) << spec.BEAT_ANOMALY_FLAG_COPY_BIT)
                | (len(result.jets_sent) << 64)
                | (len(result.egs_sent) << 68) | ((seq & 0xFF) << 72) | (len(result.taus_sent) << 80))
    for index, jet in enumerate(result.jets_sent):
        beats[1 + index // 4] |= jet_slot(jet) << (32 * (index % 4))
    for index, eg in enumerate(result.egs_sent):
        beats[4 + index // 4] |= eg_slot(eg) << (32 * (index % 4))
    for index, tau in enumerate(result.taus_sent):
        beats[7] |= tau_slot(tau) << (32 * index)
    for index, lrjet in enumerate(result.lrjets_sent):
        beats[8] |= lrjet_slot(lrjet) << (32 * index)
    sums = result.sums
    beats[6] = (sums.et | (int(sums.et_sat) << 31)
                | ((sums.ht | (int(sums.ht_sat) << 31)) << 32)
                | (((sums.ex & 0x7FFFFFFF) | (int(sums.et_sat) << 31)) << 64)
                | (((sums.ey & 0x7FFFFFFF) | (int(sums.et_sat) << 31)) << 96))
    oot = result.oot
    beats[spec.BEAT_MONITOR] = ((oot.flagged << spec.BEAT_FLAGGED_LSB) | (oot.rejected << spec.BEAT_REJECTED_LSB)
                                | (oot.rejected_et << spec.BEAT_REJECTED_ET_LSB)
                                | (int(absent[spec.SIDE_LOW]) << spec.BEAT_LOW_ABSENT_BIT)
                                | (int(absent[spec.SIDE_HIGH]) << spec.BEAT_HIGH_ABSENT_BIT)
                                | (result.anomaly.score << spec.BEAT_ANOMALY_SCORE_LSB)
                                | (int(result.anomaly.flag) << spec.BEAT_ANOMALY_FLAG_BIT)
                                | (int(result.anomaly.sat) << spec.BEAT_ANOMALY_SAT_BIT))
    return beats


def event_words(event_number, bcid, instance, dropped, beats):
    words = [event_number | (bcid << 32) | (instance << 44) | (int(dropped) << 47)]
    for beat in beats:
        words.append(beat & ((1 << 64) - 1))
        words.append(beat >> 64)
    return words


# Neighbour words
def word_header(kind, bcid, check):
    return (1 << spec.NB_VALID_BIT) | (kind << spec.NB_KIND_BIT) | (bcid << spec.NB_BCID_LSB) \
        | (check << spec.NB_CHECK_LSB)


def piece_slot(piece):
    if piece.kind == spec.PIECE_NONE:
        return 0
    return (piece.kind | (piece.total << spec.PIECE_SUM_LSB) | (piece.subjets << spec.PIECE_SUBJETS_LSB)
            | (int(piece.sat) << spec.PIECE_SAT_BIT))


def neighbour_words(result, bcid, check):
    """Return the jet and piece words of one crossing for the low and the high port."""
    words = {}
    for side in (spec.SIDE_LOW, spec.SIDE_HIGH):
        jet_word = word_header(spec.NB_KIND_JET, bcid, check)
        piece_word = word_header(spec.NB_KIND_PIECE, bcid, check)
        for rank, jet in enumerate(result.jets_sent):
            if (jet.phi < spec.HALF_COLS) != (side == spec.SIDE_LOW):
                continue
            lsb = spec.NB_SLOT_LSB + spec.NB_SLOT_BITS * rank
            jet_word |= jet_slot(jet) << lsb
            piece_word |= piece_slot(result.pieces[rank]) << lsb
        words[side] = (jet_word, piece_word)
    return words


def word_field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def word_taken(jet_word, piece_word, bcid, check):
    """True when the two words sampled for a crossing carry its crossing ID and check word."""
    for word, kind in ((jet_word, spec.NB_KIND_JET), (piece_word, spec.NB_KIND_PIECE)):
        if not word_field(word, spec.NB_VALID_BIT, 1) or word_field(word, spec.NB_KIND_BIT, 1) != kind:
            return False
        if word_field(word, spec.NB_BCID_LSB, spec.NB_BCID_BITS) != bcid:
            return False
        if word_field(word, spec.NB_CHECK_LSB, spec.NB_CHECK_BITS) != check:
            return False
    return True


def word_pieces(jet_word, piece_word):
    """Decode the pieces that a neighbour sent, with the jets of its jet word."""
    pieces = []
    for rank in range(spec.NB_SLOTS):
        lsb = spec.NB_SLOT_LSB + spec.NB_SLOT_BITS * rank
        jet = word_field(jet_word, lsb, spec.NB_SLOT_BITS)
        slot = word_field(piece_word, lsb, spec.NB_SLOT_BITS)
        kind = slot & ((1 << spec.PIECE_KIND_BITS) - 1)
        if not jet & 1 or kind == spec.PIECE_NONE:
            continue
        pieces.append(Piece(kind=kind, rank=rank, et=word_field(jet, 1, spec.WSUM_BITS), eta=word_field(jet, 26, 5),
                            phi=word_field(jet, 22, 4), total=word_field(slot, spec.PIECE_SUM_LSB, spec.LRJ_SUM_BITS),
                            subjets=word_field(slot, spec.PIECE_SUBJETS_LSB, spec.LRJ_SUBJETS_BITS),
                            sat=bool(word_field(slot, spec.PIECE_SAT_BIT, 1))))
    return pieces
