Implementation
==============

``ery_l1calo`` is synthesized whole at the slow corner and laid out unit by unit. Each unit
of ``rtl/ery_l1calo.sv`` is its own top in layout, with the one constraint file
``syn/ery_l1calo.sdc`` and the one flow configuration ``syn/config.mk``. The e/gamma and tau
instances of ``ery_sort`` and the cone instance of ``ery_win_sum`` are laid out through
wrappers (see Sorter instances). The global stage ``ery_l1global`` is built the same way,
from the same constraint file and flow configuration (see Global stage), and so is the tower
preprocessor ``ery_l1pre`` (see Tower preprocessor). The tools behind each step, and their
versions, are listed in ``tools/README.rst``.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Runs ``synth-l1calo``, ``synth-global`` and ``synth-pre``.
   * - ``make synth-l1calo``
     - Synthesizes the whole block at the slow corner (ASAP7 RVT SS) with ``ERY_USE_MACROS``,
       so the RAM wrappers become ``fakeram7_64x256``, ``fakeram7_256x256`` and
       ``fakeregfile_64x64`` macros. It fails on an error, on a memory over 4,096 bits built
       from registers, or on a clock that the layout estimate misses. It then counts the
       registers of the netlist per unit and fails if their total differs from that of
       synthesis.
   * - ``make synth-global``
     - Synthesizes ``ery_l1global`` whole in the same way, into
       ``build/impl/ery_l1global/synth``.
   * - ``make synth-pre``
     - Synthesizes ``ery_l1pre`` whole in the same way, into ``build/impl/ery_l1pre/synth``.
   * - ``make pnr-<unit>``
     - Synthesizes one unit, runs it from an empty folder through the stock OpenROAD flow to
       a routed, filled layout, times it at both corners and proves the routed netlist equal
       to the RTL of the unit. It then removes the stage databases of the layout (see Disk
       use). ``make pnr-ery_sort_eg``, ``make pnr-ery_sort_tau`` and ``make
       pnr-ery_win_sum_cone`` do the same for the e/gamma and tau sorters and the cone window
       sums, ``make pnr-ery_gl_<unit>`` for the units of the global stage and ``make
       pnr-ery_pre_<unit>`` for those of the preprocessor, with ``make pnr-ery_pre_lane_zero``
       for its lanes.
   * - ``make synth-pre-<unit>``
     - Synthesizes one unit of the preprocessor alone at the slow corner from its file list
       ``rtl/<unit>.f``, into ``build/impl/<unit>/synth``, with no layout, for example ``make
       synth-pre-ery_pre_lane``.
   * - ``make pnr``
     - Runs ``gate-sim``, ``gate-sim-global``, ``gate-sim-pre`` and ``pnr-<unit>`` for every
       unit of the three tops and for the four wrappers, three at a time, then prints the summary table and
       the size of ``build/impl``. It fails if any of them fails.
   * - ``make gate-sim``
     - Synthesizes the block as ``make synth-l1calo`` does, simulates the netlist from an
       unknown state through reset and runs the top-level case ``basic_n3`` on it.
   * - ``make gate-sim-global``
     - Synthesizes the global stage as ``make synth-global`` does, simulates the netlist from
       an unknown state through reset and runs the global case ``gl_basic`` on it.
   * - ``make gate-sim-pre``
     - Synthesizes the preprocessor as ``make synth-pre`` does, simulates the netlist from an
       unknown state through reset and runs the preprocessor case ``pre_basic`` on it.

Build outputs are written to ``build/impl/<top>``. Use ``IMPL_CORES`` to limit the cores of
one run, and ``PNR_UNITS`` to lay out fewer units. To simulate a netlist that ``make synth``
has already written, run ``make -o synth-l1calo gate-sim``, ``make -o synth-global
gate-sim-global`` or ``make -o synth-pre gate-sim-pre``.

Laying out the whole block
~~~~~~~~~~~~~~~~~~~~~~~~~~

From an empty build folder, the whole layout is one command::

    make pnr IMPL_CORES=8

``make pnr`` runs ``PNR_JOBS`` jobs side by side (3 by default) and gives each
``IMPL_CORES / PNR_JOBS`` cores. ``gate-sim``, ``gate-sim-global`` and ``gate-sim-pre``
start first, and then each layout is one job, the units of the block largest first and then
those of the global stage and of the preprocessor. A layout keeps fewer than two cores busy on average, because most
stages of the flow run on one thread. Memory limits the number of jobs. The block synthesis
peaks at 4.6 GB (``make synth-l1calo``), ``make pnr-ery_line_buf`` at 1.0 GB and ``make
pnr-ery_sort_eg`` at 1.9 GB. A linear estimate from the routed cells puts ``ery_seed`` near
4 GB, so three jobs stay well within 20 GB. Note that every
``pnr-<unit>`` deletes ``build/impl/<unit>`` before it starts, so the summary never reads a
result of an earlier run.

The stock flow is started with ``MAKEFLAGS`` cleared. Otherwise its own make joins the job
server of ``make pnr``, runs its stages in parallel, and fails at the floorplan because a
stage does not find the constraint file of the stage before it.

A unit that fails does not stop the others. At the end, ``syn/pnr_summary.py`` prints one
row per top and writes the table to ``build/impl/pnr_summary.txt``. The run fails if any
top has an unrouted net, a router violation, negative setup or hold slack at either corner,
a routed netlist not proved equal to its RTL, or a missing figure, or if a netlist test
fails.

.. list-table::
   :header-rows: 1

   * - Column of the summary
     - Source
   * - Cells, Area um2, Registers
     - Synthesis of the top (``build/impl/<top>/synth/summary.txt``)
   * - Cells routed, WNS / TNS per corner and check, Unrouted, DRC
     - Sign-off of the routed layout (``build/impl/<top>/flow/signoff.out``), judged by
       ``syn/pnr_check.py``
   * - Flow s
     - Time of the stock flow, without synthesis, sign-off and equivalence
   * - Equivalence
     - ``equivalent`` only if the equivalence checker proved the routed netlist equal to
       the RTL

Disk use
~~~~~~~~

The stock flow writes a database of every stage of a top and keeps them all, so a top of
40,000 routed cells holds about 1.5 GB when its layout ends and a large top about 5 GB. Once a
top has passed its layout check and its routed netlist has been proved equal to the RTL,
``make pnr-<unit>`` runs ``syn/pnr_clean.py`` on the folder of the top. It removes these files:

* Every file of ``flow/results/asap7/<top>/base`` except the final netlist, constraints,
  parasitics and GDS (``6_final.v``, ``6_final.sdc``, ``6_final.spef`` and ``6_final.gds``).
* The flow's ``flow/objects`` folder.
* The copies of the netlist, the reference and the synthesis stages that the equivalence
  checker read (``eq/in``).

The cleanup lists each removed path with its size in ``build/impl/<top>/removed.txt`` and
prints the size of the top's folder before and after (``pnr clean: ery_sums held 1,579 MB,
removed 1,423 MB in 38 paths, 157 MB left``). The logs, reports, ``signoff.out``, the synthesis
folder and the verdict of the proof stay, so the summary reads the same files as before, and
the proof can be run again from the kept netlist and synthesis stages. The netlist tests read
only the syntheses of the three whole tops, which the cleanup does not touch.

Every top of ``PNR_TOPS`` is built by the same rule, so a unit added to the list is cleaned
up in the same way. A top that fails at any step stops before the cleanup and keeps every
database for debugging. The cleanup also refuses a top that has no ``signoff.out`` or no
``equivalent`` verdict. To keep the databases of passing tops too, for example to open a
layout in the GUI, add ``PNR_KEEP_DATABASES=1``. At the end, ``make pnr`` prints the size of
the whole folder (``pnr: build/impl holds 613 MB``).

The cleanup was measured by ``make pnr PNR_UNITS="ery_line_buf ery_gl_input ery_sums"
IMPL_CORES=6 PNR_JOBS=3`` on commit 54ddd18, from an empty build folder. The run took 5
minutes, and every top and both netlist tests passed, with the same cell and slack figures
as the Layout and Global layout tables. ``du -s`` of ``build/impl`` and of each folder in it
was sampled every 5 s.
The databases written after the filler cells are placed are the largest, so the size of a
folder follows the core area as well as the routed cells. ``ery_gl_input``, whose die is sized
for its pins, holds two thirds as much as ``ery_sums`` with less than a quarter of its cells.

.. list-table::
   :header-rows: 1

   * - Top (``make pnr PNR_UNITS=...``)
     - Routed cells
     - Peak
     - After cleanup
   * - ``ery_line_buf``
     - 44,413
     - 1,387 MB
     - 110 MB
   * - ``ery_gl_input``
     - 8,658
     - 1,057 MB
     - 69 MB
   * - ``ery_sums``
     - 37,866
     - 1,602 MB
     - 157 MB

The peak of a top is the larger of its largest sample and the size that the cleanup prints
before it removes anything. Either can be the larger, because the samples can miss the last
seconds before the cleanup, and some files of the layout are gone by the time the proof ends.
The two whole-top syntheses of the netlist tests hold 198 MB (block) and 79 MB (global stage).
The largest sample of ``build/impl`` was 1,859 MB, taken while ``ery_sums`` was at its own
peak, and the folder held 613 MB at the end.

A large top was measured alone by ``make pnr-ery_seed IMPL_CORES=2`` on the same commit, with
the same sampling. ``ery_seed`` (140,388 routed cells) passed, with the same cell and slack
figures as the Layout table. Its folder peaked at 5,500 MB, and 676 MB were left after the
cleanup, of which the GDS takes 270 MB and the parasitics 223 MB.

The whole ``make pnr`` over the 29 tops of the three blocks, with the cleanup, was then run as
one command on commit f04323a (``PNR_JOBS=3`` on 8 cores, from an empty build folder), with
``du -s`` of ``build/impl`` and the free space of the disk sampled every 30 s. Every top and
the three netlist tests passed in 2,065 s. ``build/impl`` peaked at 18,081 MB, taken while
three of the large block units were in flight, the least free space of the disk during the run
was 39,185 MB, and the folder held 8,776 MB at the end. One machine's free disk of 20 GB is
therefore enough for the whole run. The ``make pnr`` of commit 04b581f, with ``du -s`` of
``build/impl`` sampled every 60 s, peaked at 11,934 MB and ended at 8,953 MB, and every top
passed. The ``make pnr`` of commit 33b029b was not sampled, and its ``build/impl`` held 8,972 MB
at the end.

Sorter instances
~~~~~~~~~~~~~~~~

``ery_sort`` is instantiated twice, for jets (``K = JET_SORT_K``, 16, ``ITEM_W = JET_W``) and
for e/gamma (``K = EG_SORT_K``, 8, ``ITEM_W = EG_W``). Its ports are interfaces, and when the
module is the top they take the defaults of ``ery_cand_if`` and ``ery_sorted_if``, which are
the jet widths. ``make pnr-ery_sort`` therefore lays out the jet instance.

The e/gamma instance is laid out as ``ery_sort_eg`` (``syn/top/ery_sort_eg.sv``, file list
``syn/top/ery_sort_eg.f``). This wrapper builds both interfaces with the e/gamma parameters,
instantiates ``ery_sort`` as ``u_sort`` with the same parameters, and brings the interface
signals out as flat ports. It is a layout top only and is not part of the block. ``make
lint`` reads it with the unit builds.

