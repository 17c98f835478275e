Verification
============

The block is verified against one transaction-level reference model, written from the
*Interface specification* and the *Algorithm specification* without reference to the RTL.
Where the model and the RTL disagree, the specification decides which one is fixed.

Reference model
---------------

``dv/model`` holds a bit-exact fixed-point model and a float model of the trigger path,
written with NumPy, and a cycle-level model of the links, timing, menu switch, registers and
readout. ``dv/model/README.rst`` is its user guide. The model writes the vectors of each
top-level case and compares the design's output with them, and its own tests
(``dv/model/tests``) run in ``make test``:

* the window sums against ``scipy.ndimage.correlate`` and the seeds against
  ``scipy.ndimage.maximum_filter`` with the two half-footprints of the tie rule, for every
  window size;
* the six-instance ring with every tower saturated, which has exactly one seed;
* the six-instance ring with a row plateau over the 24 columns of instance 0, which has the
  two seeds stated in the *Algorithm specification*;
* the accuracy target: fixed-point jet ET within 2 % of the float model for jets above
  20 GeV, in at least 99.5 % of jets, at each window size (N = 3, 5, 7 and 9) under heavy
  pileup. Each size has its own generated events, with jet energies set for that size, and
  every miss is printed. The target is measured with random gains and offsets and with set
  calibrations that leave the same fraction of an LSB on every part (unit gain with offsets
  of +16, +8, +24, +1, +31 and -16 at 1/1024 GeV, gain 0x210), with pileup subtraction on and
  off (``test_cal_accuracy.py``);
* the tau cone sums against ``scipy.ndimage.correlate`` and the tau seeds against
  ``scipy.ndimage.maximum_filter`` over 3 x 3, for every cone size;
* worked examples of the ring pileup at eta 0, eta 31 and inner rows, and of an isolation
  exactly on the cut and one LSB either side;
* the float taus: each difference of tau ET, cone sum, ring pileup and isolation between the
  float and fixed-point models within the bound of the roundings that enter it, and every
  isolation flag that differs lying within that bound of the cut;
* the intent of every tau case (``test_tau_cases.py``): each case is run through the model,
  which must show what the case claims, for example a tau exactly on the cut, a core tower
  that seeds only without its halo neighbour, or more candidates than slots;
* the large-radius rule against a second implementation in plain loops written from the rule
  text (``test_lrjet_rule.py``), on 4,000 random jet lists on small eta and phi grids, so that
  chains, equal sums, clipped sums and empty lists occur, on whole crossings with overlap
  removal and random jet counts, and on worked examples: a pair on the cut and one count
  beyond it, the A-B-C chain, each rounding of the 1/8 GeV field and the clip boundary;
* the large-radius accuracy: the 17-bit ET within 2 % of the float ET for large-radius jets
  above 20 GeV, in at least 99.5 % of them, at N = 3, 5, 7 and 9, with every miss printed;
* the intent of every large-radius case (``test_lrjet_cases.py``) and of every tau resync
  case (``test_tau_resync_cases.py``), each run through the model, which must show what the
  case claims;
* the resync burst cases against the crossing timing rules (``test_resync_bursts.py``): the
  resyncs and strobes of each script are played again by the rules of the specification, and
  every crossing's start, sequence number and loss must match the model's, as must the bad-link
  mask of 0xFFFFFF of every crossing read after a resync that followed its start;
* the out-of-time rejection against a second implementation in plain loops written from the
  rule text (``test_oot_rule.py``), tower by tower and on the counts of beat 9, on 300 random
  crossings with random gains, offsets, hot masks, bad links, saturated parts, modes and
  thresholds, three quarters of them with a flagged tower placed exactly on ``32 * OOT_THR`` or one
  unit below it. The frame with rejection must equal the frame of the reference towers fed
  through the model without timing bits. Worked examples give the threshold and one unit below
  it, ``OOT_THR`` = 0 and 1, each mode, saturated and clamped parts, the ``below`` flag of a
  rejected tower, masked, bad and halo towers, and all 512 core towers rejected at full scale;
* jet merging against a second implementation in plain loops written from the rule text
  (``test_lrmerge_rule.py``), on 300 random rings of six instances whose jets share a few ET
  and eta values, so that ties, merged seeds and subjets, the 5/0 wrap, clipped counts and
  absent sides occur, with the neighbour words and the absent sides compared as well. With
  merging off every instance must give the local rule alone. Worked examples
  (``test_lrmerge_fixed.py``) give the A-B-C example, ties, the wrap, both clips, the reach
  of 8 columns across a boundary and inside one instance, an unassigned subjet and the check
  word of the reset menu (0xD8A6). The large-radius accuracy target is measured with merging
  on over whole rings at N = 3, 5, 7 and 9. The intent of every merging case is checked in
  ``test_lrmerge_cases.py``, and every ``lrj_`` case must give the local rule's beat 8. For
  ``lrm_short_lock`` the test plays the ring again cycle by cycle and checks, in every
  instance, the words of the last crossing before each short lock and the empty cycles of the
  crossing that the lock loses;
* the intent of every out-of-time case (``test_oot_cases.py``), each run through the model,
  which must show what the case claims, for example a tower on the threshold that one more
  LSB of ``OOT_THR`` would reject, or a rejected tower that gives the same row density as a
  raw zero tower and another density than a masked one;
* the anomaly score against a second implementation in plain loops written from the rule text
  (``test_anomaly_rule.py``): the regions from a calibrated image, both layers, the clips, the
  flag, the saturated bit and ``ENABLE``, on 3,000 random networks with shifts of 0 to 15 and
  biases and offsets up to their limits, each edge (ReLU, clips, saturation, flagged or not)
  reached at least 50 times, and on 200 raw crossings with hot-masked and bad-link saturated
  towers and out-of-time rejection. A NumPy matrix product ``W @ x + b`` cross-checks the
  model's layer-1 sums in every crossing of every ``an_`` case, and worked examples give one
  region lit, rounding ties, both ReLUs, the 255 and 65535 clips and the weight word layout;
* the intent of every anomaly case (``test_anomaly_cases.py``), each run through the model,
  which must show what the case claims, for example a score exactly on the threshold, the
  65535 clip, a masked stuck tower whose region stays below 1023, refused weight writes and
  rewritten words that change later scores, weight writes that act inside short locks, and
  table writes cut by a reset whose words are read as either of exactly two values. The same
  file writes ``olr_reset_write`` and checks it;
* the example weight set (``test_anomaly_example.py``): the committed set equals what
  ``scripts/anomaly_weights.py`` writes, and the flagged fractions that ``make
  anomaly-scores`` prints are measured again with the model and with a separate NumPy
  network.

Top-level testbench
-------------------

``dv/tb`` holds a module-based testbench with a bus-functional model for each port: the
timing source, 24 link models with skew and every link fault, an APB4 master, an accept
driver, an AXI4-Stream sink with random ready and a model of the neighbour ports. One
instance with all of its models, its script player and its scoreboard forms a harness
(``tb_harness.sv``), and ``tb_l1calo`` runs one harness. A scoreboard checks every trigger
frame at its exact cycle and every readout event, and checks that no crossing is lost,
duplicated or reordered. The model lists every frame that a reset cuts, with the beats sent up to
the one due in the first cycle of the reset, because the trigger output still carries that beat.
The scoreboard compares the number of beats sent and every beat sent of such a frame, and a frame
that the model lists neither whole nor cut fails, also when a reset cuts it. It measures the
latency from the last payload word of the latest link, which must be ``LATENCY`` (72 cycles)
with ``ALIGN_DELAY`` at its smallest good value and never above 80 cycles. ``dv/model/compare.py`` then writes a structured mismatch
report (crossing, position, expected, actual, menu) and checks the invariants: every jet is a
local maximum under the tie rule, every tau is a local maximum of tower ET over 3 x 3 under
the same rule, and a jet is removed if and only if a qualifying e/gamma lies within the cut.
For the large-radius jets of each frame, with the menu of its crossing, it checks that no seed
lies within R of a higher-ranked seed among the jets of the frame, that no jet is counted in
two large-radius jets, that a large-radius ET is at least that of its seed jet, that the subjet
count equals the members, and that the list is in order of ET. Every run has the bound checkers of ``rtl/chk`` and the port assertions
on, and a few runs start the design from a random state.

In every case with accepts or resets, the busy check (``dv/tb/tb_busy_chk.sv``) counts the
derandomizer occupancy at the ports and compares ``busy`` with the occupancy rule in every
cycle, the first cycle after a reset included. It also checks the number of dropped accepts
against the model. It cannot follow a resync or a strobe phase step
(``doc/known_issues.rst``).

The scoreboard pairs each expected frame with a lock by the lock number that the model writes
on its line of ``expect.txt``. It numbers its own locks from the crossings it plays, opening
one at every crossing with sequence number 0 and after every reset, and takes the cycle of each
crossing of a lock from the lock's first crossing. The run fails when its count of locks
differs from the model's. The format is given in ``dv/model/README.rst``.

The neighbour model (``dv/tb/tb_neighbour.sv``) takes ``F(n)`` of every crossing that has a
frame from the scoreboard. The scoreboard places the frames of each lock from the testbench's
own strobes, because crossings go on without a strobe once the phase is locked, and the harness
passes the frame cycle of each crossing of ``neighbour.txt`` on as soon as a crossing of its lock
has been played. The neighbour model drives ``nb_low_in`` and
``nb_high_in`` with the input words of ``neighbour.txt`` in cycles ``F(n) - 10`` and
``F(n) - 4``, and with zero in every other cycle. In those two cycles it compares both outputs
with the expected words, reports the first header field or slot that differs, and writes what
it saw into ``neighbour_actual.txt`` for ``compare.py``. In every other cycle both outputs must
be zero, and from the second cycle of a reset both outputs must be zero in every cycle. A word
outside those cycles is accepted only when a reset starts after it and no later than the last beat of its crossing's frame, which the word's kind places 10 or 4 cycles after the
word, and the words of crossings whose frame falls after the end of the
scoreboard's frame window are not compared. The crossings of ``neighbour.txt`` must be those of the frames
of ``expect.txt``. A case without a ring drives all-zero words, so an instance with merging on
sees both sides absent.

