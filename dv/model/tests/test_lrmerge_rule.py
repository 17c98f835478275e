# Jet merging across instances, second implementation

import numpy as np

from model import fixed
from model.menu import Menu


INSTANCES = 6
CORE = 16
HALF = 8
REACH = 8
SLOTS = 12
LIST = 4
ET_MAX = (1 << 17) - 1
SUBJETS_MAX = 15
NONE, SEED, UNASSIGNED = 0, 1, 2


class Piece:
    def __init__(self, instance, rank, jet, kind, total, subjets, sat):
        self.instance = instance
        self.rank = rank
        self.et = jet.et
        self.eta = jet.eta
        self.phi = jet.phi
        self.jet_sat = jet.sat
        self.kind = kind
        self.total = total
        self.subjets = subjets
        self.sat = sat
        self.kept = False
        self.into = None
        self.merged = []

    @property
    def g(self):
        return CORE * self.instance + self.phi

    def __repr__(self):
        return (f"Piece(inst {self.instance} rank {self.rank} et {self.et} eta {self.eta} phi {self.phi} "
                f"kind {self.kind} sum {self.total} subjets {self.subjets})")


def merging(menu):
    return bool(getattr(menu, "lrj_merge", 0))


def within(menu, eta_a, eta_b, dphi, reach):
    if reach and dphi > REACH:
        return False
    return menu.lrj_deta2[abs(eta_a - eta_b)] + menu.dphi2[dphi] <= menu.lrj_cut


# Find the pieces one jet at a time
def local_pieces(instance, jets, menu):
    reach = merging(menu)
    count = len(jets)
    subjet = [jet.et >= menu.lrj_subjet_thr for jet in jets]
    cand = [subjet[j] and jets[j].et >= menu.lrj_seed_thr for j in range(count)]

    def near(i, j):
        return within(menu, jets[i].eta, jets[j].eta, abs(jets[i].phi - jets[j].phi), reach)

    seed = []
    for j in range(count):
        blocked = False
        for i in range(j):
            if seed[i] and near(i, j):
                blocked = True
        seed.append(cand[j] and not blocked)

    owner = []
    for j in range(count):
        found = None
        if subjet[j]:
            for i in range(count):
                if seed[i] and (i == j or near(i, j)):
                    found = i
                    break
        owner.append(found)

    pieces = []
    for j in range(count):
        if seed[j]:
            total = 0
            members = 0
            sat = False
            for m in range(count):
                if owner[m] == j:
                    total += jets[m].et
                    members += 1
                    sat = sat or jets[m].sat
            pieces.append(Piece(instance, j, jets[j], SEED, total, members, sat))
        elif subjet[j] and owner[j] is None:
            pieces.append(Piece(instance, j, jets[j], UNASSIGNED, jets[j].et, 1, jets[j].sat))
        else:
            pieces.append(Piece(instance, j, jets[j], NONE, 0, 0, False))
    return pieces


def check_word(menu):
    bits = [merging(menu)]
    bits += [(menu.lrj_cut >> b) & 1 for b in range(8, -1, -1)]
    for entry in menu.lrj_deta2:
        bits += [(entry >> b) & 1 for b in range(7, -1, -1)]
    for entry in menu.dphi2[:REACH + 1]:
        bits += [(entry >> b) & 1 for b in range(7, -1, -1)]
    assert len(bits) == 338
    crc = 0xFFFF
    for bit in bits:
        feedback = ((crc >> 15) & 1) ^ int(bit)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x1021
    return crc


def before(a, b):
    """Ring order: ET descending, then eta, then global phi."""
    if a.et != b.et:
        return a.et > b.et
    if a.eta != b.eta:
        return a.eta < b.eta
    return a.g < b.g


def ring_sorted(pieces):
    ordered = []
    for piece in pieces:
        place = 0
        while place < len(ordered) and before(ordered[place], piece):
            place += 1
        ordered.insert(place, piece)
    return ordered