.. list-table::
   :header-rows: 1

   * - Port of ``ery_sort_eg``
     - Direction
     - Width
     - Interface signal
   * - ``clk``, ``rst_n``
     - input
     - 1
     - ``clk``, ``rst_n`` of ``ery_sort``
   * - ``cand_sb``
     - input
     - ``sideband_t``
     - ``cand.sb``
   * - ``cand_key``
     - input
     - ``POSITIONS`` x ``KEY_W``
     - ``cand.key``
   * - ``cand_item``
     - input
     - ``POSITIONS`` x ``EG_W``
     - ``cand.item``
   * - ``sorted_sb``
     - output
     - ``sideband_t``
     - ``sorted.sb``
   * - ``sorted_key``
     - output
     - ``EG_SORT_K`` x ``KEY_W``
     - ``sorted.key``
   * - ``sorted_item``
     - output
     - ``EG_SORT_K`` x ``EG_W``
     - ``sorted.item``

The tau instance (``K = TAU_SORT_K``, 4, ``ITEM_W = TAU_W``) is laid out the same way as
``ery_sort_tau`` (``syn/top/ery_sort_tau.sv``), with the ports of ``ery_sort_eg`` and the tau
widths.

Tau path
~~~~~~~~

``ery_tau`` reads the neighbourhood of ``ery_line_buf``, the cone sums of a second
``ery_win_sum`` instance (``u_cone_sum``, parameter ``CONE`` set, so its window size is the
cone field of the menu) and the per-row density that ``ery_pileup`` publishes on
``ery_rho_if``. The cone sums of a group arrive two cycles after its neighbourhood, and the
density of a group one cycle after it. The unit takes ``TAU_DEPTH`` = 6 stages:

1. Tower ET of the six rows around the centre rows.
2. The compares of the 3 x 3 tie rule, the full-row flags and the exact 3 x 3 tau ET, a
   carry-save tree and one add.
3. The seed with the full-row rule of instance 0, and the ring pileup of each centre row, one
   carry-save tree of the weighted densities and the rounding constant, then one add. The row
   weights (``N_c - 3`` on the core rows, ``N_c`` on the other cone rows) are decoded from the
   menu a stage earlier, to keep the decoder off this path. The tie rule allows at most one
   seed in each 2 x 2 quad of positions (rows ``2q`` and ``2q + 1`` of the group, core phi
   ``2p`` and ``2p + 1``), so this stage also selects one candidate per quad. From here on the
   unit carries 16 quads, each with the corner of its seed, the seed flag, the tau ET, the
   saturation and the cone sum of that position. The bound checker asserts that no quad holds
   more than one seed.
4. The tau threshold, the cone sum less the tau ET, the product of the cut and the tau ET (16
   multiplies, one per quad), and the ring pileup of the row of the candidate.
5. The isolation, less the ring pileup, and the cut limit shifted right by ``s``. For
   integers, ``I x 2^s <= L`` holds exactly when ``I <= floor(L / 2^s)``, so the shift leaves
   the compare.
6. The isolation compare and the isolated-only bit, registered per quad. The items and sort
   keys are spread from these registers to the 64 position slots of ``cand`` without a further
   register, as in ``ery_seed``.

The tau list leaves its sorter ``TAU_LIST_WAIT`` =
``SEED_DEPTH + OLR_DEPTH - TAU_DEPTH + FRAME_WAIT`` = 31 cycles before the frame builder takes
the objects of its crossing. A list comes every 10 cycles, so up to four lists wait.
The tagged hold ``rtl/ery_ro_hold.sv`` keeps them in ``TAU_HOLD_DEPTH`` = 8 entries of the
list items, each tagged with its crossing sequence number and a valid flag, written in arrival order. The
frame builder takes the waiting entry whose tag is its crossing, the oldest if two match. From
reset the entry is the one that the low bits of the sequence number give, but a resync
restarts the sequence while lists of older crossings still wait, and indexing by the sequence
number would then overwrite one of them. The readout checker asserts that the list placed in
each frame carries the frame's crossing and that no list is overwritten before it is taken.

Large-radius jets
~~~~~~~~~~~~~~~~~

``ery_lrjet`` reads the 12 jets that ``ery_olr`` sends and presents the 12 local entries
``LRJET_DEPTH`` = 6 cycles after them, for ``ery_lrmerge``. The unit is a feed-forward pipeline
with no state across crossings other than its menu copies, so a crossing that follows the last
one by fewer than 10 cycles after a resync still gets its own entries. Its stages are:

1. The 12 jets and the absolute eta and phi differences of the 66 pairs.
2. The subjet and seed-candidate compares, the reads of ``LRJ_DETA2`` and ``DPHI2`` for every
   pair, and, with merging on, the mark of every pair beyond the 8-column reach.
3. The 9-bit distance of each pair and its compare with the cut.
4. The greedy chain of seeds in rank order, 12 steps of an AND-OR in one stage.
5. The membership of each subjet (the seed of lowest index that reaches it), the subjets that
   join no seed, and, per seed, a carry-save tree of the 12 masked jet ETs
   (``rtl/ery_wsum_csa.sv``).
6. The carry-propagate add of each sum, the subjet counts and the saturation, formed into the
   entries.

The unit keeps its own copy of every menu field it uses and loads it from the shadow menu one
cycle before the marker reaches the stage that uses it: the tables, the two jet thresholds and
the merge bit at stage 2 and the cut at stage 3. It never uses the ``DPHI2`` copy of
``ery_olr``, which loads the table of the next crossing about a cycle before ``ery_lrjet``
computes the distances of the last crossing of the old menu.

The list of large-radius jets reaches the readout from ``ery_lrmerge`` 17 cycles after the
objects, so the objects and the sums of the crossing wait ``FRAME_WAIT`` = 9 cycles in
``rtl/ery_ro_wait.sv``, a store of two crossings each, and the frame builder selects beat 8 in
the cycle after the list arrives. The frame builder keeps the large-radius count with the
other counts, clears its held list and absent sides when the delayed objects of a new crossing
arrive, and holds the list that arrives before beat 8 with the slots past the count cleared.

Anomaly score in the readout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The score of a crossing leaves ``ery_anomaly`` ``ANOMALY_WAIT`` =
``LINE_BUF_DEPTH + SEED_DEPTH + SORT_DEPTH + OLR_DEPTH + FRAME_WAIT - ANOMALY_DEPTH`` = 39
cycles before the frame builder takes the objects of its crossing. A second instance of the
tagged hold, ``u_score_hold``, keeps the scores in ``ANOMALY_HOLD_DEPTH`` = 8 entries of the
18-bit ``anomaly_t``, found by tag in the same way as the tau lists. The frame builder latches
the entry with the objects and places it in beat 9 bits 81:64 and its flag in beat 0 bit 58.
When no entry carries the frame's crossing, it sends zeros there and sets beat 0 bit 59.
``ANOMALY_COUNT`` counts bit 80 as beat 9 leaves, as the merge counters count bits 96 and 97.

The hold refuses to elaborate unless its depth is a power of two and exceeds the results in
flight, ``WAIT / XING_CYCLES + 1``, which is 4 for the tau lists and 4 for the scores. In
normal traffic the score hold therefore never has more than 4 entries waiting. A score whose
frame never comes (a crossing cut by a resync, or a score of another tag) stays valid until the
write pointer comes round to it eight scores later. By then its frame is long past, so it is
only overwritten.

.. list-table:: Readout checks of the score
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_score_found``, ``a_score_crossing``, ``a_score_taken``
     - A frame finds a score exactly when one of its crossing waits, and takes the oldest
       one, with the frame's own tag.
   * - ``a_score_once``
     - Each cycle stores at most one score and takes at most one.
   * - ``a_score_kept``
     - No waiting score is overwritten within ``ANOMALY_WAIT`` cycles of its store.
   * - ``a_score_header``, ``a_score_monitor``
     - Beat 0 bits 58 and 59 and beat 9 bits 81:64 match the score that the frame took.
   * - ``a_anomaly_count``
     - ``ANOMALY_COUNT`` matches the checker's own count of beat 9 bit 80.

The register file reaches the weight RAM in the same way as the delta-eta table, through
``ery_ram_access_if`` with the row and word widths of the weight RAM. Because APB carries one
transfer at a time, both RAMs are driven from one set of request registers, with a ``req`` for
each. The decode raises ``req`` in the cycle after the setup phase and answers the transfer in
the cycle after ``ack``. A write whose bank is the active bank, or the bank of the shadow
``ANOMALY_CFG`` while a switch is armed or in flight, is refused in the setup phase and never
reaches the unit. The ``ANOMALY_BIAS`` window starts at 0x0A60, which is not a multiple
of its 64-byte span, so it is decoded from the offset ``paddr - 0x0A60`` and indexed by bits
5:2 of that offset. Every other window is decoded from the high address bits.

Out-of-time rejection
~~~~~~~~~~~~~~~~~~~~~

The alignment buffer of each link is a ``fakeregfile_64x64`` macro that holds payload words
only, so each lane keeps the 32 timing bits of its headers in a side array of ``SLOTS`` x 32
registers beside the slot tags. A lane holds the bits of the header it is checking until the
frame ends and writes them into the frame's slot in the cycle that marks the slot good and
sets its tag, after a good frame or a lock attempt that passes. The side array has no reset,
because its bits leave the lane only while the slot's good flag is set. At the read start the
read side copies the 32 bits of every link from the slot being read, and each row group drives
four of them per link in the cycle of its towers, with zeros for a bad link. The side arrays
take 6,144 registers, the header holds 768, the read-side copy 768 and the registered timing
bits of the raw stream 96.

``ery_tower_cal`` carries the timing bit of every tower through its gain and exact stages,
cleared by the same hot mask, bad link and idle kill as the tower, so a masked tower is never
flagged. The last stage compares ``e_EM + e_HAD`` with ``32 * OOT_THR`` through one carry-save
level and one add, beside the pileup compare and with the same function, and the mode then
picks the rejected towers. A rejected tower leaves as a zero tower whose ``below`` flag is
``PU_THR > 0``. The flag, the decision and the ET before rejection of the 64 core towers are
registered with the calibrated beat. In the next cycle carry-save trees of 64 operands reduce
them to a registered sum and carry, and one add in the cycle after that gives the group counts
on ``ery_oot_if``, ``OOT_COUNT_DEPTH`` = 2 cycles after the beat. The latency does not change.

``ery_sums`` adds the group counts into a running total of the crossing. The next crossing's
group 0 arrives three cycles after the last group, so the last group writes its total straight
into one of eight slots with a write pointer of its own. The output register reads the slot with
the pointer that already selects the sideband, so the counts leave in the same cycle as the sums
of their crossing.

The frame builder holds the counts with the sums, so beat 9 is selected exactly as beat 6 is.
``OOT_REJECTED`` takes the rejected count from beat 9 as it leaves on ``trig_data``, so a frame
cut short before its last beat adds nothing. The counter adds up to 1,023 in one cycle and
saturates on the carry of a 33-bit sum, and a ``COUNTER_CLEAR`` in the same cycle wins. The
timing bits of the spy are kept in 768 registers, 96 for each row group, and not in the group
RAM. A ``SPY_TIMING`` word gathers one bit from every group, so the RAM would need eight reads
for one word, and its register-file macros have no write mask to hold the bits by column. The
column is selected in the cycle the RAM is read, so timing words take the same wait states as
tower words.