The ring testbench (``tb_ring``) wires six harnesses into a ring as the table of *Interface
specification*, "Neighbour ports", gives, and plays ``inst0`` to ``inst5`` of a ring case's
vector folder. The six instances share the clock, the strobe and ``bc0``, and each has its own
reset, links, APB master, accept driver, sink, scoreboard and recorded output. The strobe and
``bc0`` follow the script of instance 0, and the run fails in any cycle in which another
instance's script asks for a different strobe. Every instance starts its traffic in the same
cycle, the latest that any of them plans after its setup. The input columns of
``neighbour.txt`` are not driven but compared: in cycles ``F(n) - 10`` and ``F(n) - 4`` of
every crossing with defined content, the words that each instance takes on ``nb_low_in`` and
``nb_high_in`` must equal its input columns. The output words of each instance are checked
against its own file, which lists the crossings of its cut frames too. The words that a reset
instance sends for a crossing whose frame it never starts, the word of the reset's first cycle
included, are checked in the two neighbours that take them. The latency of the ring is counted
from the latest link of all six instances. It must be the same for every instance and equal ``LATENCY`` with ``ALIGN_DELAY`` at its smallest
good value for the ring, and every instance must see its frames within 80 cycles of its own
latest link. When the instances run with different ``ALIGN_DELAY`` values, as in
``lrm_align_mismatch``, the ring latency is not specified, so only each instance's own
scoreboard checks its latency and the log says so. A ring run passes only when the testbench
passes and ``compare.py`` passes on all six instance folders.

``dv/tb/tests.txt`` and ``dv/tb/tests_long.txt`` run every case on the single-instance testbench, the merging cases with
both neighbours modelled through the inputs. ``dv/tb/tests_ring.txt`` runs four ring cases on
the ring testbench in ``make test``: the straddle of all six boundaries
(``lrm_ring_boundaries``), a neighbour in reset (``lrm_neighbour_reset``), the staggered
menu switch (``lrm_staggered_switch``) and resets of one instance at seven beats of a frame
(``lrm_reset_beats``). The other ring cases are listed in
``dv/tb/tests_ring_long.txt``, which ``make test-long`` runs and CI does not.

The chip testbench (``tb_chip``) instances the ring testbench and places one ``ery_l1global``
beside it. Input ``i`` of the global stage takes ``trig_valid``, ``trig_sof`` and ``trig_data``
of instance ``i``, and the global stage shares the ring's clock, strobe and ``bc0``. It has its
own power-on reset of 16 cycles and its own APB master. ``dv/tb/chip_chk.f`` binds the checkers
of the instances and of the global units and the cover points of
``dv/coverage/cover_global.sv``. The ring part is checked as on the ring testbench. The global
part plays the ``global`` folder of a chip case (``dv/model/README.rst``, "Chip cases"), whose
expected frames the global stage model computes from the ring model's instance frames. The
testbench checks:

* every global frame against the model field by field, with the bits that no field holds at
  zero, and ``gl_request`` against the model's request;
* that beat 0 of the global frame of crossing ``n`` comes in cycle
  ``S(n) + FRAME_DELAY + GL_LATENCY``, exactly 40 cycles after beat 0 of each input that the
  model takes for that crossing;
* that ``gl_valid`` is high for 10 consecutive cycles from ``gl_sof``, ``gl_data`` is zero
  without ``gl_valid``, and ``gl_request`` comes only with ``gl_sof``;
* that every arm, ``FRAME_DELAY`` write and resync lands in the crossing of its script line;
* ``REQUEST_COUNT``, ``FRAMES_SKIPPED``, ``INPUT_MISSED``, ``ACTIVE_MENU_ID`` and the counts of
  the conditions in use, read once every frame of the case is out.

A mismatch is reported as one line with the crossing, the beat of the field's lowest bit, the
field, the expected and actual values and the menu ID of the expected frame. The testbench
prints its progress every 25 frames, and a cycle watchdog stops the run when a frame or a read
is still missing 2,000 cycles after the last frame was due. The closing summary gives the
frames checked and the hits of the global cover points, because the simulator keeps no cover
count. ``dv/tb/tests_chip.txt`` runs ``chip_basic`` and ``chip_cut_beats`` in ``make test``,
and ``dv/tb/tests_chip_long.txt`` runs the other chip cases in ``make test-long``.
``chip_cut_beats`` is in the short list because its run is about as long as that of
``chip_basic``: 52 s alone, and 123 s against 115 s for ``chip_basic`` when the two ran side by
side (``dv/run_tests.py`` with 2 jobs).

