Known issues
============

This list holds every failing test, missed target, feature not yet built and known weakness
of the block, each with its reason. A test that fails today is also named in
``dv/known_failures.txt``, so that the regression reports it without failing. A model test is
named there by its pytest node id, so the other tests of its file still fail the run. The results of
implementation are in ``doc/implementation.rst``, and this list repeats only what limits
them.

Release 2.4 of the block and release 1.2 of the global stage have every feature of the
specification. No entry below is a known data corruption
or hang of the block: each is a limit of the design that the specification states, a limit of
the verification, or a margin, with its reason.

Failing tests
-------------

In ``make test`` only ``test_pulses_five_crossings_apart`` of ``test_pre_isolation.py`` fails,
as given under *Tower preprocessor*
below. No test in ``make formal`` or ``make coverage`` fails, and the mutant table records no
survivor.

Implementation
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of the whole block
     - The block has 989,167 cells, so it is laid out unit by unit
       (``doc/implementation.rst``). Paths between units are covered only by the port budgets
       of the one constraint file.
   * - Margin of the block synthesis
     - The block synthesis meets the clock by 28 ps by the layout estimate, on a path from a
       sideband register of ``ery_seed`` into the window sums of ``ery_win_sum`` (``make
       synth``, target ``synth-l1calo``, run by the ``make pnr`` of release 2.4). The latest
       path has moved between the seed compare of ``ery_seed``, the isolation product of
       ``ery_tau`` and this path as the block grew.
       The routed units meet the clock by 230.9 ps (``ery_seed``) and 194.5 ps (``ery_tau``)
       at the slow corner (``make pnr``). Registering the side maxima of the seed finder would
       give more margin for about 5,400 registers.
   * - Layout of the whole global stage
     - ``ery_l1global`` has 289,118 cells, so it is laid out unit by unit
       (``doc/implementation.rst``, Global stage). Paths between its units are covered only by
       the port budgets of the one constraint file.
   * - Margin of the global synthesis
     - The synthesis of the global stage meets the clock by 10 ps by the layout estimate, on a
       step of the MHT CORDIC of ``ery_gl_sums`` (``make synth``, target ``synth-global``, run by
       the ``make pnr`` of commit 33b029b, release 1.2).
       The latest path has moved between the CORDIC, the dijet mass of ``ery_gl_decide`` and a
       path from the beat registers of ``ery_gl_input`` into the pair sums of ``ery_gl_sums``,
       which the unit layouts see only as a port budget. The routed ``ery_gl_sums`` meets the
       clock by 264.1 ps and ``ery_gl_decide`` by 230.1 ps at the slow corner (``make pnr``).
   * - Run time of ``.ci/run``
     - The target is half an hour. For releases 2.1 and 1.1, ``.ci/run`` passed on an idle
       machine of 8 cores, on a clean clone with an empty ``HOME``, in 1,454 s, with ``make
       formal`` at 315 s and ``make test`` at 321 s. With the tower preprocessor it passed in
       1,770 s on an idle machine (commit b756c64), 30 s within the target, with ``make
       coverage`` at 994 s the longest step. For release 2.4 it passed in 1,858 s, 58 s over the
       target, with ``make pnr`` on the same cores for its first 30 minutes (commit 3e63819),
       and was not timed on an idle machine. Since release 2.3 ``make test`` holds the accuracy
       runs of ``test_cal_accuracy.py`` (about 130 s on one core) and about 5 minutes more of
       top-level cases, so it is expected to miss the target on an idle machine of 8 cores too.
   * - Disk use of ``make pnr``
     - Each top keeps every stage database of the stock flow until its proof has passed, and a
       top that fails keeps them for debugging, about 1.5 GB for a small top and about 5 GB for
       a large one. One ``make pnr`` over the 29 tops of the three blocks peaked at 18,081 MB
       with every top passing (*Implementation*, "Disk use"). Each failing top adds its
       databases to that figure.
   * - Margin of the preprocessor's frame unit
     - ``ery_pre_frame`` synthesized alone meets the clock by about 17 ps by the layout
       estimate (``make synth-pre-ery_pre_frame``). The latest path runs from the launch
       register through the header (the timing bits and error flag read from the result store)
       into the CRC of the header word. Building the header one cycle earlier would give more
       margin, but then the lane depth could be at most 7. The same path is the latest of the
       whole preprocessor, met by 13 ps (``make synth``, target ``synth-pre``, run by ``make
       pnr``), and the routed unit meets the clock by 823.0 ps at the slow corner (``make pnr-ery_pre_frame``).
   * - Layout of the whole preprocessor
     - ``ery_l1pre`` has about 103,000 cells, so it is laid out unit by unit, with lane 0
       standing for the eight lanes (*Implementation*, "Tower preprocessor"). Paths between its
       units are covered only by the port budgets of the one constraint file.

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Waived mutants
     - M17 is proved equivalent with Yosys's equivalence passes, not with eqy or the
       equivalence checker. M25 is waived on its written argument, because eqy leaves
       partitions of the lane multiplier undecided and the equivalence checker gave no answer
       at the ports of ``ery_sums_xy`` in 15 minutes (``doc/mutants.rst``).
   * - Start state of the mutant proofs
     - The equivalence checker's proofs (M28, M43, M52, M68) start both designs with one reset
       cycle and give registers without a reset the same contents in both. The eqy proofs
       (M03, M33, M57, M66, M80, M107, M115, M119) start every register at zero. No proof covers unreset
       registers that power up differently in the two designs, such as the frame entries of
       M66.
   * - Block settings written from the access phase
     - The register file of the preprocessor checks ``ADC_DELAY`` and ``ORBIT_LENGTH`` on the
       setup phase's ``pwdata`` and writes the access phase's. A master that changes ``pwdata``
       between the two phases, against the APB protocol, can set a value that the register
       refuses, such as an ``ADC_DELAY`` of 10 to 15.
   * - M58 in the old line's form
     - M58 carries the fault of the removed row M12, but the window mask that M12 swapped now
       lies in a select without a ternary. M58 puts M12's faulty text on the line that forms
       the left taps, so it zeroes the taps inside the window and does not read those outside
       (``doc/mutants.rst``).