Jet merging
~~~~~~~~~~~

``ery_lrmerge`` reads the objects of a crossing in cycle 0 and the 12 local entries of
``ery_lrjet`` in cycle ``LRJET_DEPTH`` = 6, and presents the list of large-radius jets and the
absent sides in cycle 17. Each boundary is resolved by its own ``ery_lrmerge_side``, which
compares the own jets of its half with the neighbour's jet word, takes or refuses the side and
runs the boundary rule. The unit then adds the pieces merged into each kept seed. Like
``ery_lrjet`` it is a feed-forward pipeline, so crossings closer than 10 cycles after a resync
keep their own lists. The registers of each stage hold, by the cycle after the objects:

1. The jet words on both output ports.
2. The own jets of each half and the neighbour's jet word in the input flops.
3. For the 144 pairs of each boundary, the phi distance across it, the reach of 8 columns, the
   eta difference and the ring order. The ring order is one compare of ET, inverted eta and a
   bit that is set when the other side's global phi is lower, which it is at the low boundary
   except on instance 0 and at the high boundary only on instance 5.
4. The reads of ``LRJ_DETA2`` and ``DPHI2``.
5. The 9-bit distance compared with the cut. Each pair is kept as two bits, near with the other
   side first and near with the own side first, until stage 13.
6. The pair bits only. The entries of ``ery_lrjet`` arrive in this cycle.
7. The piece words on both output ports, and the entries.
8. The neighbour's piece word in the input flops.
9. The decision to take each side, the seeds of both sides, and the other side's pieces, which
   are zero when the side is absent.
10. Rounds 1 to 6 of the boundary rule. Each round computes every seed of both sides from the
    other side's previous round, starting from the seeds themselves. A chain of seeds that block
    each other alternates sides and holds at most 24 seeds, so 24 rounds give the result of
    taking the seeds in ring order.
11. Rounds 7 to 12.
12. Rounds 13 to 18.
13. Rounds 19 to 24, which give the kept seeds of both sides.
14. The first near kept own seed of every piece left on the other side, and per own seed a
    carry-save tree of its own sum and the 12 masked sums of the other side, likewise for the
    counts, with the saturation folded.
15. The carry-propagate adds, and the counts clipped at 15.
16. The threshold, the rounding and clip to 17 bits, and the 66 compares of the sums.
17. The rank of each candidate, the best four and the absent sides.

The menu copies load one cycle before the marker reaches the stage that uses them: the tables
at stage 4, the cut at stage 5, ``LRJ_MERGE`` at stage 9 and the large-radius threshold at
stage 16. The jet words leave one cycle after the objects, so the check word of a marked
crossing is taken from the shadow menu in the marker's own cycle and kept as a copy. The shadow
menu cannot change while a switch is in flight, so it is the copy of the same menu. The check
word is linear in the 338 menu bits, so each of its 16 bits is one balanced XOR tree over the
bits that enter it. Written as the bit-serial CRC it missed the clock by 1.3 ns in synthesis.

A crossing that starts 1 to 6 cycles after the last one, which can only happen after a
resync, would send its jet word before or in the cycle of the older crossing's piece word. Its
jet word is withheld, the older crossing's piece word is sent, and both neighbours see the
newer crossing's side as absent.

Alone, ``ery_lrmerge`` has 26,710 registers and 150,585 cells after synthesis, and the routed
unit meets the clock by 802 ps at the slow corner (``make pnr-ery_lrmerge``). Most of the
registers hold the pair bits and the other side's pieces until the rule is resolved. The
latest path runs from the kept seeds through the merge selection into the carry-save trees.

Anomaly score unit
~~~~~~~~~~~~~~~~~~

``ery_anomaly`` sits beside ``ery_sums`` on the calibrated stream. It sums the core towers of
each row group into four regions, multiplies them with one row of the weight RAM, and adds the
products into 16 accumulators. After the last group of a crossing it runs the hidden layer, the
output layer and the threshold, and presents the score ``ANOMALY_DEPTH`` = 16 cycles after
that group was on ``cal``. The readout holds the score for ``ANOMALY_WAIT`` cycles, until the
objects of its crossing reach the frame builder.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cal``
     - in
     - Row groups of the calibrated stream. Only core columns 4 to 19 are read, with tower ET
       ``em + had`` and the saturation bit ``sat``.
   * - ``menu``
     - in
     - The shadow menu, copied as the marker passes (see below).
   * - ``weight_access``
     - in, out
     - Register-file access to the weight RAM, and the bank the network reads.
   * - ``score``
     - out
     - The sideband and ``anomaly_t`` result of one crossing, valid for one cycle.

The unit takes its timing from the valid bits and group numbers of the stream, never from the
crossing phase. Groups 0 to 7 of a crossing arrive in 8 consecutive cycles. Crossings are
normally 10 cycles apart, but after a resync a crossing can start 2 cycles after the last group
of the one before. Every crossing that brings all its groups gets exactly one score. Its
sideband is that of group 7 with ``valid`` set, and ``menu_switch`` set when the crossing is
the first of a new menu. The sideband and result are zero in every other cycle. A crossing cut
short before its group 7 gets no score.

Pipeline
^^^^^^^^

The first five stages run once per row group. The cycle is counted from the group on ``cal``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - What it does
   * - 1
     - 1
     - Tower ET and saturation of the 64 core towers.
   * - 2
     - 2
     - For each region, a carry-save tree of its 16 towers and the rounding half (8), then
       one add. The RAM reads the weight row ``{bank, group}``.
   * - 3
     - 3
     - The region value, the sum shifted by 4 and clipped at 1023, or 1023 when a tower is
       saturated. The weight row leaves the RAM.
   * - 4
     - 4
     - The 64 products of a 10-bit region value and an 8-bit signed weight.
   * - 5
     - 5
     - For each hidden unit, a carry-save tree of the accumulator and its four products, then
       one add.

The remaining stages run once per crossing. The cycle is counted from group 7 on ``cal``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - What it does
   * - 6
     - 6
     - ReLU of each accumulator, plus the rounding half of ``s1``.
   * - 7
     - 7
     - Shift right by ``s1`` and clip at 255.
   * - 8
     - 8
     - The 16 products of a hidden value and its signed output weight.
   * - 9
     - 9
     - A carry-save tree of the 16 products and the offset.
   * - 10
     - 10
     - One add, which gives ``z`` in 21 bits.
   * - 11
     - 11
     - ReLU of ``z``, plus the rounding half of ``s2``.
   * - 12
     - 12
     - Shift right by ``s2`` and clip at 65535.
   * - 13
     - 13
     - The compare with the threshold, and zero for a crossing with ``ENABLE`` clear.
   * - 14 to 16
     - 14 to 16
     - Delay registers, then the output register with the sideband of the crossing.

Each accumulator is loaded with its bias when group 0 is in stage 3, a cycle before its first
products arrive, so the wide select between bias and sum stays behind the adder. The last sum
of a crossing is read in the cycle after group 7, which comes before the next preload, because
two crossings are at least one idle cycle apart. The sidebands of group 7 wait in four slots
written in arrival order, and are read with the result. At most two crossings are in flight
after their last group.

Menu copies
^^^^^^^^^^^

The marker is group 0 of a crossing with ``menu_switch`` set. The unit keeps a copy of every
anomaly field it uses, and loads each copy from the shadow menu as the marker reaches the
stage before the one that reads it. The fields read after the last group are loaded as group 7
of the marked crossing reaches that stage. The shadow menu cannot change while a switch is in
flight, so every crossing is computed with one menu.

.. list-table::
   :header-rows: 1

   * - Copy
     - Loaded when the marked crossing is at
     - Read in
   * - ``ENABLE``, bank
     - Stage 1, group 0
     - Stage 2, every group
   * - Biases
     - Stage 2, group 0
     - The preload of stage 5
   * - ``s1``
     - Stage 4, group 7
     - Stages 6 and 7
   * - Output weights
     - Stage 6
     - Stage 8
   * - Offset
     - Stage 7
     - Stage 9
   * - ``s2``
     - Stage 9
     - Stages 11 and 12
   * - Threshold
     - Stage 11
     - Stage 13

A crossing with ``ENABLE`` clear reads no weight row, and its result is all zero.

Weight RAM
^^^^^^^^^^

The weights are held in one single-port RAM of ``ANOMALY_RAM_WORDS`` = 16 rows of
``ANOMALY_RAM_W`` = 512 bits behind ``rtl/ery_ram_1p.sv``, addressed by ``{bank, group}``.
Bits ``128 m + 8 j + 7`` to ``128 m + 8 j`` of row ``g`` hold ``W[j][4 g + m]``, the layout of
``ANOMALY_W`` in the interface specification. For layout, the wrapper maps the RAM to two
``fakeram7_64x256`` macros side by side, with the address bits above bit 3 tied to zero.

The network reads one row per group of an enabled crossing, in stage 2. The read strobe is a
register set from the valid bit of stage 1, so the access logic knows a cycle ahead which
cycles are taken. A resync that starts a crossing less than 10 cycles after the last therefore
still puts no access on a network read.

The register file follows the protocol of the delta-eta table of ``ery_olr``, and both RAMs
are built by the same module, ``rtl/ery_ram_shared.sv``. It holds the RAM, the select between
the owner's address and the request's, and the read-modify-write access of
``rtl/ery_ram_rmw.sv``. Its ``owner_read`` input is the network's read strobe here and the
matrix's row read in ``ery_olr``. A request holds
``req`` until ``ack``, which is high for one cycle. Every access first reads its row, in a cycle
without a network read. No access reads or writes the RAM while ``rst_n`` is low. In the block the
register file's request is cleared by the same reset, so no access survives a reset. At the
ports of ``ery_ram_rmw`` alone, a request held through a reset starts its row read after it. A read returns word ``word`` of the
row in ``rdata`` with ``ack``. A write merges ``wdata`` into the row under the byte strobes
``wstrb`` and writes the whole row back, in the next cycle without a network read, so a
crossing never sees a partly written row. With 8 read cycles per crossing and at least 2 idle cycles between crossings, an access
is acknowledged within 20 cycles of its request, inside the 24 the interface allows. The unit
reports the bank of the read copy on ``active_bank``, and the register file refuses writes to
it.

Checks and cover points
^^^^^^^^^^^^^^^^^^^^^^^

``rtl/chk/ery_anomaly_chk.sv`` is bound to the unit. It keeps its own copy of the weight rows
as the RAM is written, computes the score of every crossing from ``cal`` with the
menu of its marker, and asserts the result, the sideband and the exact timing of each score.
It also asserts that the network reads a row for exactly the groups of enabled crossings, that
every weight such a crossing reads was written since the start of the run, that
``active_bank`` follows the checker's own model of the read copy's bank, that no write goes to
that bank, and that each menu copy takes the shadow field as the marker passes and holds it
until the next marker.

``rtl/chk/ery_ram_rmw_chk.sv`` is bound to every instance of the access module, so it checks
the delta-eta table and the weight RAM alike. It asserts that the access neither reads nor
writes the RAM in a cycle the owner reads, that it never reads and writes in one cycle, that it
writes only for a write request, that the request holds until ``ack``, and that ``ack`` comes
within 24 wait states, only with a request and for one cycle. It asserts that the access neither
reads nor writes the RAM in any cycle of a reset, and acknowledges nothing from the second cycle
of a reset on.

