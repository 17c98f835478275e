Algorithm specification
=======================

This document defines the arithmetic of the trigger path bit for bit, so that a fixed-point
model written from it alone matches the RTL on every output. It follows the method of the
reference document *From algorithm model to synthesizable RTL* (sections "Define the
boundary first", "Floating-point reference model" and "Fixed-point model"): the boundary of
each step is fixed first, then a float model, then a bit-exact fixed-point model.

All ET values are unsigned integers in units of 1/32 GeV (the LSB) unless a step says
otherwise. ``round(x / 2^k)`` for a non-negative integer ``x`` means ``(x + 2^(k-1)) >> k``,
round half up. Eta rows are 0 to 31, columns 0 to 23, core phi ``c - 4`` for columns 4 to 19.

Boundary table
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 22 20 20 20

   * - Step
     - Layout
     - Type
     - Accumulator
     - Padding and stride
   * - Link towers
     - 32 rows x 24 columns, 4 rows per cycle
     - 8-bit EM and hadronic counts, 0.5 GeV
     - none
     - Halo columns sent by the source, no padding
   * - Calibration
     - per tower, gain and offset per eta row
     - 13-bit EM and hadronic, 1/32 GeV, saturation flag, 6-bit signed residual at 1/1024 GeV
     - 19-bit product plus 14-bit signed offset
     - none
   * - Out-of-time rejection
     - per tower, one timing bit from the link header
     - compare of the exact calibrated parts with the threshold
     - 10-bit tower counts and 23-bit rejected ET over the 512 core towers, exact
     - none
   * - Window sums
     - 64 centres per cycle, N x N
     - 21-bit unsigned
     - jets: 19-bit exact tower ET at 1/1024 GeV, exact in 26 bits (81 x 524,224 < 2^26),
       rounded once; tau cones: exact, 81 x 16382 < 2^21
     - Rows outside 0 to 31 are zero, stride 1
   * - Pileup density
     - per eta row, 16 core towers
     - 22 bits, 8 fraction bits below the LSB
     - 23-bit exact sum at 1/1024 GeV times 21-bit reciprocal, rounded once
     - Rows outside 0 to 31 contribute nothing
   * - Seeds
     - 64 centres per cycle, N x N for jets, 3 x 3 for e/gamma and taus
     - comparisons
     - none
     - Rows outside 0 to 31 are zero
   * - Tau isolation
     - 64 centres per cycle, 3 x 3 core in an N_c x N_c cone
     - 18-bit tau ET, 21-bit cone sum and isolation
     - ring pileup 29 bits with 8 fraction bits, rounded once
     - Rows outside 0 to 31 are zero, stride 1
   * - Sort key
     - 64 candidates per cycle, one list per crossing
     - 30 bits, ET then inverted position
     - none
     - none
   * - Large-radius jets
     - 12 jets per crossing, 66 pairs
     - 25-bit sum, 4-bit subjet count, 17-bit ET at 1/8 GeV
     - exact sum of up to 12 jet ETs, rounded once and clipped
     - none
   * - Jet merging
     - 2 boundaries per crossing, up to 12 pieces a side
     - 26-bit sum, 4-bit subjet count clipped at 15
     - exact sum of up to 24 jet ETs, 24 x (2^21 - 1) < 2^26
     - none
   * - Anomaly regions
     - 32 regions of 4 x 4 core towers, a region row per cycle
     - 18-bit exact sum, 10-bit region value at 0.5 GeV
     - exact, 16 x 16382 < 2^18, rounded once and clipped at 1023
     - none
   * - Anomaly layer 1
     - 16 hidden units x 32 regions, 64 products per cycle
     - 10-bit unsigned region times 8-bit signed weight, 20-bit signed bias
     - 24-bit signed, 32 x 1023 x 128 + 2^19 < 2^23
     - none
   * - Anomaly layer 2
     - 16 products per crossing
     - 8-bit hidden value times 8-bit signed weight, 20-bit signed offset
     - 21-bit signed, 16 x 255 x 128 + 2^19 < 2^20, score clipped at 65535
     - none
   * - Energy sums
     - 512 core towers per crossing
     - 23-bit ET, 30-bit HT, 24-bit signed Ex and Ey
     - exact, then one rounding for Ex and Ey
     - none
   * - Global lists
     - 6 inputs, 12 jets, 8 e/gamma, 4 taus and 4 large-radius jets each
     - instance slots, 7-bit global phi
     - rank of 4 to 5 bits, a thermometer of compares per other input
     - Unused beats read as zero
   * - Ring sums
     - 6 used inputs
     - 26-bit ET, 33-bit HT, 27-bit signed Ex and Ey
     - exact, 6 x (2^23 - 1) < 2^26
     - none
   * - MHT
     - 12 listed jets
     - 21-bit ET times 16-bit cosine and sine
     - 41-bit signed, rounded once to 26 bits signed
     - none
   * - CORDIC
     - 2 vectors, 16 iterations
     - W + 10 bits signed, 8 guard bits, 16-bit angle
     - 16-bit gain constant, magnitude rounded once, phi to 12 bits
     - none
   * - Dijet mass
     - 6 pairs of the first 4 jets, 32 conditions
     - 20-bit cosh and sinh, 16-bit cosine, 20-bit difference
     - 41-bit signed cosh, 62-bit product against the 53-bit threshold
     - none
   * - Prescales
     - 32 conditions
     - 24-bit factor and counter
     - none
     - none

Calibration
-----------

For a tower of eta row ``r`` with raw count ``q`` (EM or hadronic), gain ``G`` (11 bits, 9
fraction bits) and signed offset ``O`` (14 bits, 1/1024 GeV) of that row and kind:

* ``v = q * G + O``, an exact signed integer in 1/1024 GeV, which is 1/32 of the LSB.
* If ``q = 255``, the part is saturated: its value is ``CAL_FULL_SCALE`` = 8191 and its
  exact value ``e`` is ``8191 * 32``.
* Otherwise the value is ``0`` if ``v < 0``, else ``min(8191, round(v / 2^5))``, and the exact
  value is ``e = min(max(v, 0), 8191 * 32)``.

The tower's saturation flag is set when either part is saturated. Its ET is ``EM + HAD`` (14
bits) and its exact ET is ``x = e_EM + e_HAD`` (19 bits, 1/1024 GeV, at most 524,224). Its
pileup flag ``below`` is set when ``x < 32 * PU_THR``, which compares the unrounded values, so
the float and fixed-point models agree on every tower.