# Resolve one boundary
def resolve(high_side, low_side, menu):
    def near(a, b):
        lower, upper = (a, b) if a in high_side else (b, a)
        distance = CORE + upper.phi - lower.phi
        return distance <= REACH and within(menu, a.eta, b.eta, distance, True)

    def other(piece):
        return low_side if piece in high_side else high_side

    seeds = ring_sorted([p for p in high_side + low_side if p.kind == SEED])
    for piece in seeds:
        piece.kept = True
        for blocker in seeds:
            if blocker is piece:
                break
            if blocker.kept and blocker in other(piece) and near(blocker, piece):
                piece.kept = False

    for piece in ring_sorted([p for p in high_side + low_side if p.kind != NONE and not p.kept]):
        for target in seeds:
            if target.kept and target in other(piece) and near(target, piece):
                piece.into = target
                target.merged.append(piece)
                break


def final(piece):
    total = piece.total
    subjets = piece.subjets
    sat = piece.sat
    for merged in piece.merged:
        total += merged.total
        subjets += merged.subjets
        sat = sat or merged.sat
    return total, min(SUBJETS_MAX, subjets), sat


def present_sides(menus, absent=()):
    """Boundary k joins instance k and k + 1. It is present when both merge with equal check
    words and neither side is listed in absent as (instance, side)."""
    present = []
    for k in range(INSTANCES):
        nxt = (k + 1) % INSTANCES
        ok = merging(menus[k]) and merging(menus[nxt]) and check_word(menus[k]) == check_word(menus[nxt])
        ok = ok and (k, "high") not in absent and (nxt, "low") not in absent
        present.append(ok)
    return present


def ring_rule(jet_lists, menus, absent=()):
    """Return, per instance, the pieces and the kept seeds with their final sums."""
    pieces = [local_pieces(k, jet_lists[k], menus[k]) for k in range(INSTANCES)]
    present = present_sides(menus, absent)
    for k in range(INSTANCES):
        nxt = (k + 1) % INSTANCES
        high_side = [p for p in pieces[k] if p.phi >= HALF]
        low_side = [p for p in pieces[nxt] if p.phi < HALF]
        if present[k]:
            resolve(high_side, low_side, menus[k])
        else:
            for piece in high_side + low_side:
                piece.kept = piece.kind == SEED
    return pieces, present


def lrjet_word(et, phi, eta, subjets, sat):
    return 1 | (et << 1) | (phi << 18) | (eta << 22) | (subjets << 27) | (int(sat) << 31)


def slots(pieces, menu):
    """The four list slots of one instance, as 32-bit words."""
    found = []
    for piece in pieces:
        if piece.kind == SEED and piece.kept:
            total, subjets, sat = final(piece)
            if total >= menu.lrj_thr:
                found.append((total, piece, subjets, sat))
    ordered = []
    for entry in found:
        place = 0
        while place < len(ordered) and (ordered[place][0] > entry[0]
                                        or (ordered[place][0] == entry[0] and ordered[place][1].rank < entry[1].rank)):
            place += 1
        ordered.insert(place, entry)
    words = []
    for total, piece, subjets, sat in ordered[:LIST]:
        rounded = (total + 2) >> 2
        words.append(lrjet_word(min(ET_MAX, rounded), piece.phi, piece.eta, subjets, sat or rounded > ET_MAX))
    return words + [0] * (LIST - len(words))


def beat8(words, count):
    beat = 0
    for lane in range(min(LIST, count)):
        beat |= words[lane] << (32 * lane)
    return beat


# Build the neighbour words
def jet_slot(jet):
    return 1 | (jet.et << 1) | (jet.phi << 22) | (jet.eta << 26) | (int(jet.sat) << 31)


def piece_slot(piece):
    if piece.kind == NONE:
        return 0
    return piece.kind | (piece.total << 2) | (piece.subjets << 27) | (int(piece.sat) << 31)