``rtl/chk/ery_ram_written_chk.sv`` copies every row that the RAM writes and marks every byte
that a write request sets since the start of the run, per bank and row. It takes them from the
RAM's own enable, write enable, address and row, so a write cut before its row write does not
count. It asserts that each row written holds the copy merged with the request's word. The anomaly checker and the overlap-removal checker
each instantiate it for their RAM, judge crossings against its copy and assert that a
crossing reads only written bytes. It is not reset, because the RAM keeps its words across a
reset. The overlap-removal checker
also asserts that no write reaches the bank of its active menu, so the unit testbench fills
bank 1 and selects it before it fills bank 0.

``dv/coverage/cover_anomaly.sv`` holds the unit's cover points, which ``doc/coverage.rst``
lists.

Preprocessor lane
~~~~~~~~~~~~~~~~~

Each of the eight ``ery_pre_lane`` instances of ``ery_l1pre`` serves the channels ``8b + LANE``
of beats ``b`` = 0 to 7. It keeps the history of its eight channels in registers, six samples
with their beat errors each, and reads and shifts one channel per beat. The results of a beat
leave ``PRE_LANE_DEPTH`` = 7 cycles after the beat, and each stage holds one carry-propagate
add, one compare level with its select, or one carry-save tree. Cycles are counted from the
beat on the beat interface.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - Reads the channel's history and settings and shifts the new sample in. The window of
       seven samples, the channel's settings and ``SAT_HIGH``, ``TIMING_LIMIT`` and
       ``TIMING_MIN_ET`` are registered together.
   * - 1
     - Reduces each of the three filter outputs less the pedestal term to carry-save form
       (``ery_pre_taps``: 30 partial-product rows, the pedestal and one correction row). The
       saturated-pulse rule, the bad flag and the mask are taken beside it.
   * - 2
     - Adds the carry-save pairs.
   * - 3
     - Compares for the peak, floors the amplitude at zero and forms the outer difference
       (``ery_pre_peak``).
   * - 4
     - Reduces the gain product with the rounding half, and ``TIMING_LIMIT`` times the
       amplitude, to carry-save form (``ery_pre_product``).
   * - 5
     - Adds both pairs, which gives the rounded ET before the cut.
   * - 6
     - Applies the noise cut, the clip, ``TIMING_MIN_ET`` and the timing test, then the mask
       and the saturated-pulse rule. The results are registered, and zero between beats.

The pedestal term is subtracted in all three trees, so the peak compare and the outer
difference see the same offset on every output and the amplitude needs no further add.

Synthesized alone (``make synth-pre-ery_pre_lane``, lane 0), the lane has 7,549 cells, 1,287 of
them registers, and meets the 2.5 ns clock at the slow corner with 688.8 ps of ideal-clock
slack and 683 ps by the layout estimate. The latest path is the add of ``TIMING_LIMIT`` times
the amplitude in cycle 5. Its layout is given under Preprocessor layout.

APB port
~~~~~~~~

Both register files serve the APB4 bus through one port unit, ``rtl/ery_apb_port.sv``:
``ery_ro_regfile`` in ``ery_readout`` and ``ery_gl_regs`` in the global stage. The port
handles the transfer phases, the byte-strobe rule, the wait states and the response, and each
register file keeps its own register map. The two are joined by the interface
``rtl/ery_apb_req_if.sv``, with modport ``port`` on the port side and ``regs`` on the register
file's.

.. list-table::
   :header-rows: 1

   * - Signal
     - Driven by
     - Meaning
   * - ``setup``
     - Port
     - Setup phase of a transfer.
   * - ``accept``
     - Port
     - Setup phase of a transfer that is not refused.
   * - ``write``, ``addr``, ``wdata``, ``strb``
     - Port
     - ``pwrite``, the byte address with bits 1:0 cleared, ``pwdata`` and ``pstrb``.
   * - ``commit``
     - Port
     - Access phase of an accepted register write. The register file writes in this cycle.
   * - ``refused``
     - Register file
     - The map refuses the transfer of this setup phase.
   * - ``byte_writes``
     - Register file
     - The address takes byte strobes. A write elsewhere with ``pstrb`` other than
       ``4'b1111`` is refused by the port.
   * - ``rdata``
     - Register file
     - Read value in the setup phase.
   * - ``hold``
     - Register file
     - The transfer waits in its access phase until ``done``.
   * - ``done``, ``done_rdata``
     - Register file
     - Ends a held transfer. ``pready`` rises in the next cycle with ``done_rdata`` on
       ``prdata``.

``pready``, ``pslverr`` and ``prdata`` are registers of the port. A register transfer is
answered in the cycle after its setup phase, so it takes no wait state. A refused transfer
gets ``pslverr`` and reads zero, and ``commit`` stays low for it, so it changes nothing. The
readout register file holds delta-eta table, weight RAM and spy reads with ``hold``. It starts
the RAM request or the spy read on ``accept`` and raises ``done`` when the RAM acknowledges or
the spy data arrive. The global register file has no held transfer, and it ties ``hold``,
``done`` and ``byte_writes`` low.

To give another unit a register file, you instantiate ``ery_apb_port`` and an
``ery_apb_req_if`` in it, decode ``addr`` into ``refused`` and ``rdata`` in the setup phase,
and write the registers on ``commit``. A command that needs the data of the setup phase is
taken on ``accept`` and issued on ``commit``, as ``CTRL`` is. The port is laid out inside
``ery_readout`` and ``ery_gl_regs``, which read it from their file lists.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2,500 ps (400 MHz)
   * - Clock uncertainty
     - 50 ps setup, 20 ps hold
   * - Input delay, every input but ``clk``
     - 500 ps maximum, 50 ps minimum
   * - Output delay, every output
     - 500 ps maximum, -20 ps minimum
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2 fF

The port delays count from the clock at the registers of the neighbouring unit. In
``syn/ery_l1calo.sdc`` they are given on the virtual clock ``clk_io``, which has the period
of ``clk`` and no latency. That is exact while the clocks are ideal, in synthesis and
placement. From the clock tree step on, ``syn/pre_cts.tcl`` gives the same delays on ``clk``
with a reference pin, so that they count from the arrival of the clock tree at one register.
The timer takes that arrival at each corner separately (about 350 ps at the slow corner and
210 ps at the fast one in ``ery_line_buf``, ``make pnr-ery_line_buf``). A virtual clock carries one latency for all
corners, so the fast corner would be timed against the slow arrival and every short output
path would miss hold. The reference is the clock pin of the register on ``clk`` that comes
first by name. Its arrival differs from that of the other registers only by the skew of the
tree, which hold repair covers.

Every timing exception is listed here with its reason.

.. list-table::
   :header-rows: 1

   * - Exception
     - Where
     - Reason
   * - False path from ``rst_n``, up to placement
     - ``syn/ery_l1calo.sdc``, lifted by ``syn/pre_cts.tcl``
     - The reset reaches the data pins of every register as one unbuffered net until
       placement builds its buffer tree, so its delay before that means nothing. From the
       clock tree step on, the reset is timed, repaired and signed off like every other
       input.

Floorplan
---------

The units have thousands of port bits for little logic (``ery_line_buf`` has 10,854), so
``syn/die_size.py`` sizes each square die for whichever needs more room: the standard cells
at 45 % utilization plus the macros, or the pins at two routing tracks each. Macros get a
2 um halo. The flow reads ``syn/config.mk`` again in each of its nested makes, so the boxes
are sized once per run and kept in ``die_boxes.txt`` of the flow folder. Sizing them each
time had added about 90 s to ``make pnr-ery_line_buf`` (314 s against 227 s of flow time,
with the same layout).

Results
-------

Synthesis
~~~~~~~~~

``make synth`` passes. Every RAM of the block maps to a macro, so no memory is built
from registers. The first column is the block before the pipeline registers were narrowed,
the second the first release after it, the third the block with the tau path, the fourth the
block with large-radius jets, the fifth the block with out-of-time rejection, the sixth the
block with jet merging and the seventh the block with the anomaly score, all measured by
``make synth`` (the third and the fifth to seventh by the synthesis step of ``make gate-sim``,
which runs ``make synth``). The column of release 2.1 comes from the synthesis steps
``synth-l1calo`` and ``synth-global`` of the one ``make pnr`` of the release, on commit
9a2d7f6, which are the two targets of ``make synth``. For release 2.2 the synthesis step of the
one ``make pnr`` on commit f04323a (see Layout) gave 966,924 cells, 151,767 registers,
163,931 um2 and a worst setup slack of +2 ps by the layout estimate, on a path from the tower ET
of ``ery_tau`` into the seed compare of ``ery_seed``. For release 2.3 the synthesis step of the
one ``make pnr`` on commit 04b581f gave 989,167 cells, 155,093 registers, 167,168 um2 and +2 ps
by the layout estimate on the same path (-242 ps with an ideal clock and unbuffered nets). For
release 2.4 the synthesis step of the one ``make pnr`` on commit 33b029b gave 992,505 cells,
155,869 registers, 167,822 um2 and +28 ps by the layout estimate, on a path from a sideband
register of ``ery_seed`` into the window sums of ``ery_win_sum`` (-203 ps with an ideal clock
and unbuffered nets).

.. list-table::
   :header-rows: 1

   * - Figure (``make synth``)
     - Before
     - Without taus
     - With taus
     - With large-radius jets
     - With out-of-time rejection
     - With jet merging
     - With the anomaly score
     - Release 2.0
     - Release 2.1
   * - Cells
     - 751,762
     - 581,007
     - 697,937
     - 748,031
     - 790,157
     - 933,456
     - 966,669
     - 966,092
     - 965,430
   * - Registers
     - 163,680
     - 85,107
     - 101,943
     - 108,536
     - 119,406
     - 147,222
     - 151,766
     - 151,808
     - 151,766
   * - Area
     - 132,389 um2
     - 103,962 um2
     - 120,852 um2
     - 127,937 um2
     - 134,325 um2
     - 156,329 um2
     - 163,917 um2
     - 163,894 um2
     - 163,805 um2
   * - Macros
     - 52 ``fakeregfile_64x64``, 3 ``fakeram7_256x256``, 1 ``fakeram7_64x256``
     - The same
     - The same
     - The same
     - The same
     - The same
     - 52 ``fakeregfile_64x64``, 3 ``fakeram7_256x256``, 3 ``fakeram7_64x256``
     - The same
     - The same
   * - Worst setup slack, layout estimate
     - 3 ps
     - 20 ps
     - 10 ps
     - 6 ps
     - 4 ps
     - 5 ps
     - 19 ps
     - 8 ps
     - 5 ps
   * - Worst setup slack, ideal clock and unbuffered nets
     - -310 ps (total -107,097 ps)
     - -148 ps (total -1,351 ps)
     - -149 ps (total -5,701 ps)
     - -245 ps (total -5,097 ps)
     - -190 ps (total -4,386 ps)
     - -159 ps (total -5,044 ps)
     - -216 ps (total -4,039 ps)
     - -276 ps (total -12,643 ps)
     - -151 ps (total -3,499 ps)