.. list-table:: Top-level cases (``dv/tests/cases``)
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Purpose
   * - ``basic_n3``
     - Random events at N = 3 with light pileup, overlap removal off, identification registers read at start
   * - ``cal_half_lsb_n7``
     - Unit gain and offset +16 on every calibration row, N = 7, subtraction off, light pileup
       with jets of 20 to 40 GeV. The generator checks the accuracy target on the jets of the
       frames
   * - ``chip_basic``
     - Random jets and e/gamma over a running ring, with the instances and the global stage switching together to a global menu of every condition type, prescales of 0 to 3 and an eta window
   * - ``chip_cut_beats``
     - Each instance reset twice under traffic, the resets starting in the cycles of beats 0 to 9 of one of its frames, so the global stage cuts an input at each of beats 1 to 9 and takes the frame whose reset starts at beat 9 whole. Two frames have two inputs cut at different beats, one of them beside an input reset at its beat 9, and each instance is absent until its run menu is switched in again
   * - ``chip_cut_inputs``
     - Instances 0, 1, 2, 4 and 5 reset one after another in the cycle of a frame's beat 0, so the global stage cuts each of those inputs at beat 1 and then shows it absent until its run menu is switched in again
   * - ``chip_instance_reset``
     - Instance 3 reset alone under traffic and back on the reset menu with a saturated tower that its run menu masks. The global stage takes its beat 0 in the first reset cycle and cuts it, then shows the input absent by its lock and by its menu ID until its run menu is switched in again, with no MET pass
   * - ``chip_staggered_arm``
     - Three instances and the global stage arm before an orbit boundary and three after, so inputs 3 to 5 are absent and counted for one orbit and no frame mixes the two menus
   * - ``chip_random``
     - 552 crossings of random traffic with the anomaly score on, two global menus of 21 enabled conditions, and a raise and lowering of ``FRAME_DELAY`` that makes the inputs absent and skips one crossing
   * - ``counter_clear``
     - A strobe phase step of 3 cycles, with COUNTER_CLEAR one cycle before a STROBE_ERRORS and BC0_ERRORS increment and in its cycle, the counters read on both sides, then a resync
   * - ``egamma_cuts``
     - Electrons exactly on the H/E, isolation and ET cuts and one step either side
   * - ``gain_near_two``
     - Gains near 2 on unsaturated towers near full scale, clamped at full scale
   * - ``halo_edges``
     - Seeds in the halo columns and on the padded eta edges at N = 9 and N = 3
   * - ``hot_halo``
     - Hot towers masked in the halo and the core next to large deposits
   * - ``link_control``
     - Link 3 disabled for ten crossings under faults, re-enabled and relocked, REALIGN relocks every link, COUNTER_CLEAR with the counters read before and after, then counting resumes. A REALIGN, a LINK_ENABLE clear and a LINK_ENABLE set each take effect at every offset from 4 cycles before to 4 cycles after a header, on links at six header phases, with LINK_LOCKED read every cycle until all links have relocked, the errors of the cut frames read back, and the crossings read in the cycle of the write and the next checked. COUNTER_CLEAR lands in the cycle of a MISSING, a CRC and an L1A_COUNT increment and one cycle before one, and link error counts are read in the cycle of their count and the next, for a missing header, the first of two stray starts after it and a CRC error. Busy is checked every cycle
   * - ``link_drop_spurious``
     - One dropped frame and one spurious start flag
   * - ``link_faults``
     - Every link fault code on its own link, twice, a disabled link counts nothing
   * - ``link_first_header``
     - Bit errors in the first frame after the crossing ID locks, each link locks on its next good frame
   * - ``link_silent``
     - One link silent for more than an orbit, then back without a relock
   * - ``lock_skew_zero``
     - Links whose header arrives in the cycle of the strobe that locks the crossing ID
   * - ``long_readout_target``
     - The readout target: random accepts averaging 1 in 40 crossings with a spacing of at least
       3, sink ready 50 %, over 10,000 crossings. No accept may be dropped. The log gives the
       accepts, the events sent, the drops and the largest derandomizer occupancy, counted at
       the ports, and busy is checked every cycle
   * - ``long_throughput``
     - Every tower of the ring saturated for 10,000 consecutive crossings, then random events,
       with random accepts, busy checked every cycle and merging on. The ring is modelled, so the
       instance's inputs carry its neighbours' words. Rejection is on in mode 2 and every timing
       bit is set in the saturated crossings, so every core tower is flagged and none is rejected
   * - ``menu_refused``
     - Shadow writes and MENU_ARM refused while a switch is armed and in flight, illegal writes refused
   * - ``menu_switch_size``
     - A window size change from N = 3 to N = 9 with a calibration change at an orbit boundary under traffic
   * - ``menu_switch_threshold``
     - Two menu switches that change only one threshold each
   * - ``menu_switch_marked_group``
     - Five menu switches under traffic. The switching crossing, the two before it and the two
       after it carry deposits in eta rows 0 to 3, and most also in rows 28 to 31, whose frame
       depends on every field the switch changes: the e/gamma seed and ET thresholds and cuts,
       ``SUM_TOWER_THR``, the jet seed and ET thresholds, ``HT_THR``, ``PU_THR`` with pileup on,
       the overlap-removal cut, priority and qualifiers, ``OBJ_COUNTS``, the calibration of rows
       0 to 3, hot-mask bits set and cleared in rows 0 to 3 and the window size. Some values are
       raised and others lowered. The generator refuses the case unless the switch falls on the
       listed crossing and each field alone changes the frame of the switching crossing (old
       value kept) and of the crossing before it (new value early), with all rows and with the
       row group alone
   * - ``olr_policies``
     - Overlap removal: electron priority, jet priority, each qualifier and removal off, on bank 1 loaded before traffic, delta-eta writes to a bank in use are refused
   * - ``olr_reset_write``
     - Nine resets under traffic, each while a write to delta-eta bank 0 (not in use) waits,
       with the reset 1, 2, 3, 4, 6, 9, 13, 16 and 19 cycles after the write's setup phase and
       overlap removal on bank 1. After release the whole row of the cut word is read back, the
       cut word must read its old value or the bytes written and every other word its own value,
       a bank 1 write or a read of the cut word has its setup phase in the first cycle, and the
       cut word is rewritten and read back once the menu is back on bank 1. Every frame is
       checked, so the bank 1 table, with the words written after release, decides overlap
       removal. Written by ``dv/model/tests/test_anomaly_cases.py``
   * - ``phase_step``
     - A strobe phase step of 3 cycles, then a resync
   * - ``pileup_heavy_off``
     - Heavy pileup with many jets of 20 to 30 GeV, N = 5, subtraction off
   * - ``pileup_heavy_on``
     - Heavy pileup with many jets of 20 to 30 GeV, N = 5, subtraction on
   * - ``plateau``
     - Flat plateaus of equal towers and full equal rows, instance 0, N = 5
   * - ``accept_seq_wrap``
     - Two accepts exactly 256 crossings apart at the same phase, each into an empty derandomizer,
       so both carry the same 8-bit sequence number. Both are served
   * - ``readout_bursts``
     - Bursts of 3 to 6 accepts at the minimum spacing of 3 crossings, sink ready 50 % and then 25 %, every accept is read out, none dropped, busy checked every cycle
   * - ``readout_consecutive``
     - Accepts in 8 consecutive crossings, two accepts in one crossing, then accepts in the last
       cycle of a crossing and the first cycle of the next, which are both served. Busy is
       checked every cycle
   * - ``readout_derand_full``
     - Eleven accepts at the minimum spacing of 3 crossings under a slow sink (ready 5 % from a
       fixed pattern) fill the derandomizer. Busy is checked against ``BUSY_THRESHOLD`` every
       cycle at the ports, the accepts past the eighth are dropped and counted in
       ``L1A_DROPPED``, the next accept taken carries the dropped flag, and ``BUSY_THRESHOLD`` is
       raised while the events drain. After a ``COUNTER_CLEAR`` and with ``BUSY_THRESHOLD`` at 8,
       four single events are sent where the ready pattern has no two ready cycles closer than
       3, so their last words fall in known cycles. ``STATUS`` and ``BUSY_CYCLES`` are read on
       both sides of a rising and a falling busy edge, ``EVENT_COUNT`` in the cycle of a last
       word and in the cycle after one, and ``COUNTER_CLEAR`` lands in the cycle of a last word
       and in the cycle before one. The ``_counts`` run plays the same vectors with another seed
       and without the busy comparison
   * - ``readout_overflow``
     - Derandomizer overflow with the sink held not ready, BUSY_THRESHOLD changed while full, then drained, the next event carries the dropped flag, busy checked every cycle
   * - ``readout_random``
     - L1 accepts at random, 1 in 40 crossings with a spacing of at least 3, sink ready 50 %, busy checked every cycle
   * - ``readout_resync_write``
     - Accepts after two resyncs, one a new lock 13 cycles after the last crossing start and one 7
       cycles after it, each 1 to 12 cycles before the beat 0 of the frame that its latency-buffer
       slot is still to receive. Every slot was written since the phase lock. An accept up to 4
       cycles before that beat carries the new frame and one 5 or more cycles before it the frame
       held, whole, with its own crossing ID, and every word of every event is compared.
       ``dv/model/tests/test_readout_resync_cases.py`` checks that rule on the model's events
   * - ``reset_first_cycle``
     - Two resets under traffic: an APB read held in reset never completes, an l1a in reset and one after release but before the phase locks are ignored, a whole STATUS read with its setup phase in the first cycle after release (BUSY set) and a BUSY_CYCLES read after it (zero), a strobe and a link header in that cycle, and an accept of a crossing never written since the reset, whose event carries zero frame words and crossing ID 0. Busy is checked every cycle
   * - ``reset_phases``
     - Reset in mid-traffic, released at each of the ten strobe phases, with a whole STATUS read whose setup phase is in the first cycle after each release. Phase 0 puts the strobe in that cycle too. Busy is checked every cycle
   * - ``reset_status_first_cycle``
     - The whole STATUS register read in the first cycle after each release, with busy checked every cycle. Since ``reset_phases`` reads the whole register too, the two cases play the same script
   * - ``resync_single_lock``
     - Three locks of a single crossing, each ended by a resync and followed by a short lock that
       a strobe without link frames opens 2, 6 and 9 cycles after its start. The short lock
       loses its first crossing, so the frame of sequence number 0 is followed by one of
       sequence number 1 from another lock
   * - ``relock_slots``
     - Five resyncs with the new lock's strobe and ``bc0`` 12 cycles after the crossing start
       before the resync's access phase, that crossing's sequence number at 3, 1, 2, 0 and 4 modulo
       8, ``ALIGN_DELAY`` 63, every link at lag 0 and link ``i`` at phase ``i`` mod 10. The
       crossings read after each resync share alignment slots with the new lock's first crossings,
       and every link is good from crossing 0 of each new lock
   * - ``relock_lost_crossing``
     - Four times, a resync 3 cycles after a crossing start and a strobe 2 cycles later, whose
       crossing is lost, then a second resync and a lock with ``bc0`` 14 cycles after that crossing
       start. The lost crossing and the new lock's crossing 0 have the same sequence number, and
       every link is good from that crossing 0
   * - ``relock_read_short``
     - A resync in the cycle of the read start of a crossing with sequence number 0 modulo 8, or in
       the cycle after it, with ``ALIGN_DELAY`` 41 and the new lock's strobe and ``bc0`` 1 to 3 or
       8 cycles later, seven times. Each new lock loses its crossing 0, and the links relock on its
       headers while the old crossing is read
   * - ``relock_read_late``
     - As ``relock_read_short`` with the new lock's strobe and ``bc0`` 8 to 11 cycles after the
       resync, so no crossing is lost
   * - ``resync_monitor_counts``
     - Twice, with timing bits on every link, a resync and a lock 14 cycles after a crossing start,
       then a resync cutting that lock's crossing 1 and a lock with ``bc0`` 7 cycles after it. The
       third lock's crossing 1 has its out-of-time counts ready before beat 9 of the second lock's
       crossing 1 is sent
   * - ``resync_burst``
     - Three resyncs 2 cycles apart, from 2 cycles after a crossing start, each followed by a
       strobe without link frames 1 cycle later, ``ALIGN_DELAY`` 63 and every link at lag 0. The
       seven crossings read after the first resync are sent with every link bad, the three short
       locks lose their crossings, and the last lock sends from sequence number 1
   * - ``resync_burst_random``
     - Seven bursts of 4 to 15 resyncs 2 to 5 cycles apart from random phases, each resync
       followed by a strobe before the next one, under random traffic, ``ALIGN_DELAY`` 63 and
       every link at lag 0. A phase step brings the links onto each burst's last lock, and the
       links relock on the next ``bc0``
   * - ``saturated_inst0``
     - Every tower saturated for many crossings at instance 0, N = 9 then N = 3
   * - ``saturated_inst3``
     - Every tower saturated for many crossings at instance 3, N = 9 then N = 3
   * - ``saturated_low_gain``
     - Saturated towers with gains below 1 stay at full scale
   * - ``seam_inst0``
     - Plateau at global phi 94, 95 and 0 with N = 3 seen by instance 0, the ring has its one seed at instance 5
   * - ``seam_inst5``
     - Plateau at global phi 94, 95 and 0 with N = 3 seen by instance 5, the ring has its one seed at instance 5
   * - ``skew_orbit_wrap``
     - Four crossings of skew between links across several orbit wraps with an orbit of 20
   * - ``spy_capture``
     - Tower spy read before any capture, then armed under traffic: capture of crossing ID 7 with two bad links, status bits, refused reads while armed, all 384 words read back, re-armed within the matching crossing itself and read back again. STATUS is read in every cycle from 4 cycles before to 14 cycles after the captured crossing's read start, spy RAM reads are placed at 1 cycle after the arming write and on both sides of the end of a capture, SPY_BCID is written 1 and 2 cycles after a read start, and a re-arm during a capture abandons it before all 384 words of the next capture are read back
   * - ``window_n5``
     - Random events at N = 5 with pileup subtraction on
   * - ``window_n7``
     - Random events at N = 7 with pileup subtraction on
   * - ``window_n9``
     - Random events at N = 9 with pileup subtraction on
   * - ``tau_cones_pu_off``
     - Random events with pileup and narrow deposits, tau cones of 5, 7 and 9 in turn, ring
       pileup off
   * - ``tau_cones_pu_on``
     - As ``tau_cones_pu_off`` with ring pileup on, which is non-zero at every tau sent
   * - ``tau_iso_cut``
     - Three taus with ``2^s x I - CUT x T`` of -1, 0 and +1, at N_c = 5 without pileup and at
       N_c = 7 with ring pileup and isolated taus only
   * - ``tau_halo_max``
     - Maxima in halo columns 3 and 20 beside, diagonal to and on the padded edge with core
       towers at phi 0 and 15, which seed only without them
   * - ``tau_cone_halo``
     - Taus at core phi 0 and 15 whose 9 x 9 cones take halo energy from columns 0 and 23, then
       7 x 7 cones that leave those columns out
   * - ``tau_eta_edges``
     - Taus at eta 0, 1, 30 and 31 under pileup, cones and ring pileup clipped by the padding
   * - ``tau_seam_inst0``, ``tau_seam_inst5``
     - Two-tower plateaus at global phi 95 and 0 seen by instance 0 and by instance 5, the ring
       has one tau for each, at instance 5
   * - ``tau_boundary_inst2``, ``tau_boundary_inst3``
     - Two-tower plateaus at global phi 47 and 48 seen by instances 2 and 3, one tau for each,
       at instance 2
   * - ``tau_saturated_inst0``, ``tau_saturated_inst3``
     - Every tower saturated at instance 0 and at instance 3 under two tau menus, then random
       events
   * - ``tau_counts``
     - More tau candidates than slots with tau counts of 4, 0 and 4
   * - ``tau_switch_accepts``
     - A switch from N_c = 5 without ring pileup to N_c = 9 with it at an orbit boundary under
       traffic and random accepts. The generator refuses the case unless both fields decide the
       marked crossing and the one before it. A second run uses another seed of the sink ready
   * - ``tau_bad_links``
     - Bad links zero columns inside the 9 x 9 cones of taus whose core columns are good
   * - ``tau_resync_sweep``
     - ``CTRL.RESYNC`` at 70 consecutive offsets, 20 to 89 cycles after the first crossing of a
       lock, so that it lands at every cycle of a waiting tau list. Each new lock follows after a
       strobe step of 0 to 9 cycles, some one crossing after the old lock's last
   * - ``tau_resync_meet``
     - ``CTRL.RESYNC`` 10 to 19 cycles after the first crossing of a lock and a new lock 0 to 9
       cycles later, so that the new lists of sequence 0 and 1 wait together with the old ones
   * - ``tau_resync_strobe``
     - ``CTRL.RESYNC`` whose access phase is in the cycle of a strobe, which starts no crossing,
       and a new lock 10 to 19 cycles later at every phase
   * - ``tau_resync_short``
     - ``CTRL.RESYNC`` between the start of a crossing and a strobe stepped 2 to 9 cycles late,
       so that the new lock starts 2 to 9 cycles after the last crossing and loses its first
       crossing. The resync follows a long lock, or a lock of three crossings whose shifted phase
       puts it at the remaining positions of a waiting tau list. Together they land at every
       position from 36 to 58 cycles after a read. No frame is expected for a lost crossing, and
       the new lock sends from sequence number 1
   * - ``lrj_cut_edge``
     - A pair of subjets exactly on the large-radius cut, joined, and a pair one count beyond
       it, apart
   * - ``lrj_chain``
     - Jets A, B and C in rank order, B within R of A and suppressed as a seed, C within R of B
       only, so C seeds
   * - ``lrj_thresholds``
     - A jet below the subjet threshold, not counted, and a subjet below the seed threshold that
       joins a seed and never seeds
   * - ``lrj_all_twelve``
     - All 12 jets in one large-radius jet, its ET clipped with the saturated bit set
   * - ``lrj_round_up``
     - Large-radius sums whose 1/8 GeV field rounds up
   * - ``lrj_equal_et``
     - Two large-radius jets of equal ET, ordered by the rank of their seeds
   * - ``lrj_olr_removed``
     - Jets removed by the overlap matrix, which are not subjets
   * - ``lrj_counts``
     - Large-radius counts of 0 and 4, and a large-radius threshold that lets one or two
       through, with beat 0 and beat 8 compared
   * - ``lrj_edges``
     - Seeds and members at eta 0 and 31 and at core phi 0 and 15
   * - ``lrj_saturated_inst0``, ``lrj_saturated_inst3``
     - Every tower saturated at instance 0 and at instance 3 with large-radius jets on
   * - ``lrj_switch``
     - A switch of ``DPHI2``, ``LRJ_DETA2`` and ``LRJ_CUT`` at an orbit boundary under traffic,
       with a pair that is joined under one menu and apart under the other, on the crossings
       either side of the switch
   * - ``lrm_ring_boundaries``
     - A large-radius jet across each of the six boundaries of a ring, the 5/0 wrap included,
       reported once by the instance with the larger piece, with the larger side swapped
       halfway
   * - ``lrm_abc``
     - The A-B-C example of the *Algorithm specification* across a boundary, 270 GeV with 3
       subjets, then the same jets with merging off
   * - ``lrm_dropped_whole``
     - A local seed with two members that is not kept and merges whole into the neighbour's
       seed, one member 16 columns from it
   * - ``lrm_unassigned``
     - An unassigned subjet that merges into the neighbour's seed, and two that have no seed
       within R and stay out
   * - ``lrm_tie``
     - Equal ET and eta across boundaries 1/2 and 5/0, decided by global phi alike in both
       instances, and a pair beyond the cut
   * - ``lrm_phi_7_8``
     - Pieces at core phi 7 and 8 of one instance, which go out on different ports and merge at
       different boundaries
   * - ``lrm_reach``
     - Pairs 8 and 9 columns apart across a boundary and inside one instance, with merging on
       and then off
   * - ``lrm_clips``
     - 16 subjets across a boundary clipped at 15, and a sum whose ET clips only after merging,
       with the saturated bit and no saturated tower
   * - ``lrm_saturated_ring``
     - Every tower of the ring saturated with merging on, one large-radius jet in instance 0
   * - ``lrm_neighbour_reset``
     - One instance of a running ring held in reset and armed again. Its neighbours flag and
       count the absent side, keep their own pieces and merge again after its switch, and the
       counters are read back
   * - ``lrm_reset_beats``
     - Instance 3 of a ring with merging on is reset for 30 cycles at beats 0, 1, 3, 5, 6, 7
       and 9 of a frame, seven times in one run, with large-radius jets across both of its
       boundaries over a random background, and armed again after each reset. Instances 2 and 4
       take the side of the crossing after the cut frame only when the reset starts at beat 6
       (its piece word) or later, and are absent, flagged and counted from the next crossing
       until instance 3 switches to the merging menu. The words they take, their large-radius
       lists and absent flags, the seven cut frames of instance 3 and its first frames after each
       reset are compared with the model, and the absent counters are read back
   * - ``lrm_reset_one_cycle``
     - Instance 3 of a ring with merging on is reset for a single cycle ten times, at phases 0 to 9
       of a crossing, and armed again after each reset, with large-radius jets across both of its
       boundaries over a random background. Each reset lands while the read side streams towers,
       and one while the large-radius stage holds a valid crossing. The cut frames, the first
       frames after each reset and the neighbours' words and lists are compared, and the case also
       runs on the ring testbench
   * - ``lrm_align_mismatch``
     - One instance on another ``ALIGN_DELAY``, whose words carry the crossing ID before. Both
       sides of its boundaries are absent, flagged and counted, and the counters are read back
   * - ``lrm_staggered_switch``
     - Menus armed on either side of an orbit boundary, with a reused menu ID and a cut that
       moves a pair across R. The boundaries between the two groups are absent on both sides
       for one orbit, and every jet of the ring is counted exactly once in every crossing
   * - ``lrm_latency_skew``
     - Random events on a ring whose latest links arrive over a spread of 8 cycles, with one
       ``ALIGN_DELAY`` for the ring and no absent side
   * - ``lrm_random``
     - Random events with about 80 jets over the ring, so that most jet lists are full and
       every boundary merges dropped seeds and unassigned subjets
   * - ``lrm_short_lock``
     - ``CTRL.RESYNC`` in every instance with merging on, between the start of a crossing and a
       strobe stepped 2 to 5 cycles late, at every resync offset before that strobe. Each new
       lock starts 2 to 5 cycles after the last crossing start and loses its first crossing,
       whose jet word would fall between the two words of the crossing before it. That crossing
       sends its jet word and its piece word, each with its own crossing ID, and takes both
       sides. No word is sent and no frame is flagged for the lost crossing, and
       ``MERGE_LOW_ABSENT`` and ``MERGE_HIGH_ABSENT`` read zero at the end. The resync cuts the
       links of the crossing before the lock, so its words carry no jets
   * - ``oot_modes``
     - Flagged towers below, on and above ``OOT_THR`` under modes 1, 2 and 0 in turn, each mode
       deciding the objects of the frame as well as beat 9. Then an ``OOT_CFG`` write of mode 3
       is refused, and an ``OOT_THR`` write with bits set above bit 13 is taken and reads back
       without them
   * - ``oot_threshold_edge``
     - Flagged towers whose exact ET is exactly ``32 * OOT_THR`` (kept), one unit below it
       (rejected, with a rounded ET equal to ``OOT_THR``) and one unit above it, in EM, HAD and
       both parts
   * - ``oot_saturated``
     - Flagged towers with the EM part, the HAD part or both saturated, kept under mode 2 and
       under mode 1 at ``OOT_THR`` = 16383, beside flagged towers clamped at full scale without
       saturation, which are rejected
   * - ``oot_halo``
     - Flagged halo towers inside the 9 x 9 windows of core jets at phi 0 and 15. They change
       the core jets and never the counts
   * - ``oot_hot_masked``
     - Towers with both the timing bit and the ``HOT_MASK`` bit set, in the core and the halo,
       which are never flagged
   * - ``oot_pileup_zero``
     - Rejected towers above ``PU_THR`` with pileup subtraction on. Each enters its row density
       as a zero tower below ``PU_THR``
   * - ``oot_bad_links``
     - Timing bits on every link, with core and halo links bad by a payload CRC error, a header
       bit error with a CRC error, a wrong crossing ID and a source error. The bad links' bits
       are not counted
   * - ``oot_skew_max``
     - ``ALIGN_DELAY`` = 63 with arrival offsets up to 52 cycles and random timing bits on every
       link that differ from one crossing to the next
   * - ``oot_switch``
     - Switches of ``OOT_THR`` and of the mode (1 to 2, 2 to 0 and 0 to 1) at orbit boundaries
       under traffic. The generator refuses the case unless each changed field decides the
       switching crossing and the one before it, in rows 0 to 3 and in rows 28 to 31
   * - ``oot_counter_clear``
     - ``OOT_REJECTED`` read before and after three ``COUNTER_CLEAR`` writes whose access phase
       is one cycle before, in and one cycle after the cycle of beat 9 of a crossing
   * - ``oot_spy``
     - A spy capture of a crossing with timing bits and three bad links, read back with the 24
       ``SPY_TIMING`` words. The bad links read zero and the rejected towers show their raw
       counts
   * - ``oot_random_off``, ``oot_random_below``, ``oot_random_all``
     - Random events with random timing bits in modes 0, 1 and 2, with pileup subtraction, hot
       towers, bad links or saturated towers, and random accepts
   * - ``an_one_hot``
     - One region lit per crossing with one-hot weights, so every one of the 32 inputs reaches
       the score alone
   * - ``an_relu``
     - Sums below zero clipped by the hidden ReLU and by the output ReLU
   * - ``an_extremes``
     - Every region at 1023 with weights of 127 and of -128 and biases at their limits, so the
       accumulators reach their largest and smallest values
   * - ``an_threshold``
     - A score exactly on ``ANOMALY_THR`` and one LSB below, and a rounding tie
   * - ``an_clip``
     - Scores exactly at 65535 and clipped to it
   * - ``an_saturated``
     - Saturated towers force their regions to 1023 and set beat 9 bit 81
   * - ``an_hot_masked``
     - A hot-masked tower stuck at raw 255, whose region is not forced to 1023 and does not
       set the saturated bit
   * - ``an_oot_rejected``
     - Out-of-time rejected towers left out of their regions
   * - ``an_weight_writes``
     - Weight words written and read back under traffic with varied byte strobes, refused to
       the bank in use and to both banks while a switch to the other bank is armed and in
       flight, and rewritten words that decide the scores after the switch back
   * - ``an_reset_write``
     - Eight resets under traffic, each while a write to weight bank 0 (not in use) waits, with
       the reset 1, 3, 6, 9, 12, 15, 17 and 19 cycles after the write's setup phase and the
       score on bank 1. After release the whole row of the cut word is read back, the cut word
       must read its old value or the bytes written and every other word its own value, a bank 1
       write or a read of the cut word has its setup phase in the first cycle, bank 1 scores
       again from the next orbit, and the cut word is rewritten and read back. A switch to bank
       0 at the end lets the rewritten bank decide the scores
   * - ``an_short_lock``
     - Weight writes and reads across resyncs whose new lock starts 2 to 9 cycles after the
       last crossing start, every score checked and every word read back
   * - ``an_switch``
     - Bank and shift switches at orbit boundaries under traffic
   * - ``an_enable``
     - The score switched off and on by menu switches
   * - ``an_example_weights``
     - The example weight set of ``scripts/anomaly_weights.py`` over background crossings
       with some narrow high-ET deposits, and ``ANOMALY_COUNT`` read at the end