def words(jets, pieces, menu, bcid, side):
    """Jet and piece words on nb_low_out (side "low") or nb_high_out."""
    header = 1 | ((bcid & 0xFFF) << 2) | (check_word(menu) << 14)
    jet_word = header
    piece_word = header | 2
    for rank, jet in enumerate(jets):
        if (jet.phi < HALF) == (side == "low"):
            jet_word |= jet_slot(jet) << (32 + 32 * rank)
            piece_word |= piece_slot(pieces[rank]) << (32 + 32 * rank)
    return jet_word, piece_word


# Pass each instance's words through its neighbours' ports
def model_ring(jet_lists, menus, bcid=0x123, in_reset=()):
    results = []
    outputs = []
    for k in range(INSTANCES):
        result = fixed.Result(jets_sent=list(jet_lists[k]), sums=fixed.Sums())
        fixed.large_radius(result, menus[k])
        results.append(result)
        if k in in_reset:
            outputs.append({0: (0, 0), 1: (0, 0)})
        else:
            outputs.append(fixed.neighbour_words(result, bcid, menus[k].check_word()))

    beats = []
    absent = []
    for k in range(INSTANCES):
        sides = []
        for side, source, facing_side in ((0, (k - 1) % INSTANCES, 1), (1, (k + 1) % INSTANCES, 0)):
            jet_word, piece_word = outputs[source][facing_side]
            taken = (merging(menus[k]) and k not in in_reset
                     and fixed.word_taken(jet_word, piece_word, bcid, menus[k].check_word()))
            sides.append(fixed.word_pieces(jet_word, piece_word) if taken else None)
        merged = fixed.merge(results[k], menus[k], k, sides[0], sides[1])
        beats.append(fixed.frame_beats(merged, bcid, k, 0, 0, False, False, 0)[8])
        absent.append((sides[0] is None, sides[1] is None))
    return results, outputs, beats, absent


# Draw random rings
def random_table(rng, entries):
    shape = int(rng.integers(4))
    if shape == 0:
        return [0] * entries
    if shape == 1:
        return [int(v) for v in rng.integers(0, 256, entries)]
    scale = int(rng.integers(1, 9))
    return [min(255, scale * d * d) for d in range(entries)]


def random_jets(rng, Jet, values, etas, full):
    """A ranked jet list of one instance, with ETs and eta values shared by the ring so that ties
    are common."""
    count = SLOTS if full else int(rng.integers(0, SLOTS + 1))
    phis = list(range(CORE)) if rng.integers(2) else [0, 1, 7, 8, 14, 15]
    jets = {}
    for _ in range(count):
        et = values[int(rng.integers(len(values)))] if rng.integers(3) else int(rng.integers(1, 1 << 21))
        position = (int(rng.integers(etas)), phis[int(rng.integers(len(phis)))])
        jets[position] = Jet(et=et, eta=position[0], phi=position[1], sat=bool(rng.integers(8) == 0))
    return sorted(jets.values(), key=lambda jet: (-jet.et, 16 * jet.eta + jet.phi))


def random_lists(rng, Jet):
    values = [int(v) for v in rng.integers(1, 1 << int(rng.choice([8, 21])), 3)]
    etas = int(rng.choice([1, 3, 32]))
    full = rng.integers(4) == 0
    return [random_jets(rng, Jet, values, etas, full) for _ in range(INSTANCES)]