Release 2.1 gives 42 fewer registers than release 2.0, all in ``u_jet_sort``, whose RTL did
not change, and 662 fewer cells. ``u_readout`` keeps 13,082 registers with its APB4 port in
``ery_apb_port``, and every unit has the count of the column with the anomaly score in the
table of registers by unit below. Its latest path of the layout estimate is the
one-stage compare of ``ery_seed`` (``u_seed.tower_et`` to ``u_seed.seed``), with 5 ps to spare,
and the routed ``ery_seed`` meets the clock with the margin of the Layout table.

Release 2.0 added the withheld jet word of ``ery_lrmerge`` to the synthesis with the anomaly
score. Synthesis now gives 42 more registers in ``u_jet_sort``, whose RTL did not change. The
latest path of the layout estimate runs in ``ery_tau`` from the isolation cut to its product
(``u_tau.iso_cut`` to ``u_tau.cut_product``) with 8 ps to spare, and the worst path with ideal
clocks is the window pileup (``u_win_sum.taps_centre`` to ``u_pileup.pileup``), at -276 ps.
The routed ``ery_tau`` and ``ery_pileup`` meet the clock with the margins of the Layout table.

The anomaly score adds 4,544 registers to the block. ``u_anomaly`` has 3,797, and
``u_readout`` 766 more for the score hold of 8 entries, the anomaly menu fields and
``ANOMALY_COUNT``. Alone, ``ery_anomaly`` has 4,919 registers (``make pnr-ery_anomaly``). In
the block, synthesis finds 9,315 register bits that hold constants (the rounding halves of the
anomaly shifts among them) and merges registers across units, so the unit counts less there.
The weight RAM of 16 x 512 bits maps to two ``fakeram7_64x256`` macros side by side, of which
16 rows are used. The latest path of the layout estimate is still the one-stage compare of
``ery_seed``, now from the tower ET registers that it shares with ``ery_tau``.

Jet merging adds 27,816 registers to the block. ``u_lrmerge`` has 25,987, most of them the
pair bits of the two boundaries and the other side's pieces, held until the seeds are
resolved, and ``u_readout`` 2,201 more for the wait of the objects and sums (``ery_ro_wait``)
and the tau list hold, now 8 entries deep. ``u_lrjet`` has 209 fewer without its threshold and
ordering stages. Alone, ``ery_lrmerge`` has 26,710 registers and ``ery_lrjet`` 6,064
(``make pnr-ery_lrmerge``, ``make pnr-ery_lrjet``). The latest path of the layout estimate is
the one-stage compare of ``ery_seed`` as before. A first synthesis with jet merging missed the
clock by 781 ps by the estimate, on the register read from ``paddr`` to ``prdata``: the reads
of the hot mask and the link counters were loops of compares, which became a priority chain of
every column and counter. They are now indexed directly, synthesis builds a balanced mux, and
that path has 200 ps to spare in the block.

Out-of-time rejection adds 10,870 registers to the block. ``u_link_rx`` has 7,776 more for
the side arrays of the timing bits, the header holds, the read-side copy and the timing bits of
the raw stream, ``u_tower_cal`` 1,715 more for the flags, the menu copies and the count
pipeline, ``u_readout`` 937 more, mostly the 768 timing bits of the spy, and ``u_sums`` 434
more for the totals and their eight slots. The other instances move by a few hundred with
their RTL unchanged, as synthesis merges registers differently across the larger block.
Large-radius jets add 6,593 registers to the block. ``u_lrjet`` has 5,709 and ``u_readout``
468 more for the large-radius registers and the held list of the frame builder.
``u_jet_sort`` counts 416 more with its RTL unchanged, as it counted 97 more when the tau path
was added, so the count of a unit moves a little with what synthesis merges across the block.
Alone, ``ery_lrjet`` has 6,096 registers (``make pnr-ery_lrjet``). The tau path added 16,836
registers to the block. ``u_tau`` has 7,435, ``u_tau_sort`` 4,958,
``u_cone_sum`` 4,819, and ``u_readout`` 693 more for the tau list hold and the tau registers.
``u_seed`` and ``u_egamma`` count 1,168 fewer, because synthesis merges their tower ET
registers with those of ``u_tau`` (see the table below). ``ery_tau``
carries every one of its 64 positions only up to the seed stage and one candidate per 2 x 2
quad after it. With 64 positions in every stage it had 14,267 registers in the block and its
64 multiplies of the cut held the latest path of the estimate with 4 ps to spare.

``make synth`` also counts the registers of the flat netlist (``syn/unit_registers.py``).
A register is an instance of a library cell with a flip-flop or latch group, and it belongs
to the unit whose instance in ``ery_l1calo`` begins its name. The RAM macros are not
counted. The total is checked against the register count of synthesis. The counts are
those of the block netlist and differ from the unit syntheses of ``make pnr-<unit>``
(``ery_line_buf`` has 7,750 registers here and 8,164 when synthesized alone). Synthesis
merges registers that hold the same value in two or more units. The tower ET registers of
``ery_egamma``, ``ery_seed`` and ``ery_tau`` are such a group. The last column is of release
2.4, from the synthesis step of the ``make pnr`` on commit 33b029b.

.. list-table::
   :header-rows: 1

   * - Instance (``make synth``)
     - Registers before
     - Without taus
     - With taus
     - With large-radius jets
     - With out-of-time rejection
     - With jet merging
     - Now
   * - ``u_seed``
     - 55,325
     - 7,776
     - 7,124
     - 7,124
     - 6,924
     - 7,229
     - 7,229
   * - ``u_egamma``
     - 28,256
     - 4,427
     - 3,911
     - 3,911
     - 3,911
     - 3,811
     - 3,811
   * - ``u_tower_cal``
     - 12,656
     - 12,832
     - 12,832
     - 12,832
     - 14,547
     - 14,447
     - 15,023
   * - ``u_jet_sort``
     - 11,858
     - 11,233
     - 11,330
     - 11,746
     - 11,848
     - 11,603
     - 11,637
   * - ``u_win_sum``
     - 9,774
     - 5,557
     - 5,557
     - 5,557
     - 5,555
     - 6,420
     - 7,893
   * - ``u_link_rx``
     - 8,851
     - 8,851
     - 8,851
     - 8,851
     - 16,627
     - 16,627
     - 17,334
   * - ``u_readout``
     - 8,019
     - 8,017
     - 8,710
     - 9,178
     - 10,115
     - 12,316
     - 13,090
   * - ``u_line_buf``
     - 7,748
     - 7,748
     - 7,750
     - 7,750
     - 7,650
     - 7,750
     - 7,750
   * - ``u_eg_sort``
     - 6,750
     - 6,521
     - 6,521
     - 6,521
     - 6,521
     - 6,516
     - 6,516
   * - ``u_sums``
     - 5,873
     - 6,474
     - 6,474
     - 6,474
     - 6,908
     - 6,011
     - 6,843
   * - ``u_pileup``
     - 5,040
     - 1,925
     - 1,925
     - 1,925
     - 1,925
     - 1,925
     - 1,941
   * - ``u_olr``
     - 3,530
     - 3,746
     - 3,746
     - 3,746
     - 3,746
     - 3,746
     - 3,746
   * - ``u_tau``
     -
     -
     - 7,435
     - 7,435
     - 7,615
     - 7,435
     - 7,419
   * - ``u_tau_sort``
     -
     -
     - 4,958
     - 4,958
     - 4,984
     - 5,048
     - 5,086
   * - ``u_cone_sum``
     -
     -
     - 4,819
     - 4,819
     - 4,821
     - 4,851
     - 5,267
   * - ``u_lrjet``
     -
     -
     -
     - 5,709
     - 5,709
     - 5,500
     - 5,500
   * - ``u_lrmerge``
     -
     -
     -
     -
     -
     - 25,987
     - 25,987
   * - ``u_anomaly``
     -
     -
     -
     -
     -
     -
     - 3,797
   * - Total
     - 163,680
     - 85,107
     - 101,943
     - 108,536
     - 119,406
     - 147,222
     - 155,869

Without taus the block has 48 % fewer registers than before. Three changes give most of it:

* ``ery_seed`` forms the tower ET in one stage and takes every compare of the window, with the
  tie rule and the full-row rule of instance 0, in the next. The window size chooses among
  the side maxima last, so no tap is masked first. The 64 seed bits then wait one cycle for
  the jet ET. The tie rule allows at most one seed in a 2 x 2 group of positions, so the
  candidates that meet the jet threshold wait for the unit depth as 16 quads of one candidate
  each, and the bound checker asserts that no quad holds more than one seed.
* ``ery_win_sum`` and ``ery_pileup`` lost their delay stages. The pileup rounds the newest
  density as it enters the window stage, which adds the densities times each bit of the
  window size in one carry-save tree, so the window sums no longer wait for it.
  ``WIN_SUM_DEPTH`` is 4 and ``PILEUP_DEPTH`` 1.
* ``ery_egamma`` finds its candidates in two stages (``EGAMMA_DEPTH`` is 2). The e/gamma list
  waits where it is narrowest, as the sorted list of 8 at the input of ``ery_olr``, for
  ``EG_LIST_WAIT`` = ``SEED_DEPTH - EGAMMA_DEPTH`` cycles. Lists arrive at least one crossing
  apart and the wait is at most one crossing, so one hold register is enough.

Compare levels were folded only as far as the routed slack allows. The margin kept is at
least 250 ps of setup slack at the slow corner in every unit that was changed (see Layout for
``ery_seed``, ``ery_egamma``, ``ery_win_sum`` and ``ery_pileup``).

``SEED_DEPTH`` stays 12 and the latency is unchanged. The candidates of ``ery_seed`` are
ready at 4 cycles after the neighbourhood, so the depth could fall to 7, the smallest that
the sums schedule of ``ery_sums`` takes.

The pass of ``make synth`` is judged by the layout estimate, which counts wires, the clock
tree and the buffering of large fan-outs. Its latest path runs from the merged tower ET
registers to ``u_seed.seed``, the one-stage compare of the seed finder, and meets the clock
with the slack given in the table above, which shrank as the block grew. The seed finder did
not change, so the difference is that of synthesis across a larger block. The routed
``ery_seed`` meets the clock with the margin given in the Layout table.

The gain stage of ``rtl/ery_tower_cal.sv`` no longer selects the calibration constants of a
row in the cycle of its multiply. Because the groups of a crossing arrive in order, the group
of the next beat is known, and the gains of its rows are registered a cycle early: once from
the menu that the beat uses without a menu-switch marker (``gain_active``) and once from the
shadow menu (``gain_shadow``), which cannot change while a switch is armed or in flight. The
marker then picks one of the two registers (``gain_now``) for the 24 multipliers of each row.
The paths into ``em_product`` and ``had_product``, which held the latest path with 3 ps to
spare before, are no longer among the latest paths of ``make synth``. In the synthesis of
the unit alone (``make pnr-ery_tower_cal``) the estimate still puts its latest path on the
marker select of these gains, with 0 ps to spare, and the routed ``ery_tower_cal`` meets the
clock at the slow corner (see Layout), with the rejection compare in its last stage.