Every case but the ``chip_`` cases runs in ``make test`` on the single-instance testbench. The
``chip_`` cases run on the chip testbench alone, as listed above. Under the reset tau menu every
frame carries taus, so the
cases written before taus check beat 7 and the tau count of beat 0 too. Under the reset
large-radius menu every frame carries large-radius jets (the reset tables and cut put every
jet within R of every other), so every case checks beat 8 as well. ``long_throughput`` runs
10,000 saturated crossings with the reset large-radius tables and cut, with merging on and with
the anomaly score on random weights.
Every ``lrm_`` case is a ring case and also runs on the ring testbench, as listed above. Every
frame carries beat 9, which is zero in the cases without timing bits. Under the reset menu the
anomaly score is off, so beat 9 bits 81:64 and beat 0 bit 58 are zero in the cases written
before it, and they check that bit 59 stays clear.

Global stage testbench
----------------------

``tb_l1global`` (``dv/tb/tb_l1global.sv``) runs the global stage ``ery_l1global`` alone. It plays
the vectors of one global case cycle by cycle: ``rst_n``, ``bx_strobe``, ``bc0`` and the six
input ports come from the stimulus, and every APB transfer goes through the APB master of the
instance testbench with its exact setup cycle, its expected ``pslverr`` and, for a read, its
expected data. The testbench compares every output cycle up to the last cycle of the case. In
the 10 cycles of an expected frame each beat of ``gl_data``, ``gl_valid``, ``gl_sof`` and
``gl_request`` must match, and in every other cycle ``gl_valid``, ``gl_sof``, ``gl_request``
and ``gl_data`` must be zero. The first cycle of a reset is not compared, because the outputs of
that cycle still come from before the reset. In the later cycles of a reset ``pready``,
``pslverr`` and ``prdata`` must be low.