def random_ring(rng):
    shared = {"lrj_cut": int(rng.choice([0, 511, int(rng.integers(0, 512))])),
              "lrj_deta2": random_table(rng, 32), "dphi2": random_table(rng, CORE), "lrj_merge": 1}
    menus = []
    changed = int(rng.integers(INSTANCES)) if rng.integers(3) == 0 else None
    for k in range(INSTANCES):
        fields = dict(shared)
        scale = int(rng.choice([256, 1 << 21]))
        if rng.integers(2):
            fields.update(lrj_subjet_thr=int(rng.integers(0, scale)), lrj_seed_thr=int(rng.integers(0, scale)))
        fields.update(lrj_thr=int(rng.integers(0, min(2 * scale, 1 << 21))) if rng.integers(3) == 0 else 0,
                      lrj_count=int(rng.integers(0, LIST + 1)))
        change = int(rng.integers(3)) if k == changed else None
        if change == 0:
            fields["lrj_merge"] = 0
        elif change == 1:
            fields["lrj_cut"] = (fields["lrj_cut"] + 1) % 512
        elif change == 2:
            fields["dphi2"] = fields["dphi2"][:REACH + 1] + [int(v) for v in rng.integers(0, 256, CORE - REACH - 1)]
        menus.append(Menu(**fields))
    in_reset = (int(rng.integers(INSTANCES)),) if rng.integers(8) == 0 else ()
    return menus, in_reset


def test_random_rings_match_the_loop_rule():
    rng = np.random.default_rng(4111)
    trials = 300
    seen = {"merged seed": 0, "merged subjet": 0, "blocked by a tie": 0, "absent side": 0, "count clip": 0,
            "wrap": 0}
    for trial in range(trials):
        menus, in_reset = random_ring(rng)
        jet_lists = random_lists(rng, fixed.Jet)
        pieces, present = ring_rule(jet_lists, menus, {(k, side) for k in in_reset for side in ("low", "high")})
        results, outputs, beats, absent = model_ring(jet_lists, menus, in_reset=in_reset)
        for k in range(INSTANCES):
            context = f"trial {trial} instance {k} reset {in_reset} lists {jet_lists} pieces {pieces}"
            assert beats[k] == beat8(slots(pieces[k], menus[k]), menus[k].lrj_count), context
            if k not in in_reset:
                for side in ("low", "high"):
                    number = 0 if side == "low" else 1
                    assert outputs[k][number] == words(jet_lists[k], pieces[k], menus[k], 0x123, side), context
            expected_absent = (not present[(k - 1) % INSTANCES], not present[k])
            if merging(menus[k]) and k not in in_reset:
                assert absent[k] == expected_absent, context

        everyone = [p for ring in pieces for p in ring]
        seen["merged seed"] += any(p.kind == SEED and p.into is not None for p in everyone)
        seen["merged subjet"] += any(p.kind == UNASSIGNED and p.into is not None for p in everyone)
        seen["blocked by a tie"] += any(p.kind == SEED and p.into is not None and p.into.et == p.et
                                        and p.into.eta == p.eta for p in everyone)
        seen["absent side"] += not all(present)
        seen["count clip"] += any(p.kept and p.kind == SEED and sum(m.subjets for m in p.merged) + p.subjets > 15
                                  for p in everyone)
        seen["wrap"] += any(p.into is not None and {p.instance, p.into.instance} == {0, 5} for p in everyone)
    print(f"{trials} random rings agree with the loop rule: " + ", ".join(f"{k} {v}" for k, v in seen.items()))
    assert all(count >= 5 for count in seen.values()), seen


def test_merging_off_gives_the_local_rule_alone():
    rng = np.random.default_rng(4112)
    filled = 0
    for trial in range(200):
        menus, _ = random_ring(rng)
        for menu in menus:
            menu.lrj_merge = 0
        jet_lists = random_lists(rng, fixed.Jet)
        _, _, beats, _ = model_ring(jet_lists, menus)
        pieces, present = ring_rule(jet_lists, menus)
        assert not any(present)
        for k in range(INSTANCES):
            local = fixed.Result(jets_sent=list(jet_lists[k]), sums=fixed.Sums())
            fixed.large_radius(local, menus[k])
            alone = fixed.frame_beats(local, 0x123, k, 0, 0, False, False, 0)[8]
            assert beats[k] == alone == beat8(slots(pieces[k], menus[k]), menus[k].lrj_count), (trial, k)
            filled += alone != 0
    print(f"200 rings with merging off give the local rule alone, {filled} instances with a large-radius jet")
    assert filled >= 200