The second figure times the netlist with ideal clocks and the wire load of each net taken
from its fan-out alone, before any buffering. With the anomaly score its worst path is the
ring pileup of ``rtl/ery_tau.sv`` (``u_tau.weight`` to ``u_tau.ring_pileup``), at -216 ps,
whose row weights fan out to the carry-save trees of the four centre rows. In a synthesis of
the block before the register file shared its RAM request registers it was the one-stage
compare of ``ery_seed`` (``u_seed.tower_et`` to ``u_seed.seed``), at -146 ps. The ring pileup
was the worst path at -159 ps with jet merging, -190 ps with out-of-time rejection, -245 ps
with large-radius jets and -149 ps before them, on the same RTL of ``ery_tau``. The routed
``ery_tau`` meets the clock with the margin given in the Layout table. Without taus it was the density multiply of
``rtl/ery_pileup.sv`` (``u_pileup.below_sum`` to ``u_pileup.product``), at -148 ps. It was
the lane multiply of ``rtl/ery_sums_xy.sv`` at -310 ps, a 20 x 16-bit signed multiply per
lane in one stage. The multiply now takes two stages. The first reduces the partial products
with the carry-save tree of ``rtl/ery_wsum_csa.sv`` to a registered sum and carry (``product_sum_x``, ``product_carry_x``
and the same for y), and the second adds them (``product_x``, ``product_y``). The lane sum
and the accumulation keep their own stages. The addend of a first step is cleared a cycle
early (``acc_base_x``, ``acc_base_y``), so the step flag no longer gates the accumulator's
carry chain. Ex and Ey are ready one cycle later (``XY_STAGES`` is 9 in
``rtl/ery_sums.sv``), within the slack of the sums schedule, so ``ery_sums`` presents its
sums in the same cycle as before. The routed ``ery_sums`` meets the clock (see Layout), and its
latest path is now the 39-bit add of the accumulation.

Layout
~~~~~~

The rows of the three blocks were measured by one ``make pnr`` over all 29 layout tops, the 18
of the block, the 6 of the global stage and the 5 of the preprocessor (``PNR_JOBS=3`` on 8
cores), on commit 33b029b, the RTL of release 2.4 of the block, release 1.2 of the global
stage and release 1.0 of the preprocessor. The run took 2,433 s of wall time, with ``.ci/run``
starting beside it on the same cores 10 minutes in. It also ran the three syntheses of ``make
synth`` and the netlist tests of the three tops, which passed. Every top is routed with no
unrouted net and no router DRC violation, meets setup and hold at both corners, and has its
routed netlist proved equal to its RTL.

WNS and TNS are in ps, taken from the routed and extracted layout at the slow (WC) and fast
(BC) corners. The cells, area and registers are those of the synthesis of each top, and the
routed cells those of the routed netlist without fill, decap and tap cells. The flow time is
that of the stock flow on 2 cores, with other layouts and tests running beside it.

.. list-table::
   :header-rows: 1

   * - Top (``make pnr``)
     - Cells
     - Area um2
     - Registers
     - Cells routed
     - WC setup WNS / TNS
     - WC hold WNS / TNS
     - BC setup WNS / TNS
     - BC hold WNS / TNS
     - Unrouted nets
     - Router DRC
     - Flow time s
     - Layout check
     - Equivalence
   * - ery_seed
     - 102560
     - 12814
     - 8397
     - 140388
     - 230.9 / 0.0
     - 35.5 / 0.0
     - 1243.1 / 0.0
     - 12.2 / 0.0
     - 0
     - 0
     - 314
     - pass
     - equivalent
   * - ery_sort
     - 147444
     - 20751
     - 18275
     - 173708
     - 440.3 / 0.0
     - 42.3 / 0.0
     - 1204.0 / 0.0
     - 13.5 / 0.0
     - 0
     - 0
     - 397
     - pass
     - equivalent
   * - ery_egamma
     - 82270
     - 11615
     - 5995
     - 109298
     - 364.2 / 0.0
     - 37.6 / 0.0
     - 1170.5 / 0.0
     - 14.4 / 0.0
     - 0
     - 0
     - 246
     - pass
     - equivalent
   * - ery_tau
     - 52549
     - 7485
     - 7658
     - 69702
     - 194.5 / 0.0
     - 17.8 / 0.0
     - 1111.8 / 0.0
     - 11.4 / 0.0
     - 0
     - 0
     - 155
     - pass
     - equivalent
   * - ery_tower_cal
     - 97073
     - 13687
     - 15155
     - 113315
     - 237.2 / 0.0
     - 16.5 / 0.0
     - 1113.2 / 0.0
     - 11.0 / 0.0
     - 0
     - 0
     - 300
     - pass
     - equivalent
   * - ery_win_sum
     - 76336
     - 10538
     - 8164
     - 87411
     - 307.8 / 0.0
     - 17.3 / 0.0
     - 1408.8 / 0.0
     - 13.2 / 0.0
     - 0
     - 0
     - 178
     - pass
     - equivalent
   * - ery_win_sum_cone
     - 59577
     - 8085
     - 6724
     - 69250
     - 514.3 / 0.0
     - 21.8 / 0.0
     - 1404.0 / 0.0
     - 13.0 / 0.0
     - 0
     - 0
     - 226
     - pass
     - equivalent
   * - ery_readout
     - 53581
     - 22253
     - 13101
     - 70446
     - 427.3 / 0.0
     - 20.4 / 0.0
     - 1128.3 / 0.0
     - 14.7 / 0.0
     - 0
     - 0
     - 182
     - pass
     - equivalent
   * - ery_link_rx
     - 62483
     - 14840
     - 17331
     - 76660
     - 831.9 / 0.0
     - 13.8 / 0.0
     - 1344.2 / 0.0
     - 11.8 / 0.0
     - 0
     - 0
     - 134
     - pass
     - equivalent
   * - ery_sort_eg
     - 79467
     - 11262
     - 12275
     - 89376
     - 394.6 / 0.0
     - 19.8 / 0.0
     - 1187.7 / 0.0
     - 13.2 / 0.0
     - 0
     - 0
     - 313
     - pass
     - equivalent
   * - ery_sort_tau
     - 44501
     - 6624
     - 8579
     - 51823
     - 447.2 / 0.0
     - 18.7 / 0.0
     - 1206.9 / 0.0
     - 14.8 / 0.0
     - 0
     - 0
     - 241
     - pass
     - equivalent
   * - ery_sums
     - 32252
     - 4940
     - 7363
     - 37781
     - 321.1 / 0.0
     - 12.6 / 0.0
     - 1262.9 / 0.0
     - 13.5 / 0.0
     - 0
     - 0
     - 208
     - pass
     - equivalent
   * - ery_pileup
     - 22959
     - 3146
     - 2142
     - 30214
     - 233.5 / 0.0
     - 30.9 / 0.0
     - 1123.0 / 0.0
     - 12.3 / 0.0
     - 0
     - 0
     - 119
     - pass
     - equivalent
   * - ery_olr
     - 17292
     - 4075
     - 3755
     - 20532
     - 1426.4 / 0.0
     - 30.4 / 0.0
     - 1664.9 / 0.0
     - 10.4 / 0.0
     - 0
     - 0
     - 105
     - pass
     - equivalent
   * - ery_lrjet
     - 38952
     - 5609
     - 6064
     - 46535
     - 1026.1 / 0.0
     - 15.6 / 0.0
     - 1529.0 / 0.0
     - 13.6 / 0.0
     - 0
     - 0
     - 135
     - pass
     - equivalent
   * - ery_lrmerge
     - 148277
     - 22447
     - 26710
     - 183020
     - 792.6 / 0.0
     - 19.6 / 0.0
     - 1370.3 / 0.0
     - 11.8 / 0.0
     - 0
     - 0
     - 499
     - pass
     - equivalent
   * - ery_line_buf
     - 21784
     - 3218
     - 8164
     - 46684
     - 1645.8 / 0.0
     - 24.1 / 0.0
     - 1781.6 / 0.0
     - 9.9 / 0.0
     - 0
     - 0
     - 120
     - pass
     - equivalent
   * - ery_anomaly
     - 29782
     - 7398
     - 4919
     - 35039
     - 602.3 / 0.0
     - 23.0 / 0.0
     - 1446.4 / 0.0
     - 13.7 / 0.0
     - 0
     - 0
     - 119
     - pass
     - equivalent

Netlist simulation
~~~~~~~~~~~~~~~~~~

The netlist of the block synthesis of commit 33b029b (release 2.4) was simulated by ``make
gate-sim``, with the ASAP7 cell models and the RAM macro models in ``syn/sim`` (written to the
behaviour that the RAM wrappers expect), without timing. Every register starts unknown. The
``make pnr`` of the release ran these tests and passed them (see Layout).

.. list-table::
   :header-rows: 1

   * - Test (``make gate-sim``)
     - Result
   * - ``syn/sim/ery_reset_x_tb.sv``: reset held 16 cycles, reset values checked in reset,
       then ``trig_valid``, ``trig_sof``, ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``,
       ``pslverr``, ``busy`` and the valid and kind bits of ``nb_low_out`` and ``nb_high_out``
       checked known on each of 400 cycles after reset, with the neighbour inputs at zero
     - Passed
   * - ``tb_l1calo`` with the case ``basic_n3`` (90 crossings, 76 APB writes, 13 reads, 360
       neighbour words checked)
     - Passed

Global stage
------------

``ery_l1global`` is synthesized whole at the slow corner by ``make synth-global``, with the
libraries, options and constraint file of the block. It has about 289,000 cells, so it is laid
out unit by unit. Each of its six units is a layout top of ``make pnr``: ``ery_gl_input``,
``ery_gl_sort``, ``ery_gl_sums``, ``ery_gl_decide``, ``ery_gl_frame`` and ``ery_gl_regs``.
Each is read from ``rtl/ery_l1global.f`` with the unit as the top, so no unit file list is
needed. The interfaces of the global stage have no parameters, so a unit with interface
ports is its own top without a wrapper. ``ery_gl_rank``, ``ery_gl_cordic``,
``ery_gl_mass`` and ``ery_gl_cos_rom`` are laid out inside the unit that instantiates them.
Its stores are small (the crossing queue of ``ery_gl_input`` has 352 bits, each store of
``ery_gl_decide`` 160 and the frame store of ``ery_gl_frame`` 5,865) and are built from
registers, so the netlist has no macro.

The constraints are those of the block (see Constraints), and no timing exception was added
for the global stage.

Global menu
~~~~~~~~~~~

The global stage holds two copies of its menu, both in ``ery_gl_regs``: the shadow menu that
software writes, and the active menu that the stages read for the crossings of the menu in
use. The active menu takes the whole shadow in the cycle of the last beat of the first global
frame of a switch (``counts.menu_done``), so ``ACTIVE_MENU_ID`` is its ``menu_id`` field. No
unit keeps a copy of its own.

Each crossing carries a new-menu mark beside its tag, from ``ery_gl_input`` through
``ery_gl_sort``, ``ery_gl_sums`` (and the mark channel of the MET CORDIC) to
``ery_gl_decide``, and on ``xing`` to ``ery_gl_frame``. The mark is set when the crossing is
taken, for the first crossing of a switch and for every later crossing taken while that switch
is in flight. A unit reads the shadow for a marked crossing and the active menu otherwise. The
shadow is held from the arm until the active menu loads, so the two agree for every marked
crossing. In the cycle that the active menu loads, every unit clears every mark it holds
(``menu.load``), because a shadow write whose setup phase is in that cycle lands one cycle
later, and a second switch can be armed and start soon after with a short ``ORBIT_LENGTH``.
The clear reaches every register derived from a mark: the marks on ``beats``, ``xing``,
``lists`` and ``sums``, the mark channel of the MET CORDIC, and the stage selects of
``ery_gl_decide``. A crossing taken in the load cycle itself is not marked, and reads the
active menu, which holds the new menu from the next cycle on.