Beside EM and HAD, the calibrated stream carries the tower's residual ``t = x - 32 * (EM +
HAD)``, a 6-bit signed value from -32 to 30. Each part gives ``e - 32 * round(e / 32)``, from
-16 to 15, which is the low five bits of ``e`` read as a signed number. The jet windows and the
pileup density take ``x`` as ``32 * (EM + HAD) + t``. Every other step (seeds, e/gamma, taus,
energy sums, anomaly regions and out-of-time counts) uses EM and HAD.

A tower whose ``HOT_MASK`` bit is set, or whose link is bad in the crossing, has EM, HAD, ``t``,
``x``, saturation and ``below`` all zero, whatever the offsets.

Out-of-time rejection
---------------------

A tower's timing bit ``L`` is bit ``32 + r`` of its link's header for the crossing, and zero
when the link is bad. The tower is *flagged* when ``L`` is set and its ``HOT_MASK`` bit is
clear. A flagged tower is *rejected* when it is not saturated and the mode of ``OOT_CFG``
selects it:

* mode 0: never;
* mode 1: when ``e_EM + e_HAD < 32 * OOT_THR``, the same unrounded compare as the pileup flag, so
  a tower exactly on the threshold is kept;
* mode 2: always.

A saturated tower is never rejected, because a saturated pulse has no reliable time. A
rejected tower is a zero tower for every later step: EM, HAD, ``t``, ``x`` and saturation are
zero and its ``below`` flag is ``0 < 32 * PU_THR``, set exactly when ``PU_THR`` is above zero.
Windows, seeds, e/gamma, taus, densities and sums all see it so.

For beat 9, over the 512 core towers of the crossing (columns 4 to 19):

* ``FLAGGED`` is the number of flagged towers, 10 bits;
* ``REJECTED`` is the number of rejected towers, 10 bits;
* ``REJECTED_ET`` is the sum of ``EM + HAD`` that the rejected towers had before rejection, 23
  bits, exact.

Halo towers are rejected like core towers, so they change the windows of core seeds, but they
are counted only by the instance whose core they are.

Window sums
-----------

The window size is ``N = 2 * JET_CFG.size + 3`` and ``h = (N - 1) / 2``. For each core centre
(row ``r``, column ``c``), the jet window sum is

``X(r, c) = sum of x(r', c')`` for ``|r' - r| <= h`` and ``|c' - c| <= h``,

``W(r, c) = round(X(r, c) / 2^5)``,

with ``x = 0`` for rows outside 0 to 31. ``X`` is exact in 26 bits and ``W`` has 21 bits. The
window's saturation flag is set when any tower in it is saturated.

The cone sum of a tau, ``C(r, c)``, is the exact sum of the tower ET ``EM + HAD`` over the
``N_c x N_c`` window of *Taus*, 21 bits, with ``ET = 0`` for rows outside 0 to 31.

Pileup
------

For each row ``r``, over its 16 core towers with ``below`` set: ``count(r)`` towers with sum
``S(r)`` of their exact ET ``x``, 23 bits at 1/1024 GeV. With the constant table ``RECIP[k] =
floor((2^21 + k) / (2 k))`` for ``k`` = 1 to 16 (``round(2^20 / k)``):

``rho(r) = 0`` if ``count(r) = 0``, else ``round(S(r) * RECIP[count(r)] / 2^17)``.

``rho`` carries 8 fraction bits below the LSB. The window pileup and the jet ET of a centre
are