A frame that differs is reported field by field, one line for each field of the frame table
that differs, in this form::

    tb: MISMATCH crossing=43 bcid=11 beat=0 field="gl_request" expected=0x0 actual=0x1 menu=0x0101 cycle=1009

The run fails on any mismatch, on an APB response or read value that differs, on a transfer
that cannot start in its cycle, on a vector line that cannot be parsed, and when its APB
transfers are not done 2,000 cycles after the last cycle of the case. The log reports progress
every 100 frames and closes with the number of frames checked and the latency from ``E(n)`` to
beat 0 measured over every frame, which must be ``GL_LATENCY`` (40 cycles).

Vectors
~~~~~~~

``dv/model/gen_vectors.py`` hands a case whose ``kind`` is ``global`` to
``dv/model/gen_global.py``, which writes ``stim.txt`` and ``expect.txt`` into the case's vector
folder. The generator builds the six input streams directly in the instance's trigger frame
format, with the faults of the case, and plays the cycle-level rules of the global stage: phase
and ID lock, resync, ``FRAME_DELAY`` taken at each crossing start, the send and skip rule,
taking at ``E(n)``, cuts, the menu switch at an orbit boundary, resets and the cycle in which
each counter counts. For every sent crossing it calls ``GlobalStage.crossing`` of the model
for the frame content. Where a used input sends a list out of the instance's order, by a fault
or because a frame without its start bit lands inside the beats of a taken input, the generator
writes a compare mask that leaves out that global list, and MHT with the jet list. The fields of a case file are listed in ``dv/model/README.rst``.

.. list-table:: Lines of the global vector files
   :header-rows: 1
   :widths: 15 85

   * - Line
     - Meaning
   * - ``P end <c>``
     - Last cycle compared (``stim.txt``).
   * - ``Z <c> <n>``
     - ``rst_n`` low for cycles ``c`` to ``c + n - 1``. The case starts with ``Z 0 16``.
   * - ``S <c> <b>``
     - ``bx_strobe`` high in cycle ``c``, with ``bc0`` when ``b`` is 1.
   * - ``B <id> <hex>``
     - A 128-bit beat, numbered from 0 in each file. Beat 0 is zero.
   * - ``I <c> <v> <s> <id0> .. <id5>``
     - ``in_valid`` and ``in_sof`` (hex) and the beat of each input in cycle ``c``. Cycles without
       a line drive zero.
   * - ``W <c> <addr> <data> <strb> <err>``
     - Write with its setup phase in cycle ``c`` and its expected ``pslverr``.
   * - ``R <c> <addr> <data> <mask> <err>``
     - Read with its setup phase in cycle ``c``, its expected data and ``pslverr``.
   * - ``X <c>``
     - Cycle not compared (``expect.txt``), the first cycle of each reset.
   * - ``K <c> <m0> .. <m9>``
     - Compare mask of the frame whose beat 0 is in cycle ``c``, one beat of the dictionary for
       each beat. A clear bit is not compared.
   * - ``F <c> <e> <n> <id> <r> <len> <b0> .. <b9>``
     - Frame of crossing ``n`` (counted from the start of the run) with crossing ID ``id`` and
       request ``r``, beat 0 in cycle ``c`` and first input beat in cycle ``e``. Only the first
       ``len`` beats are compared, fewer than 10 when a reset or the end of the case cuts it.

Global cases
~~~~~~~~~~~~

``dv/tb/tests_global.txt`` runs every global case with ``dv/tb/gl_sim.f``. Each case loads its
first menu after the power-on reset and arms it once the crossing ID has locked, so the first
orbit runs on the reset menu and its inputs are absent. After the last source crossing the
stage keeps starting crossings with every input absent, and every counter is then read back.

.. list-table:: Global cases (``dv/tests/cases/gl_*.json``)
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Purpose
   * - ``gl_basic``
     - Random occupancy on all six inputs, a menu with every condition type and prescales 0 to
       5, each condition both passing and failing
   * - ``gl_ties``
     - Objects of equal ET across inputs and slots
   * - ``gl_ranks``
     - Rank patterns on all four lists: one input above the others, strict interleaving of the
       inputs both ways, full ties, a single object, and every other input empty
   * - ``gl_et0``
     - Valid objects of ET 0 beside empty slots, and object conditions at threshold 0 on empty
       crossings
   * - ``gl_full``
     - Full lists from every input, and every third crossing with the largest value in every
       field
   * - ``gl_absent_cut``
     - Each input absent by valid low, by start low and by a start without valid, cut at each
       beat 1 to 9 by valid low, by valid low for one beat and by a start bit, inputs 1, 2, 5
       and 10 cycles early or late, and data and start bits under valid low in idle cycles
   * - ``gl_wrong_ids``
     - A wrong crossing ID, instance ID or menu ID, or the locked bit clear, on one input and on
       several, with the fields that the stage does not take set at random
   * - ``gl_frame_delay``
     - ``FRAME_DELAY`` lowered and raised under traffic in both directions, writes on and one
       cycle before a crossing start, refused values, skipped crossings counted, an armed
       switch whose crossing ID 0 is skipped, and data under valid low in the gaps
   * - ``gl_windows``
     - Eta window edges, each minimum count 1 to 4 for each object type, and the isolation and
       H/E flags
   * - ``gl_met_axes``
     - MET along each axis and octant boundary and one count off it, MHT from jet pairs on the
       same directions, ``MHT_JET_THR`` at and one above the jet ET
   * - ``gl_saturated``
     - Saturated sums and jets in one, some and all inputs, beside unsaturated full-scale sums
   * - ``gl_mass``
     - Dijet mass just below, at and above its threshold for four jet pairs with two row
       geometries loaded in turn, the minimum eta distance at and past the pair's distance, and
       tables at the ends of their ranges that clamp ``DM`` at zero and at its largest value
   * - ``gl_prescale_switch``
     - Prescales 0, 1, 2, 3, 7, 1000 and the largest value across four switches under traffic,
       refused shadow writes and arms, and ``ACTIVE_MENU_ID`` read on both sides of its change
   * - ``gl_reset``
     - Resets under traffic, while a switch is armed and while one is in flight, transfers in
       the first cycle after each, counters before and after, and inputs on the reset menu ID
   * - ``gl_reset_sweep``
     - A reset of one to three cycles at each cycle of a crossing, on the reset menu, with a
       status read in the first cycle after each
   * - ``gl_crossing_timing``
     - Resyncs under traffic with a short lock, missing strobes, a ``bc0`` off the orbit
       boundary, ``ORBIT_LENGTH`` written under traffic, and ``COUNTER_CLEAR`` and reads in the
       cycles around the increments
   * - ``gl_resync_edges``
     - ``RESYNC`` in the cycle of a crossing start, in the cycle before one, and in the cycle
       before a stray strobe whose short lock skips its first crossing
   * - ``gl_counter_edges``
     - Reads of each counter pinned to the cycle in which it counts and to the cycle after
   * - ``gl_registers``
     - Every register at its reset value, refused writes of every kind, reserved bits, and a
       menu written register by register and switched in
   * - ``gl_switch_edges``
     - Shadow writes, ``MENU_ARM``, ``STATUS`` and ``ACTIVE_MENU_ID`` pinned to the cycles around
       the last beat of a switch frame, and ``MENU_ARM`` in the cycle before and in the cycle of
       the start of a crossing with ID 0
   * - ``gl_switch_load_edge``
     - Crossings taken (first input beat) in L - 2 to L + 2 of the last beat L of a switch frame,
       placed by ``FRAME_DELAY`` raised under traffic, while every shadow field that the frame
       shows is rewritten from L or L + 1 and armed again. One switch arms in L + 6, so that the
       next starts in L + 8 while the last crossing of the old menu is taken in L + 10. Written
       by ``scripts/gen_gl_switch_load_edge_case.py``, and its description lists every placement
   * - ``gl_list_order``
     - Inputs whose lists break the instance's order. The frame is compared without the lists
       and MHT, which the specification leaves undefined, and every other field must hold
   * - ``gl_list_order_sparse``
     - Inputs out of order that send few objects, so that the slots from the count on must stay
       zero
   * - ``gl_mass_cosine``
     - A jet pair on a rounding step of ``DM`` and on the mass threshold at every phi distance
       from 0 to 48, written by ``scripts/gen_gl_mass_cosine_case.py``
   * - ``gl_soak``
     - 2,000 crossings of random traffic with random input faults in 4 % of the crossings, and
       ``FRAME_DELAY`` writes, menu loads and switches, clears, counter reads, resyncs and source
       menu changes at random ticks
   * - ``gl_saturated_10k``
     - 10,000 consecutive crossings with full lists, every tower-derived field saturated and
       all 32 conditions enabled