``ery_gl_decide`` registers the select of each stage when the stage takes its crossing's part,
once per condition (32 flops each for the jet, object and sum stages), so that one select flop
drives at most 85 multiplexers. The dijet mass tables have one select flop of their own for
their 1,280 multiplexers, and the missing energy stage reads with the mark straight from the
CORDIC, as it did with the first flag before. Synthesis meets the clock with these fan-outs
(Global synthesis).

.. list-table::
   :header-rows: 1

   * - Menu state, bits
     - Before
     - After
   * - Shadow menu (``ery_gl_regs``)
     - 4,949
     - 4,949
   * - Active menu (``ery_gl_regs``)
     - 16 (``ACTIVE_MENU_ID``)
     - 4,949
   * - Stage copies of ``ery_gl_decide`` (jet with the cosh and sinh tables, object, sum and
       missing energy stages)
     - 8,736
     - 0
   * - Copies of ``MHT_JET_THR`` (``ery_gl_sums``), the menu ID (``ery_gl_frame``) and the
       instance menu ID (``ery_gl_input``)
     - 53
     - 0
   * - Total
     - 13,754
     - 9,898

The marks and selects add 123 flops outside the menu state (97 of them the selects of
``ery_gl_decide`` and 18 the mark channel of the MET CORDIC), and ``ery_gl_frame`` no longer
reports the menu ID with ``menu_done``.

Crossing tags and the frame store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ery_gl_input`` gives each sent crossing a tag with its ``xing.start`` in cycle ``E(n) + 2``.
The tag counts from 0 to ``GL_TAGS - 1`` (``GL_TAGS`` = 5, a 3-bit ``GL_TAG_W``) and then wraps,
and every part of the crossing carries it through ``ery_gl_sort``, ``ery_gl_sums`` and
``ery_gl_decide`` to ``ery_gl_frame``. A crossing needs its tag until the last beat of its
frame is read from the store in ``E(n) + 48``. Sent crossings start at least 10 cycles apart,
so no more than five are in flight at once, and the next crossing with the same tag starts in
``E(n) + 52`` at the earliest.

``ery_gl_frame`` keeps one entry of 1,173 bits per tag, and ``ery_gl_decide`` keeps 32 bits
per tag in each of its four result stores. An entry is filled as the parts of its crossing
arrive, each under its tag:

.. list-table::
   :header-rows: 1

   * - Part
     - Cycle
     - Fields of the frame
     - Stored
   * - ``xing.start``
     - ``E(n) + 2``
     - Crossing ID and its lock, first crossing of a menu, menu ID, absent inputs
     - Yes
   * - Jet list
     - ``E(n) + 10``
     - Jet count and slots
     - Yes
   * - ``xing.done``
     - ``E(n) + 12``
     - Cut inputs
     - Yes
   * - Ring sums
     - ``E(n) + 13``
     - Ring ET, HT, Ex, Ey, anomaly score and flag
     - Yes
   * - Other lists
     - ``E(n) + 15``
     - E/gamma, tau and large-radius counts and slots
     - Yes
   * - MET and MHT
     - ``E(n) + 34``
     - MET and MHT with their phi and saturation
     - Yes
   * - Trigger word
     - ``E(n) + 35``
     - Trigger words before and after prescale, trigger request
     - No

Beat 0 is read in ``E(n) + 39`` and beat ``b`` in ``E(n) + 39 + b``. The trigger word is not
stored, because ``ery_gl_decide`` holds it in its output registers until the word of the next
crossing, 10 cycles later at the earliest, so ``ery_gl_frame`` reads it there at beat 0. The
spare bits of the frame are constant zero and are not stored either. The entries have no
reset, because each is read only after every part of its crossing has written it, and the
launch pipeline that decides when an entry is read is reset.

The frame checker (``rtl/chk/ery_gl_frame_chk.sv``) asserts these rules in simulation: a start
never takes an entry whose frame has not yet shown its last beat on ``gl_data``
(``a_entry_free``), every part arrives for an entry in flight (``a_part_in_flight``), and the
trigger word read at beat 0 carries the tag of the frame (``a_trig_held``).

Global synthesis
~~~~~~~~~~~~~~~~

The figures of release 1.1 come from the synthesis step ``synth-global`` of the one ``make
pnr`` of the release, on commit 9a2d7f6 (see Global layout). The other columns were measured
by ``make synth-global`` with ``IMPL_CORES=2`` while the release was built: on the RTL of
release 1.0, with one active menu in place of the stage copies (see Global menu), and with
five frame entries in place of eight (see Crossing tags and the frame store), each change
alone. The two changes together take 8,240 registers and 19,529 cells off release 1.0.

The latest path of the layout estimate is a step of the MET CORDIC in ``ery_gl_sums``
(``u_sums.u_met_cordic.y_stage[11]`` to ``y_stage[12]``), with 6 ps to spare, as it was in
release 1.0 with 77 ps. The worst path with ideal clocks and unbuffered nets is in the dijet
mass of ``ery_gl_decide``. Neither runs through a menu multiplexer or the frame store, and
the latest path has moved between the CORDIC, the dijet mass and the path from the beat
registers of ``ery_gl_input`` into the pair sums of ``ery_gl_sums`` from one synthesis to the
next. The routed ``ery_gl_sums`` and ``ery_gl_decide`` meet the clock at both corners (see
Global layout). For release 1.2 the synthesis step of the one ``make pnr`` on commit 33b029b
(see Layout) gave 289,118 cells, 46,074 registers, 41,633 um2 and +10 ps by the layout
estimate, on a step of the MHT CORDIC of ``ery_gl_sums``.

.. list-table::
   :header-rows: 1

   * - Figure (``make synth-global``)
     - Release 1.0
     - One active menu
     - Five frame entries
     - Release 1.1
   * - Cells
     - 308,820
     - 305,269
     - 294,575
     - 289,291
   * - Registers
     - 54,313
     - 50,499
     - 49,886
     - 46,073
   * - Area
     - 45,057 um2
     - 44,137 um2
     - 42,621 um2
     - 41,623 um2
   * - Worst setup slack, layout estimate
     - 77 ps
     - 12 ps
     - 5 ps
     - 6 ps
   * - Worst setup slack, ideal clock and unbuffered nets
     - -182 ps (total -10,426 ps)
     - -216 ps (total -21,452 ps)
     - -290 ps (total -36,967 ps)
     - -306 ps (total -27,539 ps)

``make synth-global`` counts the registers of the flat netlist per unit, as ``make
synth-l1calo`` does for the block.

.. list-table::
   :header-rows: 1

   * - Instance (``make synth-global``)
     - Release 1.0
     - Release 1.1
   * - ``u_decide``
     - 16,222
     - 7,133
   * - ``u_sort``
     - 12,168
     - 12,168
   * - ``u_frame``
     - 10,288
     - 6,217
   * - ``u_regs``
     - 7,393
     - 12,326
   * - ``u_sums``
     - 6,143
     - 6,142
   * - ``u_input``
     - 2,099
     - 2,087
   * - Total
     - 54,313
     - 46,073

Global layout
~~~~~~~~~~~~~

The rows come from the one ``make pnr`` over all 29 tops on commit 33b029b, the final RTL of
release 1.2 (see Layout). The columns are those of the Layout table.

.. list-table::
   :header-rows: 1

   * - Top (``make pnr``)
     - Cells
     - Area um2
     - Registers
     - Cells routed
     - WC setup WNS / TNS
     - WC hold WNS / TNS
     - BC setup WNS / TNS
     - BC hold WNS / TNS
     - Unrouted nets
     - Router DRC
     - Flow time s
     - Layout check
     - Equivalence
   * - ery_gl_decide
     - 103151
     - 13856
     - 7202
     - 132850
     - 230.1 / 0.0
     - 40.6 / 0.0
     - 1107.6 / 0.0
     - 12.2 / 0.0
     - 0
     - 0
     - 403
     - pass
     - equivalent
   * - ery_gl_sort
     - 74795
     - 10648
     - 12170
     - 89432
     - 752.0 / 0.0
     - 42.6 / 0.0
     - 1347.7 / 0.0
     - 12.1 / 0.0
     - 0
     - 0
     - 344
     - pass
     - equivalent
   * - ery_gl_sums
     - 41995
     - 6289
     - 6142
     - 46268
     - 264.1 / 0.0
     - 23.7 / 0.0
     - 1118.4 / 0.0
     - 12.9 / 0.0
     - 0
     - 0
     - 94
     - pass
     - equivalent
   * - ery_gl_frame
     - 21409
     - 3195
     - 6217
     - 25821
     - 820.5 / 0.0
     - 38.2 / 0.0
     - 1384.0 / 0.0
     - 14.8 / 0.0
     - 0
     - 0
     - 79
     - pass
     - equivalent
   * - ery_gl_regs
     - 45581
     - 6568
     - 12327
     - 66298
     - 395.0 / 0.0
     - 59.2 / 0.0
     - 989.4 / 0.0
     - 10.9 / 0.0
     - 0
     - 0
     - 126
     - pass
     - equivalent
   * - ery_gl_input
     - 5405
     - 875
     - 2073
     - 8658
     - 1150.1 / 0.0
     - 17.1 / 0.0
     - 1545.4 / 0.0
     - 12.2 / 0.0
     - 0
     - 0
     - 79
     - pass
     - equivalent

Global netlist simulation
~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of ``make synth-global`` of commit 33b029b (release 1.2) was simulated by ``make
gate-sim-global`` with the ASAP7 cell models, without timing. Every register starts unknown,
the frame entries that have no reset included. The ``make pnr`` of that commit ran these tests
and passed them (see Layout).

.. list-table::
   :header-rows: 1

   * - Test (``make gate-sim-global``)
     - Result
   * - ``syn/sim/ery_gl_reset_x_tb.sv``: reset held 16 cycles, with every output checked low
       in reset. After reset, strobes every 10 cycles with ``bc0`` on the first, every input
       idle, and reads of ``IDENT``, ``STATUS`` and ``FRAMES_SKIPPED``. ``gl_valid``,
       ``gl_sof``, ``gl_request``, ``pready`` and ``pslverr`` are checked known on each of
       400 cycles, ``gl_data`` zero while ``gl_valid`` is low, every read answered within 32
       cycles with known data, and at least one global frame started
     - Passed
   * - ``tb_l1global`` with the case ``gl_basic``
       (202 crossings, 187 frames compared whole, 134 requests, 197 APB writes, 78 reads,
       latency 40 cycles in every frame)
     - Passed

Tower preprocessor
------------------

``ery_l1pre`` is synthesized whole at the slow corner by ``make synth-pre``, with the
libraries, options and constraint file of the block. It is laid out unit by unit, like the
global stage, and each layout top is read from ``rtl/ery_l1pre.f`` with the unit as the top.
The five layout tops of ``make pnr`` are ``ery_pre_regs``, ``ery_pre_frame``,
``ery_pre_input``, ``ery_pre_spy`` and lane 0 through the wrapper ``ery_pre_lane_zero``.
``ery_pre_taps``, ``ery_pre_peak`` and ``ery_pre_product`` are laid out inside the lane, and
``ery_apb_port`` inside ``ery_pre_regs``. The constraints are those of the block (see
Constraints), and no timing exception was added for the preprocessor.