``PU(r) = round(N * sum of rho(r') / 2^8)`` over ``r - h <= r' <= r + h``, ``0 <= r' <= 31``,

``JET_ET(r, c) = max(0, W(r, c) - PU(r))`` when pileup subtraction is enabled
(``JET_CFG`` bit 8), else ``W(r, c)``.

Seed order and tie rule
-----------------------

Positions are ordered by eta, then by column. A neighbour is *before* the centre when its row
is lower, or when its row is equal and its column is lower. The centre must be strictly
greater than every neighbour before it and greater than or equal to every neighbour after it.
Because neighbouring instances overlap by their halo and see the same columns in the same
order, a plateau anywhere on the phi ring, the seam between instance 5 and instance 0
included, gives exactly one seed, provided it is narrower than 24 columns.

A plateau that fills a whole row of all 24 columns is handled apart, so that a fully
saturated ring has one seed. Only in instance 0 (``instance_id = 0``), and only when all 24
towers of the centre row are equal, the comparisons inside the centre row are replaced: the
centre passes them if its core phi is 0 and fails them otherwise. Rows above and below are
compared as usual. Every other instance always uses the column order.

The rule is exact only for plateaus narrower than 24 columns and for a row that is equal around
the whole ring. A row plateau that covers all 24 columns seen by instance 0 (global phi 92 to 95
and 0 to 19) and does not fill the ring gives two seeds. Instance 0 seeds at core phi 0 (global
phi 0), because its whole row is equal. Instance 5 seeds at core phi 12 (global phi 92), the
first column of the plateau, because the tower before it in its own view is lower. Instances 1
to 4 give none. This holds for every window size and for e/gamma seeds. A wider plateau that
covers those 24 columns behaves the same way, with the second seed at its first column.

Jets
----

A core centre is a jet seed when, for its N x N window:

* ``ET > 0`` and ``ET >= JET_SEED_THR``;
* it passes the tie rule against every other tower of the window, on tower ET.

It is a jet candidate when it is a seed and ``JET_ET >= JET_THR``. The candidate carries
``JET_ET``, its eta, core phi and the window's saturation flag. Its position index is
``16 * eta + phi``.

E/gamma
-------

A core centre is an e/gamma seed when ``EM > 0``, ``EM >= EG_SEED_THR``, and it passes the
tie rule on EM ET against every other tower of its 3 x 3 window. Its best neighbour is the
largest EM among its four direct neighbours; on a tie the first in the order row ``r - 1``,
column ``c - 1``, column ``c + 1``, row ``r + 1`` is taken. Rows outside 0 to 31 give zero
neighbours.

* Cluster ET ``E = EM(seed) + EM(best)``, 14 bits.
* Hadronic ``H = HAD(seed) + HAD(best)``.
* Passes H/E when ``64 * H <= HOE_CUT * E``.
* Isolation ring ``R`` is the tower ET of the 5 x 5 window minus that of the 3 x 3 window,
  both around the seed, with rows outside 0 to 31 zero. Isolated when ``64 * R <= ISO_CUT * E``.
* Saturated when the seed or its best neighbour is saturated.

The centre is an e/gamma candidate when it is a seed and ``E >= EG_THR``.

Taus
----

The cone size is ``N_c = 2 * TAU_CFG.cone + 3``, which is 5, 7 or 9, and ``h_c = (N_c - 1) /
2``. A core centre is a tau seed when ``ET > 0``, ``ET >= TAU_SEED_THR``, and it passes the tie
rule on tower ET against every other tower of its 3 x 3 window, with the full-row rule of
instance 0 as given under "Seed order and tie rule". For a tau seed at row ``r``:

* Tau ET ``T`` is the sum of the tower ET of the 3 x 3 window around the seed, 18 bits, with
  rows outside 0 to 31 zero. It is exact and has no pileup subtracted.
* Cone sum ``C`` is ``C(r, c)`` of *Window sums*, 21 bits.
* Ring pileup ``P(r)`` is 0 when ``TAU_CFG`` bit 8 is clear. When it is set,

  ``P(r) = round((N_c * A(r, h_c) - 3 * A(r, 1)) / 2^8)``,

  where ``A(r, k)`` is the sum of ``rho(r')`` over ``r - k <= r' <= r + k``, ``0 <= r' <=
  31``. The numerator is never negative, because the core rows are cone rows and ``N_c > 3``.
  ``P`` depends on the row only, and ``rho`` is the density of *Pileup*.
* Isolation ``I = max(0, C - T - P(r))``.
* The tau is isolated when ``2^s * I <= CUT * T``, with ``CUT = TAU_ISO.cut`` (8 bits) and
  ``s = TAU_ISO.shift`` (0 to 7). A cut of 0 isolates only a tau with ``I = 0``.
* The tau is saturated when any tower of its 3 x 3 window is saturated.

The seed is a tau candidate when ``T >= TAU_THR`` and, with ``TAU_CFG`` bit 9 set, it is
isolated. The candidate carries ``T``, its eta, core phi and the two flags. Taus take no part in
overlap removal.

Sorting
-------

The sort key of a candidate is ``{ET, 511 - position}``, 30 bits, with e/gamma ET and tau ET
zero-extended to 21 bits. A larger key is better, so ties of ET go to the lower position.
Each crossing, the jet list keeps the 16 best jet candidates, the e/gamma list the 8 best
e/gamma candidates and the tau list the 4 best tau candidates, in descending key order.
Entries past the number of candidates are zero. The first ``min(4, OBJ_COUNTS.taus)`` taus of
the list are sent.

Overlap removal
---------------

An e/gamma ``e`` *qualifies* when it is valid and each enabled test of ``OLR_CFG`` passes:
``ET >= OLR_EG_MIN_ET`` (bit 2), isolated (bit 3), passes H/E (bit 4). For each of the 8 x 16
pairs of a qualifying e/gamma and a valid jet ``j``:

``DR2(e, j) = DETA2[bank][eta(e)][eta(j)] + DPHI2[|phi(e) - phi(j)|]``, 9 bits,

and the pair matches when removal is enabled (bit 0) and ``DR2 <= OLR_CUT``. The cut is
inclusive.

* Electron priority (bit 1 clear): a jet is removed if and only if it matches at least one
  e/gamma. Every e/gamma is kept.
* Jet priority (bit 1 set): an e/gamma is removed if and only if it matches at least one jet.
  Every jet is kept.

Each removal depends only on the pairs of the object itself, so the result does not depend on
the order in which pairs are evaluated, and ties of distance have no effect. The survivors of
each list keep their order. The first ``min(12, OBJ_COUNTS.jets)`` surviving jets and the first
``min(8, OBJ_COUNTS.egs)`` surviving e/gamma are sent.

Large-radius jets
-----------------

A large-radius jet gathers the jets of a crossing that lie within a radius of a seed jet. Its
input is the list of jets that overlap removal sends (the first ``min(12, OBJ_COUNTS.jets)``
survivors), so a jet removed by the matrix, or beyond the jet count, is never a subjet. Jet
``j`` is the ``j``-th entry of that list (``j`` = 0 is the best), and ``j`` is its rank.

For two jets ``i`` and ``j`` the distance is

``DR2(i, j) = LRJ_DETA2[|eta(i) - eta(j)|] + DPHI2[|phi(i) - phi(j)|]``, 9 bits,

with ``DPHI2`` the table of overlap removal. Two jets are *within R* when ``DR2 <= LRJ_CUT``.
The cut is inclusive. When ``LRJ_MERGE`` is set, two jets whose phi distance is 9 or more are
never within R, whatever ``DR2`` is, so the reach of a large-radius jet is ``LRM_REACH`` = 8
columns. With ``LRJ_MERGE`` clear the reach is the whole instance. The rule is:

* Jet ``j`` is a *subjet* when ``ET(j) >= LRJ_SUBJET_THR``, and a *seed candidate* when it is a
  subjet and ``ET(j) >= LRJ_SEED_THR``.
* Seeds are chosen in rank order. Candidate ``j`` is a seed unless a seed of lower rank index
  ``i < j`` is within R of it.
* Every subjet joins the seed of lowest rank index that is within R of it. A seed joins
  itself, because no seed of lower index is within R of it. A subjet with no seed within R joins
  none.
* For seed ``s``, ``SUM(s)`` is the exact sum of the ET of its members (25 bits), and
  ``SUBJETS(s)`` the number of members (1 to 12). The large-radius jet is saturated when a member
  is saturated.

The seeds and the subjets that joined no seed are the *pieces* of the crossing, which the
boundaries of the ring then resolve (next section). With merging off, each seed keeps its
``SUM``, ``SUBJETS`` and saturation.

A large-radius jet that is reported gives a candidate when its final ``SUM >= LRJ_THR``. The
candidates are ordered by final ``SUM`` descending, and candidates of equal ``SUM`` by seed
rank, the lower index first. The first four form the list of the crossing, and the first
``min(4, OBJ_COUNTS.lrjets)`` of it are sent. The large-radius ET of the slot is
``min(2^17 - 1, round(SUM / 2^2))``, 17 bits at 1/8 GeV, rounded half up once. When the
rounded value exceeds ``2^17 - 1`` it is clipped and the saturated bit is set as well. The slot
carries the seed's eta and core phi, and ``SUBJETS``.

Jet merging across instances
----------------------------

The six instances of a ring (instance IDs 0 to 5, instance ``k + 1`` at the high phi edge of
instance ``k``, and instance 0 after instance 5) exchange their large-radius pieces at each
shared boundary. A large-radius jet that straddles a boundary is then reported once, by the
instance that holds its leading seed, and no subjet of the ring is counted twice. Merging is on
when ``LRJ_MERGE`` is set. *Interface specification*, "Neighbour ports", gives the exchange.

**Pieces.** After the local rule every jet ``j`` of the list has a kind:

* a *local seed*, with ``SUM(j)``, ``SUBJETS(j)`` and its saturation from the local rule,
* an *unassigned subjet*, a subjet that joined no seed, with ``SUM(j) = ET(j)``,
  ``SUBJETS(j) = 1`` and the jet's own saturation,
* none of these (a member of a seed, a jet below ``LRJ_SUBJET_THR``, or no jet).

**Halves.** A piece whose jet has core phi 0 to 7 takes part at the low boundary of its
instance ``k``, shared with instance ``(k - 1) mod 6``. A piece with core phi 8 to 15 takes part
at the high boundary, shared with ``(k + 1) mod 6``. Each piece takes part at exactly one
boundary, so every decision involves two instances only.

**Distance across a boundary.** For a piece of instance ``k`` at core phi ``p`` (8 to 15) and a
piece of instance ``k + 1`` at core phi ``q`` (0 to 7) the phi distance is ``d = 16 + q - p``, and
the two are within R when ``d <= 8`` and
``LRJ_DETA2[|eta - eta'|] + DPHI2[d] <= LRJ_CUT``. Because the reach is 8 columns, every pair of
jets of two neighbouring instances that is within R lies between their facing halves.

**Ring order.** The global phi of a jet is ``g = 16 k + p``. Piece ``a`` comes *before* piece
``b`` when ``ET(a) > ET(b)``, or the ETs are equal and ``eta(a) < eta(b)``, or both are equal and
``g(a) < g(b)``. ``ET`` is the jet's own ``JET_ET``, the seed jet's for a local seed. Within one
instance this is the rank order. At the boundary between instances 5 and 0 the pieces of
instance 0 have the lower ``g``.

**Boundary rule.** At one boundary, with both sides present:

1. The local seeds of both sides are taken in ring order. A local seed is *kept* unless a kept
   local seed of the other side that comes before it is within R of it. Local seeds of one side
   are never within R of each other, so they never block each other.
2. Every piece that is not kept (a local seed that is not kept, or an unassigned subjet) merges
   whole into the kept local seed of the other side, within R of it, that comes first in ring
   order. An unassigned subjet with no such seed stays out, as without merging.
3. The final ``SUM`` of a kept seed is its own ``SUM`` plus the ``SUM`` of every piece merged into
   it, exact in 26 bits. Its ``SUBJETS`` is the sum of their ``SUBJETS``, clipped at 15. It is
   saturated when any of them is.

Each instance reports its own kept seeds only. Both instances of a boundary compute it from the
same words with the same rule, so they agree on every piece. A member of a merged piece can lie
up to 16 columns from the kept seed.

**Absent side.** A side is absent for a crossing when ``LRJ_MERGE`` is clear in the instance's
own menu for that crossing, or when the neighbour's words for the crossing were not taken
(*Interface specification*, "Neighbour ports"). At a boundary whose other side is absent, every
local seed of the facing half is kept with its own ``SUM``, ``SUBJETS`` and saturation, and
nothing merges. An instance with merging off therefore gives exactly the results of the local
rule alone.

**Whole pieces.** Across a boundary, whole pieces merge, so a set of jets can split differently
than it would inside one instance. Take A (100 GeV, instance ``k``, core phi 14), B (90 GeV,
instance ``k + 1``, core phi 2) and C (80 GeV, instance ``k + 1``, core phi 8), with a cut that
admits pairs up to 6 columns apart at equal eta. B is a local seed with C as its member. A comes
before B and is within R of it, so B merges whole into A, which reports 270 GeV with 3 subjets,
and C is not reported on its own. Inside one instance the same jets would give A with B
(190 GeV) and C as a seed of its own, because C is 10 columns from A.

Energy sums
-----------

Over the 512 core towers of the crossing with ``ET >= SUM_TOWER_THR``:

* ``SUM_ET`` is the sum of their ET, 23 bits, saturated if any of them is saturated.
* ``C(p)`` is the sum of their ET in core column ``p``.
* ``Ex = (A + 2^14) >>> 15`` with ``A = sum over p of C(p) * COS[16 * instance + p]``, and
  ``Ey`` likewise with ``SIN``. Both are signed 24 bits and share the saturation flag of
  ``SUM_ET``. ``>>>`` is an arithmetic shift, so the rounding is half up.
* ``COS[k] = round_half_away(32768 * cos(2 pi (k + 0.5) / 96))`` and ``SIN`` likewise, signed
  16 bits, ``k`` = 0 to 95.

``SUM_HT`` is the sum of the ET of every jet candidate of the crossing, before sorting and
overlap removal, with ``JET_ET >= HT_THR``. It is 30 bits and saturated if any of those jets is
saturated.

Anomaly score
-------------

The anomaly score is a small integer network over the tower image of the crossing. Its inputs
are 32 regions of 4 x 4 core towers. Region ``i = 4k + m`` covers eta rows ``4k`` to ``4k + 3``
and core phi ``4m`` to ``4m + 3`` (columns ``4m + 4`` to ``4m + 7``), for ``k`` = 0 to 7
and ``m`` = 0 to 3. The towers are those of every later step, after calibration, the hot mask,
bad links and out-of-time rejection, so a masked, bad-link or rejected tower adds nothing and
never saturates its region.

* ``S_i`` is the sum of the ET of the 16 towers of region ``i``, exact in 18 bits.
* The region value ``x_i`` is 1023 when any of its towers is saturated, and otherwise
  ``min(1023, round(S_i / 2^4))``, the sum at 0.5 GeV rounded once.

The hidden layer has 16 units. ``W[j][i]`` is the 8-bit signed weight of region ``i`` in unit
``j``, held in the weight RAM, and ``b_j`` the 20-bit signed bias of ``ANOMALY_BIAS[j]``. With the
shift ``s1`` of ``ANOMALY_CFG``:

* ``a_j = b_j + sum over i of W[j][i] * x_i``, exact and signed in 24 bits;
* ``h_j = min(255, round(max(0, a_j) / 2^s1))``, 8 bits unsigned.

The output has 16 signed 8-bit weights ``v_j`` (``ANOMALY_OUT``), the 20-bit signed offset ``c``
(``ANOMALY_OFFSET``) and the shift ``s2``:

* ``z = c + sum over j of v_j * h_j``, exact and signed in 21 bits;
* ``score = min(65535, round(max(0, z) / 2^s2))``, 16 bits unsigned.

The ReLU comes before the rounding, so ``round`` always sees a non-negative value, and a shift
of 0 leaves the value as it is. The crossing is *flagged* when ``score >= ANOMALY_THR``, and
*saturated* when any ``x_i`` came from a saturated tower. With ``ANOMALY_CFG.ENABLE`` clear the
score, the flag and the saturated bit are all zero.

The score is integer arithmetic from the calibrated towers on, so it has no float counterpart
and no accuracy target. The model's tests cross-check ``a_j`` with a matrix product.

Float model
-----------

The float model takes the menu's constants as exact reals and keeps every datapath value exact:
calibrated parts are ``min(8191, max(0, v / 32))``, the window sum and ``S`` are sums of these
parts, the density is ``S / count`` and the window pileup is ``N`` times the sum of densities,
with no rounding. The fixed-point jet ET therefore departs from the float one only by the
roundings of ``W`` (half an LSB), ``rho`` and ``PU``. It rejects the same towers as the
fixed-point model, because the rejection compares the unrounded parts. Seeds are taken from the
fixed-point model, so both models report the same jets. The accuracy target compares their
``JET_ET`` at every jet candidate whose float ET is above 20 GeV (640 LSB): at least 99.5 % of
them must be within 2 %.

For large-radius jets the float model takes the seeds, members and merges of the fixed-point
model, and the float ET is the sum of the float ``JET_ET`` of every member of every piece that
the jet reports, merged pieces included. The accuracy target of jets applies
to every large-radius jet that is not clipped and whose float ET is above 20 GeV: at least
99.5 % of them must have the 17-bit ET, in GeV, within 2 % of the float ET.

For taus the float model takes the same seeds from the fixed-point model and computes ``T``
and ``C`` from the exact calibrated parts, and ``P`` from the exact densities ``S / count``
with no rounding. The isolation flag of the float model is the same compare made on these
real values. Taus have no accuracy target. The model's own tests bound the difference of each
float and fixed-point quantity by the roundings that enter it.

Global stage
------------

The global stage (*Interface specification*, "Global stage") works on the used beats of its
six inputs. A beat that is not used reads as zero, so it holds no valid object, adds zero to
every sum and carries no anomaly flag or score. Input ``i`` gives these fields.

.. list-table::
   :header-rows: 1

   * - Field of input ``i``
     - Beat and bits
   * - Jet slots 0 to 11, e/gamma slots 0 to 7
     - Beats 1 to 3 and 4 to 5, in the slot formats of the instance.
   * - Tau slots 0 to 3, large-radius slots 0 to 3
     - Beats 7 and 8.
   * - ``ET_i`` and its saturation
     - Beat 6 bits 22:0 and bit 31.
   * - ``HT_i`` and its saturation
     - Beat 6 bits 61:32 and bit 63.
   * - ``EX_i`` and its saturation
     - Beat 6 bits 87:64, two's complement, and bit 95.
   * - ``EY_i`` and its saturation
     - Beat 6 bits 119:96, two's complement, and bit 127.
   * - Anomaly flag
     - Beat 0 bit 58.
   * - Anomaly score
     - Beat 9 bits 79:64.

Global lists
~~~~~~~~~~~~

Every list of an instance is in the order given by its own rule, which puts valid slots first
and never puts a larger ET after a smaller one. The global stage merges the four lists
separately with one order: object ``a`` (input ``i``, slot ``s``) *beats* object ``b`` (input
``j``, slot ``t``) when ``a`` is valid and ``b`` is not, or both are valid and ``ET(a) > ET(b)``,
or both are valid with equal ET and ``i < j``, or ``i = j`` and ``s < t``. ``ET`` is the slot's
own ET field (large-radius ET at 1/8 GeV). A valid object of ET 0 beats every empty slot.

The *rank* of a valid object ``a`` of input ``i`` and slot ``s`` is

``rank(a) = s + sum over j != i of #{valid objects of input j that beat a}``.

An object goes to slot ``rank(a)`` of the global list when ``rank(a) < K``, with ``K`` = 12
jets, 8 e/gamma, 4 taus and 4 large-radius jets. The number sent is ``min(K, number of valid
objects of the used beats)``, and slots from that number on are zero. The global slot carries
every field of the instance's slot unchanged except the valid bit, which it drops, and the core
phi ``p``, which becomes the global phi ``g = 16 i + p``.

Ring sums
~~~~~~~~~

Over the used inputs, with every sum exact:

* ``SUM_ET = sum of ET_i``, 26 bits, saturated if any ``ET_i`` is.
* ``SUM_HT = sum of HT_i``, 33 bits, saturated if any ``HT_i`` is.
* ``SUM_EX = sum of EX_i`` and ``SUM_EY = sum of EY_i``, 27 bits signed, each saturated if any of
  its terms is.

Six 24-bit values cannot leave 27 bits, so no sum is clipped.

Missing energy
~~~~~~~~~~~~~~

MET is the vector ``(-SUM_EX, -SUM_EY)``, 27 bits signed a component, saturated when
``SUM_EX`` or ``SUM_EY`` is.

MHT is taken from the global jet list. With ``J`` the listed jets whose ET is at or above
``MHT_JET_THR``:

* ``AX = sum over J of ET * COS[g]`` and ``AY = sum over J of ET * SIN[g]``, exact, with ``COS``
  and ``SIN`` the instance's tables (section *Energy sums*) indexed by the global phi.
* ``HX = (-AX + 2^14) >>> 15`` and ``HY = (-AY + 2^14) >>> 15``, 26 bits signed.
* MHT is saturated when a jet of ``J`` is saturated.

MHT therefore covers the 12 listed jets only. A ring with more jets above ``MHT_JET_THR`` than
12 gives the MHT of the 12 leading ones.

Magnitude and phi
~~~~~~~~~~~~~~~~~

Both vectors go through the same vectoring CORDIC, with ``W`` = 27 for MET and 26 for MHT. For
a vector ``(x, y)``:

1. Fold into the first quadrant: ``X_0 = |x| * 2^8``, ``Y_0 = |y| * 2^8``, ``Z_0 = 0``.
2. For ``i`` = 0 to 15: when ``Y_i >= 0``, ``X_(i+1) = X_i + (Y_i >>> i)``,
   ``Y_(i+1) = Y_i - (X_i >>> i)`` and ``Z_(i+1) = Z_i + ATAN[i]``; otherwise
   ``X_(i+1) = X_i - (Y_i >>> i)``, ``Y_(i+1) = Y_i + (X_i >>> i)`` and
   ``Z_(i+1) = Z_i - ATAN[i]``. ``>>>`` shifts right arithmetically, rounding toward minus
   infinity.
3. ``ATAN[i] = round(2^16 * atan(2^-i) / (2 pi))``, which is 8192, 4836, 2555, 1297, 651, 326,
   163, 81, 41, 20, 10, 5, 3, 1, 1 and 0.
4. Magnitude: ``MAG = min(2^W - 1, (X_16 * 39797 + 2^23) >> 24)``, where 39797 is
   ``round(2^16 * K)`` and ``K`` the product of ``1 / sqrt(1 + 2^(-2i))`` over the 16 steps. A
   saturated vector has ``MAG = 2^W - 1``.
5. Unfold, modulo 2^16: ``P = Z_16`` when ``x >= 0`` and ``y >= 0``, ``2^15 - Z_16`` when
   ``x < 0`` and ``y >= 0``, ``2^15 + Z_16`` when ``x < 0`` and ``y < 0``, and ``2^16 - Z_16``
   when ``x >= 0`` and ``y < 0``.
6. Phi: ``PHI = ((P + 8) >> 4) mod 4096``, 12 bits, 2 pi / 4096 per count, counted from the
   positive x axis toward positive y as the global phi is.

Every intermediate value fits ``W + 10`` bits signed. The zero vector gives ``MAG`` = 0 and a
phi that carries no meaning.

The accuracy against the float values of the same vector, ``|v| = sqrt(x^2 + y^2)`` and
``atan2(y, x)``, is:

* ``|MAG - |v|| <= 1 + |v| / 2^16`` counts of 1/32 GeV for every unsaturated vector;
* the phi error is at most 1 count of 2 pi / 4096, modulo the full turn, when ``|v| >= 32``
  (1 GeV).

For MHT the float vector is taken from the same jets with exact cosine and sine and no
rounding, so the tables and the rounding of ``HX`` and ``HY`` add at most
``(sum of the ET of J) / 2^16 + 1`` counts to the magnitude bound. The model's tests measure
both bounds on random and corner vectors.

Conditions
~~~~~~~~~~

Condition ``k`` is *passed* for a crossing when ``COND_CFG[k].ENABLE`` is set and its type
passes. ``THR`` is ``COND_THR[k]``, 32 bits, and each compare is made with the quantity
zero-extended. An object passes the object types when it is listed (its slot is below the
count sent), ``ET >= THR``, ``ETA_LOW <= eta <= ETA_HIGH`` and it has every flag that the
condition requires: ``ISO`` asks for the isolated bit of an e/gamma or tau, and ``HOE`` for the
H/E bit of an e/gamma. ``ISO`` and ``HOE`` are ignored for jets and large-radius jets, and
``HOE`` for taus.

.. list-table::
   :header-rows: 1

   * - Type
     - Passes when
   * - 0 to 3
     - The number of passing objects of the list is at least ``COUNT + 1``.
   * - 4 ET, 5 HT
     - ``SUM_ET >= THR`` or ``SUM_ET`` is saturated, and likewise ``SUM_HT``.
   * - 6 MET, 7 MHT
     - ``MAG >= THR`` or the vector is saturated.
   * - 8 anomaly
     - With ``SCORE`` clear, any used anomaly flag is set. With ``SCORE`` set, the largest
       used score is at least ``THR``.
   * - 9 dijet mass
     - Some pair of jets passes, below.

The dijet type takes every pair ``(a, b)``, ``a < b``, of the first ``min(4, jets sent)`` slots
of the jet list with ``ET >= THR`` for both. The eta window, ``COUNT``, ``ISO`` and ``HOE`` do not
apply to it. With row indices ``ra`` and ``rb`` and global phi
``ga`` and ``gb``, the pair passes when ``|ra - rb| >= MIN_DETA`` and:

* ``CH = COSH[ra] * COSH[rb] - SINH[ra] * SINH[rb]``, exact, 24 fraction bits;
* ``d = |ga - gb|``, and ``96 - d`` when that is above 48;
* ``DIFF = CH - COSD[d] * 2^10``, with ``COSD[d] = round_half_away(2^14 * cos(2 pi d / 96))``
  for ``d`` = 0 to 48, a generated constant table;
* ``DM = min(2^20 - 1, max(0, (DIFF + 2^11) >> 12))``, 20 bits with 12 fraction bits;
* pass when ``ETa * ETb * DM >= COND_MASS * 2^21``.

With ET at 1/32 GeV, ``ETa * ETb * DM / 2^21`` is ``2 ETa ETb (cosh - cos)`` in GeV squared, so
``COND_MASS`` is the mass squared threshold in GeV squared. The only rounding is ``DM``, whose
error is at most ``2^-13`` against ``cosh - cos`` computed from the real values of the
``COSH``, ``SINH`` and ``COSD`` entries. ``COSD`` adds at most ``2^-15`` against the exact
cosine. Rounded tables can make ``cosh - cos`` slightly negative for two jets of one row, and
``DM`` is then 0. The model computes the float mass from the entries' real values and checks the
pass bit wherever the float mass squared is not within that error of the threshold.

Prescales
~~~~~~~~~

Each condition has a prescale counter ``c_k``, cleared by reset and by every menu switch at the
first crossing of the new menu. For a sent crossing in which condition ``k`` passes, with ``P``
its ``PRESCALE``:

* ``P = 0``: the bit after prescale is 0 and ``c_k`` does not move;
* ``P >= 1``: when ``c_k + 1 = P`` the bit after prescale is 1 and ``c_k`` becomes 0, and
  otherwise the bit is 0 and ``c_k`` becomes ``c_k + 1``.

A crossing in which the condition does not pass leaves ``c_k`` alone. The bits after prescale
are therefore the ``P``-th, ``2P``-th and so on of the passing crossings since the switch. The
request of the crossing is the OR of the 32 bits after prescale.

Anomaly summary
~~~~~~~~~~~~~~~

The largest score is the largest anomaly score of the used beats 9, zero when none is used. The
flag is the OR of the anomaly flags of the used beats 0.

Tower preprocessor
------------------

The preprocessor of one phi column turns ADC samples into tower ETs with the structure of the
reference document *Algorithm to RTL: a convolution engine* in one dimension: the sample stream
of each channel, a history of six samples as its line buffer, a window of five samples, the
filter's accumulator, and a boundary table. Section *Tower preprocessor* of *Interface
specification* gives the frames, the order of the rules and the settings. This section gives
the arithmetic of the normal path and of the saturated-pulse rule for one channel and one
decision.

Boundary table of the preprocessor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 20 20 20

   * - Step
     - Layout
     - Type
     - Accumulator
     - Padding and stride
   * - ADC samples
     - 64 channels, 8 per beat, 8 beats per crossing
     - 10-bit unsigned, 1023 saturated
     - none
     - none
   * - Channel history
     - per channel, six samples with their beat errors, one read and one write per crossing
     - 10-bit unsigned
     - none
     - Frames before the lock count as not taken
   * - Filter
     - per channel, 5 taps, three outputs ``f(m-1)``, ``f(m)``, ``f(m+1)`` from 7 samples
     - 6-bit signed coefficients
     - 19-bit signed, exact (``|f| <= 5 x 32 x 1023 < 2^18``)
     - Valid window only (no padding), stride 1 crossing
   * - Amplitude
     - per decision
     - ``f(m) - P`` with a 19-bit signed ``P``
     - 20-bit signed, floored at 0 to 19 bits unsigned
     - none
   * - ET
     - per decision
     - 12-bit gain with 16 fraction bits
     - 31-bit product, rounded once to 8 bits, clipped at 255
     - none
   * - Timing test
     - per peak
     - 12-bit ``TIMING_LIMIT``
     - 28-bit scaled difference against a 31-bit product, exact
     - none

Filter and peak
~~~~~~~~~~~~~~~

With ``s(k)`` the 10-bit sample of crossing ``k`` and ``c_0`` to ``c_4`` the channel's
coefficients as signed integers (-32 to 31),

* ``f(k) = c_0 s(k-2) + c_1 s(k-1) + c_2 s(k) + c_3 s(k+1) + c_4 s(k+2)``, exact in 19 bits
  signed, for ``k = m - 1``, ``m`` and ``m + 1``;
* crossing ``m`` is a **peak** when ``f(m) > f(m-1)`` and ``f(m) >= f(m+1)``. A plateau of equal
  outputs after a rise therefore gives exactly one peak, at its first crossing.

A decision that is not a peak gives ET 0 and timing bit 0.

ET conversion
~~~~~~~~~~~~~

At a peak, with ``P`` the channel's pedestal term (the pedestal times the sum of the
coefficients, written by software), ``G`` its gain and ``Q`` its noise cut:

* ``A = max(0, f(m) - P)``, 19 bits unsigned (``f(m) - P`` is exact in 20 bits signed);
* ``R = floor((A x G + 2^15) / 2^16)``, the product rounded to nearest once, ties up;
* ``ET = 0`` when ``R < Q``, else ``min(R, 255)``.

Timing test
~~~~~~~~~~~

At a peak whose ``ET`` is nonzero and at or above ``TIMING_MIN_ET``, the timing bit is set when

``|f(m+1) - f(m-1)| x 2^8 > TIMING_LIMIT x A``,

both sides exact. In-time pulses give a small difference of the outer outputs, and a pulse
late or early by a fraction of a crossing a larger one, so ``TIMING_LIMIT / 256`` is the largest
ratio of that difference to the amplitude that still counts as in time.

Saturated-pulse rule
~~~~~~~~~~~~~~~~~~~~

A sample of 1023 is saturated, ``sat(k)``. A saturated pulse is assigned by its first
saturated sample ``F`` (``sat(F)`` and not ``sat(F-1)``): to ``F`` when ``s(F-1) >= SAT_HIGH``,
and to ``F + 1`` otherwise, because a sample just below saturation before ``F`` means that the
peak is at ``F``. A decision whose seven samples hold a saturated sample gives ET 255 when

``(sat(m) and not sat(m-1) and s(m-1) >= SAT_HIGH) or (sat(m-1) and not sat(m-2) and s(m-2) < SAT_HIGH)``

and ET 0 otherwise, with timing bit 0 in both cases. One saturated pulse therefore gives one
tower of 255, and none of its crossings runs the normal path.

Standard pulse and settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The targets of the preprocessor are stated for this standard pulse and these settings, which
the model's pulse generator and the test cases use.

* Shape ``g(x)`` of a pulse of amplitude 1 whose crossing is ``k0``: at ``x = k - k0`` = -2 to 4
  it is 0, 0.22, 1, 0.72, 0.38, 0.16 and 0.05, linear between these points and 0 outside.
  A pulse of phase ``phi`` (in crossings, in time at 0) gives ``A g(k - k0 - phi)`` in crossing
  ``k``.
* Sample: ``min(1023, round(pedestal + sum of the pulses + noise))``, at least 0, with a
  pedestal of 50 counts and Gaussian noise of standard deviation 1 count.
* Coefficients 0, 7, 31, 22, 12, so an in-time pulse gives ``f = 52.94 A`` at its crossing and
  37.46 A and 39.6 A at the crossings either side; ``P = 50 x 72 = 3600``.
* One ADC count of amplitude is 0.1 GeV, so the ET in 0.5 GeV counts is ``A / 5``. The
  conversion factor is ``K = 1 / (5 x 52.94)`` and ``GAIN = round(K x 2^16) = 248``.
* ``NOISE_CUT`` = 3, ``SAT_HIGH`` = 200, ``TIMING_LIMIT`` = 64, ``TIMING_MIN_ET`` = 4.

The saturation amplitude, at which an in-time pulse first reaches 1023, is 973 counts.

Float model of the preprocessor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The float model takes the same samples and computes ``f`` and the peak as above (they are
exact), and the float ET of a peak is ``(f(m) - P) x K`` with ``K`` the real conversion factor
from which ``GAIN`` was rounded, floored at 0 and not rounded. It also gives, for every
generated pulse, its true ET ``A / 5`` and its true crossing ``k0 + round(phi)``. The accuracy
targets, for the standard pulse and settings, are:

* every isolated in-time unsaturated pulse whose true ET is above twice ``NOISE_CUT`` gives its
  nonzero ET at its own crossing and ET 0 at the crossings either side;
* every in-time pulse with an amplitude up to 10 times the saturation amplitude whose sample at
  its own crossing is saturated gives 255 at its own crossing and 0 at the crossings either
  side (with noise, a pulse of about the saturation amplitude may stay just below 1023, and is
  then an unsaturated pulse of the first target);
* at every peak whose fixed-point ET is from 1 to 254, that ET is within one count of the
  float ET.

A pulse of crossing ``k0`` is isolated when no other pulse lies in crossings ``k0 - 8`` to
``k0 + 6``, so that no other pulse reaches the samples ``k0 - 4`` to ``k0 + 4`` that the
decisions ``k0 - 1`` to ``k0 + 1`` read (a pulse of crossing ``p`` reaches samples ``p - 2`` to
``p + 4``). The model's accuracy
report prints every miss with its crossing, channel, amplitude, phase and both ETs.