``gl_saturated_10k`` is the throughput target of the global stage: 10,000 consecutive
crossings, none lost and every frame checked. ``make test`` runs every global case with the
bound checkers of the global units (``dv/tb/gl_sim_chk.f``), and three of them again from a
random start state of the global stage (``@gl-random-init``).

To run one case, generate its vectors and run its line::

    make build/vectors/gl_basic/expect.txt PYTHON=/path/to/python
    python3 dv/run_tests.py --sim '<simulator command>' --filter gl_basic dv/tb/tests_global.txt

The simulator command is ``SIM_CMD`` of ``tools/tools.mk``. The testbench also builds and runs
with Verilator.

A test line can ask for a simulator option with ``@name``, for example ``@gl-random-init``.
The runner takes the option's text from the environment variable ``ERY_SIM_OPT_<NAME>`` (here
``ERY_SIM_OPT_GL_RANDOM_INIT``), which ``tools/tools.mk`` exports. When you run
``dv/run_tests.py`` outside make, export these variables yourself. A test whose variable is not
set is not run and fails with the variable's name in its log and in the list of failures at the
end of the run, and the other tests go on.

Unit testbenches
----------------

The hardest units have testbenches of their own, each with an independent model written in
the testbench from the specification.

.. list-table::
   :header-rows: 1

   * - Unit
     - Testbench
     - Tests
   * - ``ery_link_rx``
     - ``dv/unit/link_rx``
     - Every link error alone and mixed, skew across orbit wraps, silent links, dropped
       frames and stray starts, the first-header bit error, realign, reset at every strobe
       phase, phase steps, the menu marker and random faults. Every header carries random
       timing bits, which are checked in every row group, and flipped timing bits make a
       frame bad, also with every link at the smallest offset and the largest delay.
       Relocks whose old reads follow the new lock's first frames, and bursts of 3 to 15
       resyncs 2 to 5 cycles apart at the largest delay, each read after a burst checked
       against the reads that the resync rules give.
   * - ``ery_win_sum``, ``ery_pileup``
     - ``dv/unit/win_pileup``
     - The jet windows and the pileup on one calibrated stream that the testbench drives, against
       a loop model of the exact-ET rule. A 7 x 7 window over one 20 GeV tower among parts at
       unit gain and +16 offset, which must read 689, every core tower saturated and below
       threshold (the largest density), every part rounded up, and zero towers. Then random
       crossings of four shapes (pileup-like parts, half-LSB offsets, parts up to full scale with
       saturated ones, parts that round up), with random window size, pileup enable, thresholds
       of 0, 16383 or 1 to 80 and masked towers, 2 to 6 idle cycles apart. Windows, saturation
       flags, densities and jet ET are checked in every group.
   * - ``ery_sort``
     - ``dv/unit/sort``
     - Random keys, equal ET, ties, fewer candidates than K, none, exactly K, every slot full,
       back-to-back crossings and reset, for both list sizes.
   * - ``ery_olr``
     - ``dv/unit/olr``
     - Objects on the cut and one step either side, every policy, several e/gamma on one jet,
       few objects, table writes racing the matrix and bank changes.
   * - ``ery_readout``
     - ``dv/unit/readout``
     - Registers and refusals, the menu switch, every frame beat, the readout stream with
       random ready, the full derandomizer, counters and the spy. The tau list hold against a
       record of the crossings sent, over resyncs, short locks and sequence wrap. Beat 8
       with large-radius counts of 0 to 4 and a count switch, and with about one crossing in
       three left without its list, whose frame must show an empty beat 8 and no absent side
       (``readout_lrj_missing``). Beat 9 from random counts, the
       out-of-time registers and their refusals, ``OOT_REJECTED`` with a ``COUNTER_CLEAR``
       one cycle before, in and after an addition, and the ``SPY_TIMING`` words. Scores in
       beats 0 and 9, with frames whose score is missing or carries another crossing's tag,
       and ``ANOMALY_COUNT`` (``readout_scores``). The anomaly registers, their reset values
       and refusals under a switch, and the weight window against a responder with 1 to 20
       wait states that refuses nothing itself, so every refusal comes from the register
       file. The saturating counter at 4 and 6 bits, which reach their largest value within the run,
       with random additions, clears and a reset (``readout_counter``).
   * - ``ery_lrjet``
     - ``dv/unit/lrjet``
     - The cut edges, the chain, all 12 jets in one large-radius jet, list order and cut, a
       menu switch in which one pair crosses the cut, random crossings with menu switches,
       crossings 1 to 10 cycles apart and reset under traffic, all against a loop reference
       in the testbench.
   * - ``ery_lrmerge``
     - ``dv/unit/lrmerge``
     - A ring of six units with the entries of the local rule computed in the testbench. A
       24-seed chain of blocking seeds at every boundary, then random crossings with straddling
       jets, ties across a boundary, clipped counts and ETs, menu switches of the whole ring or
       of some units, units that miss a crossing or are held in reset for a few crossings,
       crossing-ID mismatches, and faults on single words (check word, crossing ID, kind and
       valid bit). Pairs of crossings 1 to 6 cycles apart, as a resync can give, in which the
       newer crossing's jet word is withheld and both its sides must be absent. Every list,
       the absent sides and the check word of every word are compared with a loop model of
       the boundary rule in the testbench.
   * - ``ery_anomaly``
     - ``dv/unit/anomaly``
     - Random crossings with random towers (saturated ones included), weights written through
       the access port before a bank is enabled, random biases, offsets, shifts of 0 to 15 and
       thresholds near the scores, every score, its cycle, its tag and its marker bit checked
       against a loop reference in the testbench. Accumulators at their extremes, both ReLU
       clips, the 255 and 65535 clips, a score on the threshold, bank switches at markers with
       weight writes to the other bank under traffic, crossings that start 2 to 9 cycles after
       the last group of the one before, with accesses in flight and every written word read
       back, and resets of 1 to 4 cycles under traffic. Every access must be acknowledged
       within 24 cycles.
   * - ``ery_ram_shared``
     - ``dv/unit/ram``
     - The register-file access to the delta-eta table (64 rows of 256 bits,
       ``tb_ram_table``) and to the weight RAM (16 rows of 512 bits, ``tb_ram_weight``). The
       testbench holds the request as the register file does, cleared by reset, with ``pready``
       in the cycle after the acknowledge. Random reads and writes with byte strobes are held
       back by 0 to 6 owner reads before the row read and after it. A reset of 1 to 3 cycles
       then starts in every cycle of a write and of a read, from the request to the cycle after
       ``pready``, with 0 to 5 owner reads before the row read and 0 to 6 after it. The cut word
       must hold its old value or the bytes written, the bytes written once ``pready`` was
       seen, and every other word its own value. A transfer of the cut row has its setup phase
       in the first cycle after each reset, and a request held through a reset must be neither
       read, acknowledged nor written in it and served after it. The access must read or write
       the RAM in no cycle of a reset. The last row of each bank is first written by cut writes. The RAM, the owner's reads, the read data and the checkers' row
       copy with its written bytes are compared with a model in the testbench after every
       access.
   * - ``ery_pre_lane``
     - ``dv/unit/pre_lane``
     - All eight lanes on one beat stream, each result checked in its cycle against a model of
       *Algorithm specification*, "Tower preprocessor", written in the testbench. Random
       samples and settings with masked channels and beat errors, standard pulses with the
       standard settings, plateaus, saturated runs with samples at and one count either side
       of ``SAT_HIGH``, and decisions whose settings are moved onto the noise cut,
       ``TIMING_LIMIT`` and ``TIMING_MIN_ET``, with the block settings changed between beats.
       Resets of 1 to 3 cycles inside frames. A test fails unless it drove the kinds of
       decision that it is for.
   * - ``ery_pre_regs``, ``ery_pre_spy``
     - ``dv/unit/pre_regs``
     - The preprocessor's registers and spy together, through the APB bus model, with the
       switch handshake, the input events, the frame counts and the beat stream driven by the
       testbench. Every reset value, every field written and read back, the pedestal's sign
       extension, the ranges of ``ORBIT_LENGTH`` and ``ADC_DELAY``, unmapped addresses,
       writes to read-only registers and partial strobes. Settings switches with shadow
       writes and ``SET_ARM`` set up one cycle before, at and after the start and the load.
       Counters under random events on every cycle with ``COUNTER_CLEAR`` at random times.
       Captures at ADC delays of 0 to 9, with ``SPY_ARM`` and ``SPY_BCID`` written one cycle
       before and at a crossing start, ``ADC_DELAY`` written one cycle before and at the
       locking strobe, re-arms during a capture, and spy reads before the first capture,
       during captures and of all 384 words after each. Every answer, its cycle and every
       active setting in every cycle are compared with a model of the register map in the
       testbench.

Assertions and proofs
---------------------

Every unit has a bound checker module in ``rtl/chk`` with concurrent assertions on its
handshakes, stream sideband and invariants. No testbench switches a checker off.
``make formal`` proves properties at small sizes with SymbiYosys, and each property is also an
assertion that runs in simulation.

Two checkers follow cases that only a resync or a fault upstream can give:

* The readout checker matches each large-radius list to its crossing by the list's sequence
  number. A frame whose list never came must show an empty beat 8 and clear bits 96 and 97
  in beat 9. A list of another crossing that arrives between a frame's objects and its beat
  8, and a second list of one crossing, are errors.
* The merging checker checks every word on the neighbour outputs. When a crossing's objects
  come 1 to 6 cycles after an earlier crossing's, its jet word is withheld, and in that cycle
  the output must carry the earlier crossing's piece word when it is due and be zero
  otherwise.