Lane layout
~~~~~~~~~~~

The eight lanes differ only in ``LANE``, which selects the channels that a lane reads and
the element of ``ery_pre_result_if`` that it drives, so the layout of lane 0 stands for all
of them. With ``ery_pre_lane`` itself as the top, the 84 result bits of the seven other lanes
are output ports without a driver. Synthesis ties them low while the RTL reference leaves them
open, and the equivalence checker gave no answer on them, although the routed lane passed its
layout check. The lane is therefore laid out through ``syn/top/ery_pre_lane_zero.sv`` (file
list ``syn/top/ery_pre_lane_zero.f``), which instantiates lane 0 with a result interface of
its own and brings out element 0 as flat ports. It is a layout top only and is not part of
``ery_l1pre``.

.. list-table::
   :header-rows: 1

   * - Port of ``ery_pre_lane_zero``
     - Direction
     - Width
     - Lane signal
   * - ``clk``, ``rst_n``
     - input
     - 1
     - ``clk``, ``rst_n``
   * - ``settings``
     - input
     - ``ery_pre_set_if.unit``
     - ``settings``
   * - ``beats``
     - input
     - ``ery_pre_beat_if.sink``
     - ``beats``
   * - ``result_valid``, ``result_timing``, ``result_bad``, ``result_sat``
     - output
     - 1
     - ``result.valid[0]``, ``result.timing[0]``, ``result.bad[0]``, ``result.sat[0]``
   * - ``result_et``
     - output
     - ``PRE_ET_W``
     - ``result.et[0]``

Spy RAM
~~~~~~~

The spy keeps ``PRE_SPY_WORDS`` = 128 words of ``PRE_SPY_W`` = 82 bits in ``ery_ram_1p``.
With ``ERY_USE_MACROS``, a RAM of 128 words and 65 to 128 bits becomes two
``fakeram7_128x64`` macros side by side (branch ``g_ram_narrow`` of ``rtl/ery_ram_1p.sv``).
Bits 63:0 of the word are in the first macro and bits 81:64 in the second. Both macros take
the same enable, write enable and address. The 46 upper data inputs of the second macro are
tied to zero and its 46 upper outputs are left open. The macro gives the read data in the
cycle after the read, as the RAM model does, and ``syn/sim/fakeram7_128x64.sv`` models it
for the netlist tests.

The other shapes map as before. A RAM of at most 64 words and a multiple of 256 bits becomes
``fakeram7_64x256`` macros, one of more than 256 words of 256 bits ``fakeram7_256x256``
banks, and every other shape is built from registers by the RAM model. The new branch is
tried after the two earlier ones and takes only 128-word RAMs, and no RAM of the block or of
the global stage has 128 words. ``make synth-l1calo`` on commit 8833e76 gave the macros of the
release, 52 ``fakeregfile_64x64``, 3 ``fakeram7_256x256`` and 3 ``fakeram7_64x256``, and no
``fakeram7_128x64``. The global stage instantiates no RAM wrapper. The Liberty file of the macro is in ``MACRO_LIBS`` of
``syn/flow.mk``, and its LEF and Liberty files are in ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` of ``syn/config.mk`` through ``ERY_MACROS``.

Preprocessor synthesis
~~~~~~~~~~~~~~~~~~~~~~

The figures come from ``make synth-pre``, run by the whole ``make pnr`` on commit 33b029b
(see Layout), whose preprocessor RTL is that of release 1.0. An earlier run on commit f9e884a, before the input unit kept one waiting frame
and took the decision's crossing ID with the orbit length of its count, gave 103,188 cells,
22,007 registers and 53 ps. The whole preprocessor meets the clock by 13 ps by the layout
estimate. The latest path runs from the launch register of ``ery_pre_frame``
(``u_frame.launch_q[8]``, which drives 65 loads) into the CRC of the header word
(``u_frame.core_crc_q[13]``). The routed ``ery_pre_frame`` meets the clock by 823.0 ps at the
slow corner (see Preprocessor layout), because its layout sees the other units only through
the port budgets.

.. list-table::
   :header-rows: 1

   * - Figure (``make synth-pre``)
     - Value
   * - Cells
     - 102,842
   * - Registers
     - 21,987
   * - Area
     - 15,626 um2
   * - Macros
     - 2 ``fakeram7_128x64``
   * - Worst setup slack, layout estimate
     - 13 ps
   * - Worst setup slack, ideal clock and unbuffered nets
     - 141.6 ps

``make synth-pre`` counts the registers of the flat netlist per instance, as ``make
synth-l1calo`` does for the block. The lanes are counted under their generated names. Each
holds fewer registers than the lane synthesized alone (1,287), because synthesis keeps one copy
of registers that hold the same value in every lane, such as the valid pipeline and the staged
copies of ``SAT_HIGH``, ``TIMING_LIMIT`` and ``TIMING_MIN_ET``, and places it in one of the
lanes.

.. list-table::
   :header-rows: 1

   * - Instance (``make synth-pre``)
     - Registers
   * - ``u_regs``
     - 11,565
   * - ``g_lane[0].u_lane`` to ``g_lane[7].u_lane``
     - 1,115 to 1,176, together 9,094
   * - ``u_frame``
     - 948
   * - ``u_input``
     - 360
   * - ``u_spy``
     - 20
   * - Total
     - 21,987

Preprocessor layout
~~~~~~~~~~~~~~~~~~~

Each row comes from the whole ``make pnr`` on commit 33b029b (see Layout), which laid out the
29 tops of the three blocks and passed them all. The columns are those of the Layout table. The
dies of the lane, the register file and the frame unit are sized for their pins, 4,648, 4,773
and 4,937 port bits, most of them the settings interface. Their cores (17,898, 18,991 and
20,416 um2) are therefore far larger than their cells need.

.. list-table::
   :header-rows: 1

   * - Top (``make pnr-<unit>``)
     - Cells
     - Area um2
     - Registers
     - Cells routed
     - WC setup WNS / TNS
     - WC hold WNS / TNS
     - BC setup WNS / TNS
     - BC hold WNS / TNS
     - Unrouted nets
     - Router DRC
     - Flow time s
     - Layout check
     - Equivalence
   * - ery_pre_regs
     - 42172
     - 6114
     - 11570
     - 50322
     - 510.1 / 0.0
     - 49.3 / 0.0
     - 1235.1 / 0.0
     - 12.0 / 0.0
     - 0
     - 0
     - 226
     - pass
     - equivalent
   * - ery_pre_lane_zero
     - 7461
     - 1070
     - 1287
     - 8624
     - 867.7 / 0.0
     - 27.4 / 0.0
     - 1620.3 / 0.0
     - 13.7 / 0.0
     - 0
     - 0
     - 144
     - pass
     - equivalent
   * - ery_pre_frame
     - 3967
     - 566
     - 955
     - 4550
     - 823.0 / 0.0
     - 25.1 / 0.0
     - 1618.0 / 0.0
     - 14.8 / 0.0
     - 0
     - 0
     - 139
     - pass
     - equivalent
   * - ery_pre_input
     - 1065
     - 164
     - 349
     - 1408
     - 1209.0 / 0.0
     - 22.5 / 0.0
     - 1350.9 / 0.0
     - 13.1 / 0.0
     - 0
     - 0
     - 120
     - pass
     - equivalent
   * - ery_pre_spy
     - 141
     - 706
     - 20
     - 442
     - 1233.0 / 0.0
     - 45.0 / 0.0
     - 1599.5 / 0.0
     - 11.5 / 0.0
     - 0
     - 0
     - 123
     - pass
     - equivalent

The area of ``ery_pre_spy`` includes its two macros, 688 um2 by their Liberty area.

Preprocessor netlist simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of ``make synth-pre`` of commit 33b029b (release 1.0) was simulated by ``make
gate-sim-pre`` with the ASAP7 cell models and the macro model of ``syn/sim``, without timing. Every register
starts unknown, and so does every word of the spy RAM.

.. list-table::
   :header-rows: 1

   * - Test (``make gate-sim-pre``)
     - Result
   * - ``syn/sim/ery_pre_reset_x_tb.sv``: reset held 16 cycles, with every output checked low
       in reset. After reset, strobes every 10 cycles with ``bc0`` on the first, the ADC port
       idle, and reads of ``IDENT``, ``STATUS``, ``MISSING_FRAMES`` and spy word 0.
       ``core_valid``, ``core_start``, ``halo_valid``, ``halo_start``, ``pready`` and
       ``pslverr`` are checked known on each of 400 cycles, ``core_data`` and ``halo_data``
       zero while their valid is low, every read answered within 32 cycles with known data,
       and at least one core frame started
     - Passed (39 core frames, 4 reads)
   * - ``tb_l1pre`` with the case ``pre_basic`` (160 crossings, 167 core and 164 halo frames
       compared word by word, 198 APB writes, 71 reads, 15 reset cycles checked)
     - Passed
   * - ``tb_l1pre`` with the case ``pre_spy``, by ``make -o synth-pre gate-sim-pre
       PRE_GATE_CASE=pre_spy`` on the netlist of commit f9e884a, before the input unit kept one waiting frame (1,500 crossings, 2 captures, 1,713 core and
       1,710 halo frames, 202 APB writes, 1,164 reads, 18 of them during a later capture)
     - Passed

The reset test was also run on the RTL of a tree in which the input, frame, register and spy
units were still empty, and it failed there on unknown controls and on the missing frames.

Not run
-------

The following was not run, and it is not counted as passed.

.. list-table::
   :header-rows: 1

   * - Item
     - State
   * - Layout of the whole block
     - Not run. The block of release 2.4 has 992,505 cells, so it is laid out unit by unit.
       Paths between units are covered only by the port budgets of the constraints. The
       tightest path of its synthesis (commit 33b029b), from a sideband register of ``ery_seed``
       into the window sums of ``ery_win_sum``, meets the layout estimate by 28 ps.
   * - Layout of the whole global stage
     - Not run. ``ery_l1global`` of release 1.2 has 289,118 cells, so it is laid out unit by
       unit, and paths between its units are covered only by the port budgets of the
       constraints. The tightest path of its synthesis (commit 33b029b), a step of the MHT
       CORDIC, meets the layout estimate by 10 ps.
   * - Layout of the whole preprocessor
     - Not run. ``ery_l1pre`` of release 1.0 has 102,842 cells, so it is laid out unit by unit,
       and paths between its units are covered only by the port budgets of the constraints. The
       tightest path of its synthesis (commit 33b029b), from the launch register of
       ``ery_pre_frame`` into the CRC, meets the layout estimate by 13 ps.
   * - Lanes 1 to 7
     - Not laid out. Lane 0 stands for them, since they differ only in ``LANE``.
   * - Other cases on the netlists
     - Not run. The block netlist runs only the case ``basic_n3``, the global netlist only
       ``gl_basic`` and the preprocessor netlist only ``pre_basic``, each beside its start from
       unknown state. ``pre_spy`` was also run once on an earlier preprocessor netlist
       (commit f9e884a), outside ``make pnr``.
