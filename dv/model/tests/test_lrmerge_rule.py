# Jet merging across instances, second implementation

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


# Local rule, one jet at a time in rank order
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


# Boundary between the high half of instance k and the low half of instance k + 1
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


# Neighbour words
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