The overlap removal and anomaly checkers judge each crossing against their own copy of the
delta-eta table and the weight rows. The copy follows the RAM's own writes (enable, write
enable, address and row) and is not reset, because the RAM keeps its words across a reset.
Every row written must equal the copy merged with the request's word in each byte written since
the start of the run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Depth
   * - ``dv/formal/sort``
     - The sorter's list is the ordered best K of the crossing's candidates
     - Bounded, 24 and 32 cycles from reset
   * - ``dv/formal/olr``
     - A jet (or e/gamma) is removed if and only if a qualifying pair lies within the cut, 2 x 3
       pairs
     - Unbounded, by induction
   * - ``dv/formal/readout``
     - Every accepted crossing's frame leaves the stream once, in accept order, with its own
       words (zero for a crossing never written), through the latency buffer, its copy engine
       and the derandomizer, at 8 crossings of 2 lines and 2 events. An accept is dropped
       exactly when the derandomizer is full or another accept was taken in its crossing
     - Bounded, 24 cycles from reset. With the sink always ready, one latency and reset only
       at the start, 52 cycles from reset. The accept rule, 12 cycles from reset
   * - ``dv/formal/gl_merge``
     - The global merge's list is ordered, its count is ``min(K, valid objects)``, and every
       object of rank below K is listed exactly once, 3 inputs of 3 slots into 4, with the
       slots arriving one per beat over three beats and all in one beat
     - Bounded, 24 and 20 cycles from reset
   * - ``dv/formal/gl_prescale``
     - For any sequence of passes, enables and menu restarts, a condition's bit after prescale
       is set exactly on the ``P``-th, ``2P``-th and so on pass since the restart, and never
       with ``P`` = 0, at a 4-bit factor, each of the 32 conditions on its own
     - Unbounded, by PDR. Cover goals to 40 cycles
   * - ``dv/formal/gl_input``
     - For any ``FRAME_DELAY`` sequence of legal values, the queue of sent crossings never
       overflows, its entries are due at least 10 cycles apart and at most 159 cycles ahead
     - Unbounded, by induction
   * - ``dv/formal/pre_peak``
     - For any sequence of filter outputs at the lane's width, with gaps, the lane's peak
       compare gives at most one peak on a run of equal outputs
     - Bounded, 24 cycles from reset. Cover goals to 16 cycles
   * - ``dv/formal/pre_spy``
     - The preprocessor spy drives its RAM port from one side per cycle (a capture write or a
       read, never both), and every spy read is answered once, within 10 cycles of its request,
       for any frame stream with at least two free cycles between frames and any arms
     - Unbounded, by induction of depth 16. Cover goals to 200 cycles

Coverage and mutants
--------------------

``make coverage`` measures line and branch coverage of the RTL with Verilator and checks the
cover points, those of the global checkers in ``rtl/chk/`` included (``doc/coverage.rst``). ``make mutants`` runs the deliberate one-line faults
against the tests that must catch them (``doc/mutants.rst``).

Tower preprocessor
------------------

The preprocessor ``ery_l1pre`` is verified at its ports against a model of its own, written from
*Interface specification*, "Tower preprocessor", and *Algorithm specification*, "Tower
preprocessor", without reference to the RTL.

Model
~~~~~

The fixed-point model (``dv/model/preproc.py``) computes the 64 decisions of a crossing from the
seven samples of each channel and the bad flags, in the order of the rules: bad, mask,
saturated pulse, normal path. It also builds both link frames word for word with their CRC.
The cycle model (``dv/model/pre_cycle.py``) plays the ports cycle by cycle: phase and ID lock,
``ADC_DELAY`` taken at the lock, the expected frames and their taking, the crossings of a new
lock that expect no frame, ``bc0`` with and without a strobe, ``ORBIT_LENGTH`` writes under
traffic, the settings switch and its status bits, the counters in the cycle in which each counts,
``COUNTER_CLEAR``, the spy and its re-arm, resync, reset and every register transfer. The
float model and the pulse generator (``dv/model/pre_pulses.py``) give the true ET and crossing
of each pulse and the float ET of each peak, and print every miss of the accuracy targets.

The model tests run in ``make test`` with the other model tests:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - What it checks
   * - ``test_pre_rules.py``
     - The vectorised decisions against a second implementation in plain loops, on 400 random
       crossings with random settings, saturated runs, samples on either side of ``SAT_HIGH``
       and near-plateaus, and worked examples of a plateau and of ``SAT_HIGH`` exactly.
   * - ``test_pre_crc.py``
     - The table CRC against a bit-serial one written from the update rule, and the header,
       payload and trailer layout.
   * - ``test_pre_cycle.py``
     - The header 12 cycles after beat 7 and frames every 10 cycles, the first six decisions
       bad, the switch at crossing ID 0, a resync that leaves one crossing without a frame, and
       a ``COUNTER_CLEAR`` in the cycle of a beat error.
   * - ``test_pre_timing.py``
     - Crossing IDs and headers after an ``ORBIT_LENGTH`` write two and three cycles before a
       crossing start and after an orbit shortened below the current ID, ``bc0`` without a
       strobe in each state, a strobe in the cycle of a resync, and a spy re-arm during a
       capture, against values worked out from the specification.
   * - ``test_pre_accuracy.py``
     - The accuracy targets on generated standard pulses 8 or more crossings apart, and on
       in-time pulses of 973 to 976 counts, of which the ones whose own sample stays below 1023
       are judged as unsaturated pulses.
   * - ``test_pre_isolation.py``
     - The accuracy targets on pulses exactly 5 crossings apart, the closest that the targets
       call isolated. It fails today (see *Known issues*).

Testbench
~~~~~~~~~

``tb_l1pre`` (``dv/tb/tb_l1pre.sv``) runs ``ery_l1pre`` alone. The ADC driver
(``tb_pre_adc.sv``) drives ``rst_n``, ``bx_strobe``, ``bc0`` and the ADC port from the stimulus,
the APB master of the instance testbench plays every transfer in its exact setup cycle with its
expected ``pslverr`` and read data, and one link checker (``tb_pre_link_chk.sv``) per link
compares the link in every cycle up to the end of the case. In an expected word ``valid``,
``start`` and the data must match, and in every other cycle the link must be idle with zero
data. The first cycle of a reset is not compared, as in the global testbench. In the later
cycles of a reset ``pready``, ``pslverr`` and ``prdata`` must be low. A spy read made during a
later capture must return either the word of the capture before or the word being captured.

A mismatch is reported as one line::

    MISMATCH case=pre_basic cycle=1652 crossing=117 link=core word=1 expected=v1s0:514d000095000001 actual=v1s0:514d000095000000 settings=std

The run fails on any mismatch, on an APB answer that differs, on a vector line that cannot be
parsed, when fewer headers are seen than expected on either link, and on the cycle watchdog.
Each link checker counts the headers seen and prints the smallest and largest header cycle
minus beat 7 cycle, which must be ``PRE_HEADER_DELAY`` (12 cycles).

To run one case::

    python3 dv/model/gen_vectors.py --case dv/tests/cases/pre_basic.json --out build/vectors/pre_basic
    python3 dv/run_tests.py --sim '<SIM_CMD>' --jobs 2 --filter pre_basic dv/tb/tests_pre.txt

The lines with ``@pre-random-init`` start the preprocessor from a random state, with the option
``ERY_SIM_OPT_PRE_RANDOM_INIT`` of ``tools/tools.mk``.

Chain testbench
~~~~~~~~~~~~~~~

``tb_chain`` (``dv/tb/tb_chain.sv``) runs 24 preprocessors into one ``ery_l1calo``, as they sit in
the system. Instance link ``4 + c`` takes the core link of the preprocessor of core column ``c``.
Links 0 to 3 take the halo links of the last four core columns of the previous instance, and
links 20 to 23 those of the first four core columns of the next one. Each preprocessor is a
``tb_pre_unit`` (``dv/tb/tb_pre_unit.sv``), the same driver, APB master and pair of link checkers
that ``tb_l1pre`` places, so every link output of every preprocessor is compared word by word
with its own model, the halo links of the core columns included. The instance runs in the
harness of the instance testbench with its links taken from the preprocessors, so its frames,
register reads, latency and neighbour words are judged by the scoreboard and ``compare.py`` as
in any instance case.

Each preprocessor is set up over its own APB port with the standard settings, all 64 channels
unmasked, its link IDs and the halo enable of its column, and a switch armed before the first
strobe, so that every frame after the first six decisions carries no error flag. The instance
gets its menu, ``ORBIT_LENGTH`` and ``ALIGN_DELAY`` in its first crossing, and the menu switch
is armed for the next orbit boundary. Every preprocessor and the instance see the same strobe.
The testbench fails when they differ in any cycle, or when the instance's ``bc0`` does not come
the case's number of crossings after the preprocessors' one.

The testbench measures the lag and phase of every header without the source error flag against
the instance's own crossing, which it keeps from the strobe and ``bc0`` that it drives. The lag
is the instance's crossing ID minus the header's, modulo ``ORBIT_LENGTH``, and the phase is the
header's cycle minus the start of that crossing. Every such header must show the lag and phase of
*Interface specification*, "Lag at the instance", which the case gives. The run prints one line
per link with its source, the lag and phase of its first clean header and the numbers of clean,
flagged and wrong headers, and fails on a wrong header or a link without a clean one. The
scoreboard prints the latency from the last payload word of the latest link.

The vectors of a chain case come from ``dv/model/gen_pre_chain.py`` (``dv/model/README.rst``).
To run one case::

    python3 dv/model/gen_vectors.py --case dv/tests/cases/pre_chain_adc0.json --out build/vectors/pre_chain_adc0
    python3 dv/run_tests.py --sim '<SIM_CMD>' --jobs 2 --filter pre_chain_adc0 dv/tb/tests_pre.txt

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 12 40

   * - Case
     - ``ADC_DELAY``
     - Instance ``bc0``
     - ``ALIGN_DELAY``
     - Lag and phase of every link
   * - ``pre_chain_adc0``
     - 0
     - With the preprocessors'
     - 60
     - Lag 4, phase 9 (offset 49)
   * - ``pre_chain_adc9``
     - 9
     - One crossing later
     - 59
     - Lag 4, phase 8 (offset 48)

Two simplifications of the instance's script are exact for the frames but not for every
counter. A flagged frame before a link's first clean frame is given to the instance model as
silence, which is the same for an unlocked link. The preprocessors go on sending flagged frames
after the last crossing of the script, where the model sees silence: both make the link bad
for those crossings, but the RTL counts ``SOURCE`` errors where the model counts ``MISSING``
ones. Read the instance's counters well before the last crossing, as both cases do.