Verification limits
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Parallel tasks of one proof
     - ``dv/formal/gl_merge/run.sh`` starts its four tasks at once with one prefix, so they
       share one status database. When the peak proof of the preprocessor ran its two tasks
       that way, one task once ended with no status, because the other had removed the
       database. The global merge proof has not been seen to fail so, but the same race can
       give it a task with no status, which ``make formal`` counts as a failure.
   * - Figures of release 2.4
     - The synthesis, layout, equivalence and netlist figures of the README and the
       implementation document come from one ``make pnr`` over the 29 tops on commit 33b029b,
       the RTL and bound checkers of release 2.4 of the block, 1.2 of the global stage and 1.0
       of the preprocessor. The commits after it add top-level cases, unit tests of the link
       receiver and a model test, and change no RTL and no checker. The test, coverage and
       mutant figures come from one ``.ci/run`` on commit 3e63819, which holds those tests,
       and ``make test-long`` passed on the same commit. Later commits change documents, and
       two of them share code within the link receiver testbench and the burst model test,
       after which only those 41 unit tests and that model test were run again, and passed.
       Of ``make mutant-proofs`` only M03, whose proof reads the unit that release 2.4
       changes, was run on it, and it passed (``doc/mutants.rst``).
   * - Sorter and readout proofs are bounded
     - ``make formal`` proves the sorter to 24 and 32 cycles from reset. It proves the readout
       path to 24 cycles from reset with any lock and frame timing, latencies of 1 to 5
       crossings, resets and sink stalls. That depth takes single events to their last words,
       but two accepts in consecutive crossings need 26 cycles and two such pairs need 46. The
       52-cycle readout proof that reaches them holds the sink ready, the latency at one
       crossing and asserts reset only at the start. Unbounded runs did not converge. The
       readout proof's RAM models keep the low 5 bits of each 64-bit word and one bit for
       whether any other bit is set.
   * - Seed rule for a 24-column plateau
     - A row plateau that covers the 24 columns of instance 0 without filling the ring gives two
       seeds, at core phi 0 of instance 0 and at its first column (core phi 12 of instance 5 for
       the 24-column plateau). The *Algorithm specification* states this under "Seed order and
       tie rule", and the model's ring test checks it. Narrower plateaus and the full ring give
       one seed.
   * - Slow-sink timing of the model
     - With the fixed ready pattern the model brackets the design's readout between a first
       word 2 cycles after the accept with a word at every ready cycle, and a first word 40
       cycles after the accept with up to two idle cycles between words. A design slower than
       that would change which accepts ``readout_derand_full`` drops. The exact-cycle counter
       reads of that case also rest on these bounds: its last four events are sent where the
       pattern has no two ready cycles closer than 3, so both bounds give the same cycle for
       every word. Random ready keeps the older, wider bounds.
   * - Busy check at the ports
     - The check keeps its own crossing phase from the strobes, to apply the rule of one
       accept per crossing, and fails on a strobe off that phase and on a ``CTRL.RESYNC``
       write, because it models neither the ignored strobe nor the unlocked time after a
       resync. ``phase_step`` and ``counter_clear``, the cases with a step or a resync, run
       without it. They send no accept, so their ``busy`` is checked only by the port
       assertion after reset and by the ``BUSY`` bit of their ``STATUS`` reads. The ``readout_derand_full_counts`` run plays
       its vectors without the comparison.
   * - Accept after a resync
     - ``readout_resync_write`` places accepts 1 to 12 cycles before a slot is written again by
       a crossing that started before a resync, and compares every event with the model. An
       accept just before a slot's first frame since reset is run only in the readout unit
       testbench (``readout_accept_write``).
   * - Limits of jet merging
     - With merging on, the large-radius reach is 8 columns in phi, inside an instance as across
       a boundary, so pairs 9 to 15 columns apart are never joined. Across a boundary whole
       pieces merge, so the same jets can split differently than inside one instance
       (*Algorithm specification*, "Jet merging across instances"). After software arms the six
       instances one by one, a boundary between two menus whose check words differ runs
       unmerged, flagged and counted, for up to one orbit. With merging off, a large-radius jet
       near core phi 0 or 15 is cut at the edge of its instance, as before.
   * - Large-radius invariants
     - The invariants of ``dv/model/compare.py`` judge the large-radius jets of a frame against
       the jets of the same frame, so a wrong jet list is caught by the frame comparison and not
       by them. A seed left out of the list is not seen by them either. The bound checker of
       ``ery_lrjet`` asserts the subjet count against the unit's own membership, and only the
       unit testbench's loop reference and the model judge the membership itself.
   * - Neighbour words after a resync
     - A lock that starts fewer than 10 cycles after the start of the last crossing that was
       read loses its first crossing (*Interface specification*, "Neighbour ports"), so at the
       ports two crossings with frames are never closer than 10 cycles.
       ``lrm_short_lock`` makes such locks in every instance of a ring with merging on, and the
       words of the crossing before each lock are compared, but the resync cuts every link of
       that crossing, so its words carry no jets and only their headers are compared. The
       withheld jet word of two crossings 6 cycles apart or fewer is reached only in the merging
       unit testbench, which sends such pairs through its ring of six units.
   * - ``OOT_REJECTED`` in the top-level cases
     - Only ``oot_counter_clear`` reads the counter, each read pinned to its cycle around the
       beat 9 that adds to it. A read under traffic that is not pinned races that addition, and
       after a frame of undefined content (the ``ALIGN_DELAY`` write of a case's setup) the
       model holds the counter undefined until a clear. Every other case checks the counter
       through the readout checker's own copy, which follows beat 9.
   * - Bound checkers at a reset of one cycle
     - An assertion attempt that starts at the only edge that samples a reset of one cycle is not
       disabled, so the checkers of the stream, the link receiver, the window sums and the
       pileup take ``rst_n`` into the trigger of each such assertion. The other checkers were
       not searched for the same form. ``lrm_reset_one_cycle`` and its ring run place ten
       resets of one cycle under traffic with merging on, and the unit testbenches of the link
       receiver and the merging unit place more (``link_rx_reset_short``,
       ``lrmerge_short_reset``).
   * - Instance IDs 6 and 7
     - Not legal. The default arm of the trigonometric table, which only they reach, is not
       covered.
   * - Table writes across a reset
     - ``an_reset_write`` and ``olr_reset_write`` reset the block while a weight or delta-eta
       write waits, and check that the cut word reads its old value or the bytes written and
       that the rest of its row and the bank in use keep their words. A reset there must start
       on a frame boundary, because the scoreboard cannot check a frame cut short, so these
       cases place no reset in the last cycles of a write. The unit testbench ``dv/unit/ram``
       places a reset in every cycle of a delta-eta write and a weight write, with owner reads
       that delay the row read or the row write, up to the cycle after ``pready``. It stands in
       for the register file's request and ``pready`` with its own copy of that logic, so the
       register file's ``pready`` in these placements is exercised only by the two top-level
       cases.
   * - Score of an incomplete crossing
     - ``ery_anomaly`` sends a score for every group 7 that it sees, also for a crossing whose
       earlier groups never came, which only a write to ``ALIGN_DELAY`` under traffic can cause.
       The frames of such crossings are undefined, and no test checks that score.
   * - ``ANOMALY_COUNT`` in the top-level cases
     - The cases read the counter only where no flagged frame is due (``an_example_weights``
       and the ``an_`` cases that read it at their end), so no read is timed against the beat 9
       that adds to it. Every other frame's flag is counted by the readout checker's own copy,
       which follows beat 9.
   * - Example anomaly weights
     - ``scripts/anomaly_weights.py`` fits its network to eigenvectors of a nearly flat
       covariance. Another NumPy or linear algebra library can turn directions of near-equal
       variance, so it may give other weights, and ``make anomaly-scores`` and
       ``test_anomaly_example.py`` then fail. The set was
       generated with NumPy 2.4. The example separates its signal mainly by energy, because a
       narrow deposit looks much like a jet at the region level.
   * - Preprocessor link frame proof is bounded
     - ``make formal`` checks the preprocessor's input and frame units together
       (``dv/formal/pre_frames``) to 60 cycles from one reset, with any strobe, ``bc0``,
       resync, ``ADC_DELAY``, ``ORBIT_LENGTH``, ADC port and switch arming, and with free lane
       results and settings. It shows one header per expected crossing whose ID was locked at
       its start, in cycle ``E(n) + 19`` with that crossing's decision ID, ten words per frame
       and the counter header event of every expected crossing. By a count made by hand, the
       shortest run from reset to a header that follows a crossing that expects no frame takes
       about 42 cycles, so the bound reaches it, but no cover trace shows that run. The bound
       holds no whole orbit. The bounded check took 240 s in ``make formal``.
       The payload, the CRC and the settings switch are not in the proof. The bound checkers
       and the unit testbench (``dv/unit/pre_frame``) check them in simulation.
   * - Orbit length written just before a switch boundary
     - ``ery_pre_input`` repeats the timer's wrap rule to find the boundary crossing in its own
       start cycle, with ``ORBIT_LENGTH`` of the cycle before. The unit testbench writes
       ``ORBIT_LENGTH`` under traffic, but no case writes it in the cycle before a crossing
       with ID 0 while a switch is armed. A copy of the unit that used the orbit length of the
       start cycle instead passed every unit case.
   * - Lane depth of the frame unit
     - ``ery_pre_frame`` takes ``PRE_LANE_DEPTH`` from 1 to 8 and refuses other values at
       elaboration. It keeps one result store for a lane depth of 7 or 8 and two otherwise.
       Only a lane depth of 7 has been simulated and synthesized.
   * - Preprocessor units alone
     - The input and frame units were simulated with stand-in lanes and a register model in
       the unit testbench only. The lanes, registers and spy of ``ery_l1pre`` and its top-level
       testbench were not run with them.

Chip testbench
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Cut inputs
     - The chip cases cut an input only by a reset of its instance, so its valid falls and stays
       low. ``chip_cut_beats`` cuts the inputs at each of beats 1 to 9 this way. An instance
       never raises ``trig_sof`` inside a frame or drops ``trig_valid`` for a single beat, so a
       cut by a start bit or by one low beat is played only on the global testbench
       (``gl_absent_cut``).
   * - Frames cut by an instance reset
     - The scoreboard compares every frame that a reset cuts with the model, beat by beat up to
       the beat of the reset's first cycle. The words that a reset instance sends for a crossing
       whose frame the reset stops before beat 0 are compared only on the ring and chip
       testbenches, in the two neighbours that take them. On the single-instance testbench they
       are accepted without a comparison once a reset follows them. ``lrm_reset_beats`` starts
       its resets at beats 0, 1, 3, 5, 6, 7 and 9 of a frame with merging on. Beats 2, 4 and 8
       are reached with merging off in ``chip_cut_beats``, and every beat in the model's own
       test.
   * - Absent inputs
     - The chip cases make inputs absent by a missing frame, the lock bit, the menu ID and the
       crossing ID. The ring wires instance ``i`` to input ``i`` and every instance sends beat 0
       with ``trig_sof``, so an input absent by its instance ID or by a missing start is not
       played on the chip testbench.
   * - Global cover counts
     - Verilator merges the points of a generate loop into one count, so ``make coverage``
       judges each index of ``g_type`` and ``g_input`` from the hits that
       ``dv/coverage/cover_global.sv`` prints at the end of a run. The run fails, rather than
       passes, when these lines change form or disagree with the merged data. The loops of the
       global checkers (``c_pass``, ``c_fail``, ``c_absent`` and ``c_cut``) are judged on their
       merged count only, and their indices through the matching points of
       ``cover_global.sv`` (``doc/coverage.rst``).
   * - Global controls under traffic
     - No chip case resets the global stage, resyncs it, clears its counters or writes
       ``ORBIT_LENGTH`` under traffic. The resync that ends each chip case follows the start of
       its last crossing, and the counters are read once, at the end.
   * - Files listed twice
     - ``dv/tb/chip.f`` reads ``rtl/ery_l1global.f`` after the ring's list, so the shared
       packages and units are listed twice. The simulator takes a file listed twice, and a tool
       that refuses it needs a list without the repeats.

Global stage model
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Lists of inputs out of order
     - The global lists are undefined when an input sends a list out of its order. The model
       then keeps the first object that reaches a slot and leaves a slot below the count that
       no object reaches at zero, so a comparison must not judge those lists.
   * - Counters of the model
     - ``GlobalStage`` counts ``REQUEST_COUNT``, ``INPUT_MISSED`` and the condition counters
       once per sent crossing. The cycle in which each counter counts, and its race with
       ``COUNTER_CLEAR``, are left to the cycle-level play of the testbench.

Global testbench
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - First cycle of a reset
     - The outputs of the cycle in which ``rst_n`` first falls still come from before the reset,
       so the testbench does not compare that cycle. From the next cycle of the reset every
       output is compared with zero.
   * - ``bc0`` without a strobe
     - The vectors give ``bc0`` only together with a strobe, so no case plays the
       ``BC0_ERRORS`` rule for a ``bc0`` alone.
   * - Zero vector
     - For a zero MET or MHT vector the testbench expects the phi that the CORDIC steps leave,
       1136, although the specification gives it no meaning.
   * - Trigger word at beat 0
     - ``ery_gl_frame`` does not store the trigger word. It reads it at beat 0 from the output
       registers of ``ery_gl_decide``, which hold it until the word of the next crossing, at
       least 10 cycles later. This timing between two units is asserted by ``a_trig_held`` of
       the frame checker in simulation only, and no proof covers it.
   * - Counter saturation
     - No case reaches 2^32 - 1 events, so the saturation of the global counters is not run.

Condition unit
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Width of the global prescale proof
     - The proof of ``dv/formal/gl_prescale`` narrows the prescale counter and factor of
       ``ery_gl_decide`` to 4 bits and leaves the unit's pass vector free. The 24-bit counters
       of the product are checked only by the bound checker in simulation, where the unit tests
       draw a factor above 5 for one condition in ten.
   * - Reference of the condition unit tests
     - The unit tests of ``ery_gl_decide`` (``dv/unit/gl_decide``) take their expected trigger
       words from the reference in its bound checker, which was written beside the unit. It
       computes in 64-bit integers per crossing and takes ``COSD`` from ``$cos``, not from the
       generated table. The model of the global stage is the independent reference only in the
       top-level tests.

Tower preprocessor
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Peak proof on the compare alone
     - ``dv/formal/pre_peak`` proves the one-peak rule on ``ery_pre_peak`` fed by a harness, at
       the lane's width and bounded at 24 cycles from reset. The path from the history to the
       compare is checked only in simulation, by the unit tests and by
       ``a_one_peak_per_plateau`` of the lane checker.
   * - Accuracy targets
     - The unit tests compare every result with the exact fixed-point rules. The accuracy
       targets of *Algorithm specification*, "Tower preprocessor", against the float model are
       not measured by them.
   * - Layout of the lane
     - Only lane 0 is laid out, through the wrapper ``ery_pre_lane_zero``, which brings out
       its own results alone (``make pnr-ery_pre_lane_zero``). With the lane itself as the
       top, the result bits of the seven other lanes are undriven output ports, and the
       equivalence checker gives no answer on them.
   * - Design-rule read
     - The design-rule read of the lane alone reports the elements of the seven other lanes
       on the result interface as undriven, since each lane drives only its own. The read of
       ``ery_l1pre`` stops at the undriven settings while the register unit is empty, so no
       clean design-rule read of the lane exists yet.
   * - Accuracy at the isolation distance (``test_pulses_five_crossings_apart``)
     - The accuracy targets call a pulse isolated when no other pulse lies within 4 crossings.
       A pulse 5 crossings earlier still reaches the filter window (its tail lasts to ``x = 4``,
       the window of the three outputs to ``m - 3``), and a saturated pulse of several times
       the saturation amplitude saturates its neighbours' samples. Pulses 5 crossings apart then
       miss the targets, by the specification's own arithmetic. The test fails and stays in,
       and the targets are met with pulses 8 or more crossings apart (``pre_accuracy``).
   * - First cycle of a reset
     - The link outputs are not compared in the first cycle of a reset, as in the global
       testbench, although the specification's flops would still show the word of that cycle.
   * - Spy reads during a later capture
     - The testbench accepts the old or the new value of every word read during a later
       capture, also for a word the capture has not reached yet.
   * - Spy reads around an abandoned capture
     - The words that an abandoned capture wrote are not known to the model, so the generator
       refuses a spy read made during a capture that is abandoned later, or after such a
       capture and before the next one is done. A ``SPY_ARM`` in the last cycle before
       ``SPY_DONE`` would set is not run.
   * - Chain testbench: link words outside the instance's script
     - The instance model takes a flagged frame before a link's first clean frame as silence,
       and sees silence after the last crossing of the script where the preprocessors still
       send flagged frames. The frames are the same either way, but the link error counts after
       the last crossing differ (``SOURCE`` in the RTL, ``MISSING`` in the model) and are not
       read.
   * - Chain testbench: settings not run
     - Only ``ADC_DELAY`` 0 and 9 at zero transport are run. ``ADC_DELAY`` 3, the largest one on
       a shared ``bc0`` (offset 52, ``ALIGN_DELAY`` 63), is checked in the chain generator's model
       test only, and no case resets, resyncs or switches settings in a chain.
   * - Chain testbench: needs the whole preprocessor
     - The chain cases need the input, frame, register and spy units of the preprocessor, and
       fail on a tree where they are still empty.
   * - Netlist tests of the preprocessor
     - The netlist of ``make synth-pre`` runs only the start from unknown state and the case
       ``pre_basic`` (``make gate-sim-pre``). The spy capture was run on it once with
       ``PRE_GATE_CASE=pre_spy``. No resync or reset under traffic runs on it.
   * - Chain cases out of coverage
     - The chain cases are not part of ``make coverage`` (``doc/coverage.rst``).
   * - ADC delay seen by the spy
     - The register file keeps its own copy of the locked ``ADC_DELAY`` for the spy. It takes
       the value held in the cycle before ``PHASE_LOCKED`` rises, which is the cycle of the
       locking strobe when the input unit sets ``PHASE_LOCKED`` from the cycle after that
       strobe, as the instance does. If the input unit sets it one cycle later, an
       ``ADC_DELAY`` write whose access phase is in the cycle of the locking strobe gives the
       spy the new delay while the frames use the old one. The spy then starts one crossing
       early or late, or compares ``SPY_BCID`` of the wrong cycle. ``pre_spy_resync`` makes
       that write with a capture armed on the whole preprocessor and passes, so the hazard
       stays only for a change of the input unit's timing.
   * - Preprocessor units tested alone
     - The register and spy tests (``dv/unit/pre_regs``) drive the switch handshake, the
       input events, the frame counts and the beat stream from the testbench. No top-level
       case runs them with the input, lane and frame units, which are built apart.
   * - Counter saturation of the preprocessor
     - No test reaches the largest value of a 32-bit counter. Saturation is checked by the
       bound checker's assertions on every counter, and the counter module at 4 and 6 bits by
       ``readout_counter``.
   * - Synthesis of the preprocessor registers
     - The register file was synthesized alone at the slow corner with the block's synthesis
       script and constraint file, by hand: 42,150 cells, 11,569 registers, the clock met by
       46 ps by the layout estimate, on a path from the ``counts.header`` input (with the
       port budget of 500 ps) to a rate counter. No path from ``paddr`` is among the four
       latest paths reported. Laid out by ``make pnr-ery_pre_regs``, the unit meets the clock
       by 510.1 ps at the slow corner (*Implementation*, "Preprocessor layout").