Both cases run 204 crossings at ``ORBIT_LENGTH`` 32 on instance 2. Jets are 3 x 3 groups of
in-time pulses over neighbouring rows and columns, two every third crossing, with their centre
on any link but the outer two, on a background of light random pulses. The preprocessor
counters are read near the end, and the instance's ``LINK_LOCKED``, counters and link error
counters of every link under traffic.

Cases
~~~~~

Each case is a ``pre_`` file of ``dv/tests/cases`` (fields in ``dv/model/README.rst``), listed in
``dv/tb/tests_pre.txt``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - What it covers
   * - ``pre_basic``, ``pre_every_lane``
     - Isolated standard pulses, random on every channel, and one on each channel in turn so
       that every beat and lane carries one.
   * - ``pre_edges``
     - On a one-tap filter: the timing limit exactly and one count either side, in both
       directions, ``TIMING_MIN_ET`` exactly and one below, the noise cut exactly and one above,
       a rounding tie, the clip at 255, an amplitude below the pedestal and plateaus of two and
       three equal outputs.
   * - ``pre_saturated``
     - Saturated pulses with the sample before them at ``SAT_HIGH - 1``, ``SAT_HIGH`` and
       ``SAT_HIGH + 1``, of one to five saturated samples, on a masked channel and beside a
       beat error.
   * - ``pre_consecutive``
     - Pulses in two and three consecutive crossings, and out-of-time pulses.
   * - ``pre_masked``
     - Masked channels under traffic.
   * - ``pre_beat_errors``
     - Beat errors, a frame cut at each beat, missing frames, a missing and an extra start, an
       error under valid low, an extra strobe and ``bc0``, and the counters.
   * - ``pre_adc_delay0``, ``pre_adc_delay9``
     - ``ADC_DELAY`` at 0 and 9, and a write under traffic that waits for the next lock.
   * - ``pre_switch``, ``pre_switch_one_field``
     - Switches under traffic with status read at ``S(k)``, ``S(k) + 1``, ``E(n1) + 1`` and
       ``E(n1) + 3``, refused and served shadow writes, and switches that change one field.
   * - ``pre_after_reset``
     - Frames on the reset settings before the first switch.
   * - ``pre_resync``
     - A resync 5 cycles after the last crossing, so one crossing expects no frame, and one
       later.
   * - ``pre_reset_traffic``
     - Resets in a link frame and while a switch is in flight, with transfers from the first
       cycle after each.
   * - ``pre_spy``
     - Two captures with beat errors and cut frames, read before the first capture, after it
       and during the second.
   * - ``pre_register_map``
     - Every register at its reset value, unmapped addresses, read-only registers,
       out-of-range values, partial strobes, and every field at its largest value.
   * - ``pre_accuracy``
     - The accuracy targets, checked by the generator on the case's pulses.
   * - ``pre_soak_10k``
     - A frame every crossing for 10,000 crossings with pulses on every channel.
   * - ``pre_spy_rearm``
     - ``SPY_ARM`` during a first capture, while armed before a capture starts, and during a
       capture after a completed one, with status around each arm and the words read after
       each capture.
   * - ``pre_spy_resync``
     - A capture across a resync that lowers ``ADC_DELAY`` from 9 to 0, an arm between a resync
       and the new lock while frames of the old lock are at the port, and an ``ADC_DELAY``
       write in the cycle of the locking strobe with a capture armed.
   * - ``pre_strobe_resync``
     - Strobes in the access cycle of a resync (at a crossing start, with ``bc0``, and between
       starts), a strobe in the cycle after a resync, and ``bc0`` without a strobe at a start
       with a nonzero ID, at a start with ID 0, between starts, before the ID lock, while
       unlocked and in the cycle of a resync.
   * - ``pre_orbit_length``
     - ``ORBIT_LENGTH`` writes under traffic, and with a switch armed, writes in the cycle
       before a crossing with ID 0, two cycles before, and in the cycle before the crossing
       that reaches a shorter orbit.
   * - ``pre_first_lock``
     - The first frames after power-on and after two resets when the ID locks with the phase,
       with a switch armed before the locking strobe and one whose boundary is the first
       crossing ID 0 after the lock.
   * - ``pre_counter_edges``
     - ``RATE``, ``SAT_PULSES``, ``ERROR_FRAMES``, ``MISSING_FRAMES`` and ``BEAT_ERRORS`` read
       with the setup phase in the cycle before, of and after each count, and a
       ``COUNTER_CLEAR`` in the cycle of a count of each.
   * - ``pre_random``
     - 3,200 crossings of random in-time, out-of-time, saturated and neighbouring pulses, three
       sets of random settings per channel, four switches, random beat errors, cut, missing and
       malformed frames, a resync to a new phase and a reset, with counters, rates and a spy
       capture read. It is also run from a random start state.
   * - ``pre_double_resync``
     - Two resyncs after the last crossing ``a`` of a lock, the first locking 2 cycles later at
       an off-phase strobe and the second 2 cycles after that with ``bc0``. Neither locking
       crossing expects a frame or counts a missing one, and the next crossing sends the first
       frame of the new lock. This is run with ``ADC_DELAY`` 0 throughout, with 4 before and 0
       after (the next crossing exactly 10 cycles after ``a``), and with 9 before and 3 after
       (the next crossing without a frame as well).
   * - ``pre_switch_at_id_lock``
     - A switch armed before a resync whose locking strobe carries ``bc0``, so that the locking
       crossing is the boundary and the frame with header ID 0 is the first of the new
       settings (``CORE_ID``, ``HALO_ID``, ``HALO_ENABLE`` and the gain). The new phase is the
       old one, 3 cycles later, or 4 cycles earlier with a locking crossing that expects no
       frame, and once the arm comes between the resync and the lock. ``STATUS`` is read around
       ``S(k)`` and ``E(n1)``. The new gain shows from the seventh frame of the lock on,
       because the first six decisions of a lock are bad.
   * - ``pre_ctrl_refused``
     - ``CTRL`` writes of ``SET_ARM`` with ``COUNTER_CLEAR`` (0x0C), ``RESYNC`` (0x05),
       ``SPY_ARM`` (0x14) and all of them (0x1D), while a switch is armed and while it is in
       flight. Each is refused and starts none of its commands: counters and rates keep
       counting, ``PHASE_LOCKED`` stays set, the frames go on and the spy stays empty.
       ``COUNTER_CLEAR`` alone is served while armed and after the switch.
   * - ``pre_chain_adc0``, ``pre_chain_adc9``
     - 24 preprocessors into one instance on the chain testbench, at ``ADC_DELAY`` 0 and 9.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Result
     - Measured by
   * - A frame every crossing for 10,000 crossings, none lost
     - 10,007 core and 10,004 halo headers seen of as many expected
     - ``pre_soak_10k``
   * - Fixed latency from beat 7 to the header
     - 12 cycles in every frame of every case, smallest and largest
     - every ``pre_`` case
   * - Accuracy on isolated standard pulses
     - No miss on 3,459 unsaturated pulses, 3,402 saturated pulses and 4,872 peaks, and none
       on 246 pulses of 973 to 976 counts that stay below 1023 and 3,579 that saturate
     - ``make vectors`` (``pre_accuracy``), ``make test`` (``test_pre_accuracy.py``, the last
       two figures from ``test_saturated_lower_edge``)
   * - Accuracy on pulses 5 crossings apart
     - Missed (see *Known issues*)
     - ``test_pre_isolation.py``

What was run
~~~~~~~~~~~~

Every ``pre_`` case was generated, and the 21 lines that ``dv/tb/tests_pre.txt`` held before
the chain cases were run with the simulator against the RTL of the preprocessor with its bound
checkers: all 21 passed.
The two chain cases were then run against the preprocessor with its input, frame, register and
spy units and the bound checkers of all five of its units, and both passed with every link at
its specified lag and phase and a latency of 72 cycles. Each run takes about 40 s on one
simulator job. With the same RTL, 19 of the other 21 lines passed, and ``pre_reset_traffic``
and its random-start line failed on a bound check of the spy unit, with the testbench before
and after the chain's changes alike. ``basic_n3``, ``basic_n3_chk``,
``basic_n3_random_init``, ``egamma_cuts``, ``lrm_ring_boundaries_ring`` and ``chip_basic_chip``
passed on the changed instance harness. A run of the chain testbench against a wrong lag, a wrong
expected frame and a wrong expected preprocessor word failed each time, as it must.
``ADC_DELAY`` 1 to 8, transport delay and resets or resyncs in a chain were not run.
The model tests passed, except ``test_pre_isolation.py``. The netlist tests of the preprocessor
are given in *Implementation*, its coverage in *Coverage*, section "Measured figures", and its
mutants in *Mutation testing*, section "The tower preprocessor".

With the cases from ``pre_spy_rearm`` to ``pre_random`` added, every ``pre_`` case was generated
again and the whole of ``dv/tb/tests_pre.txt`` (31 lines, the chain cases and the four
random-start lines included) was run with the simulator on 2 jobs against the whole
preprocessor with its bound checkers: 30 passed and ``pre_orbit_length`` failed on one header,
which carried the decision's ID with the new orbit length. ``ery_pre_input`` now subtracts the
lookahead modulo the orbit length that the ID was counted with, and all 31 lines pass. The vectors of the cases that were there before came out the same
as before the model's changes. The preprocessor model tests (``test_pre_*.py``) ran with 39
tests passed and ``test_pre_isolation.py`` failed, as before. A wrong expected ``BC0_ERRORS``
read put into the vectors of ``pre_strobe_resync`` failed the run, as it must.

With ``pre_double_resync``, ``pre_switch_at_id_lock`` and ``pre_ctrl_refused`` added, every
``pre_`` case was generated again and the whole of ``dv/tb/tests_pre.txt`` (34 lines) was run
with the simulator on 2 jobs against the whole preprocessor with its bound checkers: all 34
passed. The accuracy report now applies the saturated target to every pulse up to 10 times the
saturation amplitude whose own sample is saturated, and the vectors of ``pre_accuracy`` came out
the same as before that change. The preprocessor model tests ran with 40 tests passed and
``test_pre_isolation.py`` failed, as before. Each new case was also played on a model with the
rule of its row broken on purpose, outside the repository. With the last expected frame taken
from the lock before only, the generator refuses ``pre_double_resync`` because two link frames
overlap. With the boundary moved to the next orbit, and with a refused ``CTRL`` write that still
clears the counters, the simulator failed ``pre_switch_at_id_lock`` and ``pre_ctrl_refused``
against the resulting vectors, as it must.
