Coverage
========

The simulator counts no line or branch coverage, so every testbench of the regression is also
built with Verilator 5.052, with line coverage and the cover properties turned on. The tests
run on these builds with the same plusargs and seeds as in ``make test``. The RTL under
``rtl/`` is measured in three parts, each on its own runs and against the same target:

.. list-table::
   :header-rows: 1

   * - Part
     - RTL measured
     - Test lists
     - Cover points
   * - Instance
     - ``rtl/*.sv`` except the files of the global stage
     - ``dv/tb/tests.txt``, ``dv/unit/*/tests.txt`` except ``dv/unit/gl_*``
     - ``dv/coverage/cover.f``
   * - Global stage
     - ``rtl/ery_gl_*.sv`` and ``rtl/ery_l1global.sv``
     - ``dv/tb/tests_global.txt``, ``dv/unit/gl_*/tests.txt``
     - ``dv/coverage/cover_gl.f``, and the checkers of ``rtl/chk/gl_checkers.f``
   * - Preprocessor
     - ``rtl/ery_pre_*.sv`` and ``rtl/ery_l1pre.sv``
     - ``dv/tb/tests_pre.txt`` without the chain cases, ``dv/unit/pre_*/tests.txt``
     - ``dv/coverage/cover_pre.f``, and the checkers of ``rtl/chk/pre_checkers.f``

The modules that the global stage reuses from the instance (``ery_link_timer``,
``ery_ro_counter``, ``ery_trig_rom`` and the APB port ``ery_apb_port``) are counted in the
instance part only, so the global
runs never raise the instance figure. The same holds for the modules that the preprocessor
reuses (``ery_link_timer``, ``ery_link_crc``, ``ery_ro_counter``, ``ery_ram_1p``,
``ery_wsum_csa`` and ``ery_apb_port``). The checkers in ``rtl/chk/`` and the testbenches are
not measured, but the cover properties of the global and preprocessor checkers are counted and
judged.

The chip testbench (``dv/tb/tests_chip.txt``) is not part of the run, because its model holds
six instances beside the global stage and takes far longer to build than the global models. It
would add nothing that the run judges, because the global part reaches every line, branch and
cover point without it (section "Measured figures"). On a heavily loaded machine (load
average near 40 on 8 cores), Verilator took 572 s to write the chip model with coverage, 564
C++ files, where the global testbench took 25 s. The ten models of the global part, 180 C++
files, compiled in 676 s at ``--jobs 2``, and the chip model's compile at ``--jobs 2`` had 8 of
its objects after 510 s, when it was stopped. It can be measured by giving its list as an argument.

The chain cases of ``dv/tb/tests_pre.txt`` (``pre_chain_adc0`` and ``pre_chain_adc9``, on
``tb_chain``) are left out of the preprocessor part for the same reason: their model holds 24
preprocessors and one instance. The script prints each of them as left out when it reads the
list. They run the same preprocessor RTL as ``tb_l1pre``, and the part reaches every line,
branch and cover point without them (section "Measured figures").

Running it
----------

Run ``make coverage`` from the repository root. It runs ``scripts/coverage.py``, which:

#. Verilates one model for each pair of file list and top module named in the test lists.
   The cover list of the test's part is added unless the file list already names it. An
   instance model always gets ``dv/coverage/cover.f``. A global model gets
   ``dv/coverage/cover_gl.f`` only when it holds ``ery_l1global``, the module that the list
   binds into, so the global unit testbenches run without it. A preprocessor model gets
   ``dv/coverage/cover_pre.f`` when it holds any of ``ery_pre_input``, ``ery_pre_lane`` and
   ``ery_pre_spy``, so every preprocessor unit testbench runs with it.
#. Compiles all models under one make, so that they share the job slots (``--jobs``, all
   cores by default).
#. Writes the vectors of every case named by ``+case``, ``+glcase``, ``+precase`` or ``+ring`` from its
   description in ``dv/tests/cases``. Each run gets its own copy, because the testbenches
   write their frames beside the vectors.
#. Runs every test and judges it as the regression does: exit status 0, ``TEST PASSED`` in
   the log, and the model comparison of ``dv/model/compare.py`` on the case folder of a
   ``+case`` run and on each of the six instance folders of a ``+ring`` run.
#. Merges the data of the passing runs of each part and prints, per part, one row per RTL
   file, the totals and the count of every cover point.

The run fails when a model does not build, a test fails, a cover point of either part or of
the global checkers is not hit, an entry of ``dv/coverage/left_off.txt`` names no cover property,
an instrumented RTL file has no data, an exclusion matches nothing, or the line or branch
figure of either part is below the target. A failing test that is listed in
``dv/known_failures.txt`` is reported and its data is left out of the figures.

Use ``--part instance``, ``--part global`` or ``--part preprocessor`` to build, run and
report one part only. Test lists given as arguments replace the default lists. A list under
``dv/unit/gl_*`` or named ``dv/tb/tests_global*`` or ``dv/tb/tests_chip*`` counts in the
global part, and a list under ``dv/unit/pre_*`` or named ``dv/tb/tests_pre*`` in the
preprocessor part. Use
``--filter TEXT`` to run only the tests whose name holds ``TEXT``, and ``--report-only`` to
measure the last merged data again, for example after you edit the exclusions. The outputs
are placed in ``build/coverage``.

.. list-table::
   :header-rows: 1

   * - Output
     - Contents
   * - ``<part>/merged.dat``
     - Merged counts of the passing runs of the part (``instance``, ``global`` or
       ``preprocessor``)
   * - ``<part>/counted.txt``
     - Data files of the runs counted in the part
   * - ``<part>/annotated/``
     - Sources annotated by ``verilator_coverage``, points below one hit marked
   * - ``<part>/uncovered.txt``
     - Every uncovered line and branch of the part's RTL, with its source text
   * - ``runs/<test>/run.log``
     - Log of one run
   * - ``logs/``
     - Verilation and compile logs

Chip testbench build
~~~~~~~~~~~~~~~~~~~~

When the chip testbench is measured, its model is built with a configuration file of its own
(``global.vlt`` in its build folder) that turns line coverage off in every file outside the
global stage's RTL, the checkers and the cover lists, and that keeps ``tb_apb_master`` out of
line. The chip testbench holds two APB masters, and inlined they declare the same
``transfer_t`` struct twice in the generated C++, which then does not compile.

Target and counting
-------------------

The target is 90% of the RTL's lines and 90% of its branches, after exclusions, and every
cover point hit at least once.

Verilator places a point on each block of procedural statements, each case item and each arm
of an ``if`` and of a conditional operator. A point is counted for a file when any instance of
its module reached it, in any run. The figures are computed as follows:

* A line is a source line that lies in a block, a case item or an ``if`` arm. It is covered
  when every such point that contains it was reached.
* A branch is one arm of an ``if`` or of a conditional operator (``?:``). Case items count as
  lines only, because Verilator places no branch point on them.

Continuous assignments without a conditional operator carry no point, and expression and
toggle coverage are not measured.

Cover points
------------

The cover properties are bound into the units, so the unit testbenches and the top-level
testbench both count them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Condition
   * - ``window_n3``, ``window_n5``, ``window_n7``, ``window_n9``
     - ``ery_win_sum``
     - A valid row group summed with each window size
   * - ``oot_off_kept``
     - ``ery_tower_cal``
     - A flagged tower kept because rejection is off
   * - ``oot_below_rejected``, ``oot_below_kept_on_threshold``
     - ``ery_tower_cal``
     - In mode 1, a flagged tower rejected below the threshold, and one kept exactly on it
   * - ``oot_all_rejected``
     - ``ery_tower_cal``
     - A flagged tower rejected in mode 2
   * - ``oot_saturated_kept``
     - ``ery_tower_cal``
     - A saturated flagged tower kept while rejection is on
   * - ``oot_hot_timing``
     - ``ery_tower_cal``
     - A hot-masked tower whose timing bit is set
   * - ``oot_rejected_pu_thr``, ``oot_halo_rejected``
     - ``ery_tower_cal``
     - A tower rejected while ``PU_THR`` is above zero, and a rejected halo tower
   * - ``oot_mode_switch``
     - ``ery_tower_cal``
     - A marker that changes the rejection mode
   * - ``link_err_crc``, ``link_err_bcid``, ``link_err_link_id``, ``link_err_source``,
       ``link_err_framing``, ``link_err_missing``, ``link_err_overflow``
     - ``ery_link_rx``
     - Each link error kind reported on some link
   * - ``link_timing_good_delay_max``
     - ``ery_link_rx``
     - A timing bit set on a good link in a row group read at an ``ALIGN_DELAY`` of 63
   * - ``link_timing_bad_link``
     - ``ery_link_rx``
     - A read start at which a link is bad although its slot was written, since its last read,
       by a frame whose header had timing bits set
   * - ``seed_equal_row_instance0``
     - ``ery_seed``
     - Instance 0 with a fully equal, non-zero row
   * - ``olr_jets_removed``, ``olr_egs_removed``
     - ``ery_olr``
     - Overlap removal took out a jet, an e/gamma
   * - ``olr_jet_priority``, ``olr_eg_priority``
     - ``ery_olr``
     - A removal under each priority
   * - ``jet_saturated``
     - ``ery_olr``
     - A saturated jet among the objects sent
   * - ``table_write_acked_under_traffic``
     - ``ery_olr``
     - A delta-eta table write that waited for the match matrix, then was acknowledged
   * - ``menu_switch_framed``
     - ``ery_ro_frame``
     - The menu switch marker reached the frame builder
   * - ``derand_full``, ``accept_dropped``, ``accept_dropped_full``
     - ``ery_ro_derand``
     - Derandomizer full, an accept dropped, an accept dropped because it was full
   * - ``spy_capture_done``
     - ``ery_ro_spy``
     - A spy capture completed
   * - ``score_flag_framed``, ``score_sat_framed``
     - ``ery_readout``
     - A frame took a score with the flag set, and one with the saturated bit set
   * - ``score_missing_framed``
     - ``ery_readout``
     - A frame found no score of its crossing
   * - ``score_hold_full``
     - ``ery_readout``
     - The score hold with as many scores waiting as normal traffic brings, 4
   * - ``weight_write_refused_active``, ``weight_write_refused_shadow``
     - ``ery_ro_regfile``
     - A weight write refused for the active bank, and one refused for the bank of the shadow
       menu under a switch
   * - ``weight_access_waited``
     - ``ery_ro_regfile``
     - A weight RAM access that waited more than one cycle for its acknowledge
   * - ``anomaly_relu_zero``, ``anomaly_hidden_clipped``
     - ``ery_anomaly``
     - A hidden unit clipped to zero by its ReLU, and one clipped at 255
   * - ``anomaly_score_clipped``, ``anomaly_on_threshold``
     - ``ery_anomaly``
     - A score clipped at 65535, and a score exactly on the threshold
   * - ``anomaly_saturated``
     - ``ery_anomaly``
     - A score with a saturated input region
   * - ``anomaly_accumulator_max``, ``anomaly_accumulator_min``
     - ``ery_anomaly``
     - A layer-1 accumulator at the largest and at the smallest value that every region at
       1023 with weights of 127 and of -128 gives
   * - ``anomaly_write_held``, ``anomaly_write_short_lock``
     - ``ery_anomaly``
     - A weight write held back by a network read, and one done in the idle cycles after a
       crossing that started less than 10 cycles after the last
   * - ``anomaly_bank_switch``
     - ``ery_anomaly``
     - A switch of the weight bank at the marker
   * - ``ram_reset_read_held``, ``ram_reset_on_read``, ``ram_reset_after_read``
     - ``ery_ram_rmw``
     - A table or weight write whose reset starts while an owner read holds back its row read,
       in the cycle its row read is due, and in the cycle after the row read
   * - ``ram_reset_write_held``, ``ram_reset_on_write``
     - ``ery_ram_rmw``
     - A write whose reset starts while an owner read holds back its row write, and in the
       cycle its row write is due
   * - ``ram_reset_on_ack``, ``ram_reset_on_pready``
     - ``ery_ram_rmw``
     - A write whose reset starts in the cycle of its acknowledge, and in the cycle after it,
       in which the register file drives ``pready``
   * - ``tau_cone_n5``, ``tau_cone_n7``, ``tau_cone_n9``
     - ``ery_tau``
     - A tau candidate with each cone size
   * - ``tau_isolated``, ``tau_not_isolated``
     - ``ery_tau``
     - An isolated and a non-isolated tau candidate
   * - ``tau_ring_pileup``
     - ``ery_tau``
     - A non-zero ring pileup with the tau pileup bit set
   * - ``tau_list_cut``
     - ``ery_ro_frame``
     - A tau list with more valid taus than the tau count lets through
   * - ``lrj_pair_on_cut``, ``lrj_pair_beyond_cut``
     - ``ery_lrjet``
     - Two subjets at a distance equal to the cut, and one count beyond it
   * - ``lrj_pair_beyond_reach``, ``lrj_unassigned``
     - ``ery_lrjet``
     - Two subjets within the cut but 9 or more columns apart with merging on, and an entry of
       a subjet that joined no seed
   * - ``lrj_below_subjet``, ``lrj_subjet_not_cand``
     - ``ery_lrjet``
     - A valid jet below the subjet threshold, and a subjet below the seed threshold
   * - ``lrj_cand_suppressed``, ``lrj_chain_abc``
     - ``ery_lrjet``
     - A seed candidate within R of a higher seed, and a chain A-B-C in which B is suppressed
       and C seeds within R of B
   * - ``lrj_twelve_subjets``, ``lrj_et_clipped``, ``lrj_rounds_up``
     - ``ery_lrmerge``
     - A large-radius candidate with 12 subjets, one whose ET is clipped, and one whose sum
       rounds up
   * - ``lrj_equal_et``, ``lrj_list_cut``
     - ``ery_lrmerge``
     - Two candidates with equal sums, and more than four candidates
   * - ``lrj_seed_eta0``, ``lrj_seed_eta31``, ``lrj_seed_phi0``, ``lrj_seed_phi15``,
       ``lrj_saturated``
     - ``ery_lrmerge``
     - A large-radius jet in the list with its seed at eta 0, eta 31, core phi 0 and core phi
       15, and a saturated one
   * - ``lrj_menu_switch``
     - ``ery_lrmerge``
     - The list of the first crossing of a new menu
   * - ``lrj_count_zero``, ``lrj_count_full``, ``lrj_count_cut``
     - ``ery_ro_frame``
     - A list with valid entries and a large-radius count of 0, four valid entries and a count
       of 4, and more valid entries than a count of 1 or 2
   * - ``lrj_list_missing_framed``
     - ``ery_ro_frame``
     - Beat 8 of a frame whose large-radius list never came
   * - ``lrm_straddle_low``, ``lrm_straddle_high``
     - ``ery_lrmerge``
     - A piece of the neighbour merged into a kept seed at the low and at the high boundary
   * - ``lrm_seed_merged_whole``, ``lrm_subjet_merged``
     - ``ery_lrmerge``
     - A local seed that is not kept merged whole across a boundary, and an unassigned subjet
       merged across
   * - ``lrm_tie_by_phi``
     - ``ery_lrmerge``
     - Two seeds of the two sides with equal ET and eta, ordered by global phi
   * - ``lrm_count_clipped``, ``lrm_et_clipped``
     - ``ery_lrmerge``
     - A merged subjet count clipped at 15, and a merged ET clipped
   * - ``lrm_low_absent``, ``lrm_high_absent``
     - ``ery_lrmerge``
     - A side absent with merging on, at each boundary
   * - ``lrm_jets_withheld``
     - ``ery_lrmerge``
     - A jet word withheld because the crossing started 1 to 6 cycles after the last one
   * - ``lrm_id_mismatch``, ``lrm_check_mismatch``
     - ``ery_lrmerge``
     - A neighbour word with another crossing ID, and one with another check word
   * - ``lrm_ring_closing``
     - ``ery_lrmerge``
     - A merge at the boundary between instances 5 and 0
   * - ``oot_beat_rejected``, ``oot_count_at_clear``
     - ``ery_readout``
     - Beat 9 with rejected towers, and such a beat in the cycle of a ``COUNTER_CLEAR``
   * - ``spy_timing_set``
     - ``ery_readout``
     - A ``SPY_TIMING`` read that returns a non-zero word

Cover points of the global stage
--------------------------------

``dv/coverage/cover_global.sv`` is bound into ``ery_l1global`` through
``dv/coverage/cover_gl.f``, which the chip testbench reads (``dv/tb/chip_chk.f``) and
``make coverage`` adds to the global testbench. It watches the top's ports and its ``trig``,
``xing`` and ``menu`` interfaces only. The condition and prescale points use the shadow menu's
fields, and count only while the shadow menu equals the active one: from the first frame of a
switch until the next shadow write.

Verilator merges the points of one generate loop into a single count, so the coverage data
cannot tell ``g_type[2].type_passes`` from ``g_type[8].type_passes``. Each run also prints its
hits per index at its end (``cover: type 2 passes 14, fails 27``), and ``scripts/coverage.py``
adds these lines up over the counted runs of the global part. It judges every index on its own,
and it fails when the printed hits of a point do not add up to the merged count or when an
index is missing.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Event
   * - ``g_type[t].type_passes``, ``g_type[t].type_fails``
     - A crossing in which an enabled condition of type ``t`` (0 to 9) passes, and one in which
       one fails
   * - ``g_input[i].input_absent``, ``g_input[i].input_cut``
     - Input ``i`` absent at the taking of a crossing, and cut once its last beat is in
   * - ``prescale_zero_pass``, ``prescale_one_pass``
     - A pass of a condition with ``P`` = 0, and one with ``P`` = 1
   * - ``prescale_many_accept``, ``pass_without_accept``
     - An accept of a condition with ``P`` above 1, and a pass without an accept
   * - ``frame_delay_change``
     - A ``FRAME_DELAY`` write of a new value, which is how a crossing is skipped under steady
       strobes
   * - ``frame_with_request``, ``frame_without_request``, ``first_frame_of_menu``
     - A global frame with a request, one without, and the first frame of a menu

In ``make coverage`` the cases of ``dv/tb/tests_global.txt`` hit every point. The chip cases
print their hits too, and every point is hit by at least one case of ``dv/tb/tests_chip.txt``
and ``dv/tb/tests_chip_long.txt``.

Cover points of the global checkers
-----------------------------------

The bound checkers of the global units in ``rtl/chk/`` hold cover properties of their own.
``scripts/coverage.py`` reads them from the files of ``rtl/chk/gl_checkers.f`` each time it
reports, by their labels (``label : cover property``), and judges each one by its file and
label in the merged data of the global part. A checker added to that list, or a cover property
added, renamed or removed in a checker, is therefore judged as it stands, with no list to edit.
The report prints each point as ``<checker>.<label>`` with its count.

A point that must not be judged is listed in ``dv/coverage/left_off.txt`` as its file, its label
and the reason, and you must also give it in the table below. The run still prints its count,
and an entry that names no cover property of the checkers fails the run, so it has to be
changed together with the property. No point is left off.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Checker
     - Cover points
     - Event
   * - ``ery_gl_input_chk``
     - ``c_absent``, ``c_cut``, ``c_skipped``, ``c_first``
     - An input absent at the taking of a crossing, an input cut, a skipped crossing, and the
       first crossing of a menu
   * - ``ery_gl_sort_chk``
     - ``c_<list>_full``, ``c_<list>_tie``, ``c_<list>_zero_et``, ``c_<list>_empty``, for
       ``<list>`` ``jet``, ``eg``, ``tau`` and ``lrj``
     - A full list, objects of equal ET listed, an object of ET 0 beside empty slots, and an
       empty list
   * - ``ery_gl_sums_chk``
     - ``c_met_saturated``, ``c_mht_saturated``, ``c_met_on_x_axis``, ``c_met_on_y_axis``,
       ``c_met_zero``, ``c_mht_zero``
     - Saturated MET and MHT, a missing ET vector on each axis, and zero vectors
   * - ``ery_gl_decide_chk``
     - ``c_pass``, ``c_fail``, ``c_blocked_pass``, ``c_single_pass``, ``c_count_reached``,
       ``c_pass_held``, ``c_restart_pending``, ``c_mass_pass``, ``c_mass_below``
     - A condition of each type passing and failing, a pass at ``P`` = 0 and at ``P`` = 1, an
       accept at ``P`` above 1, a pass held by the prescale, a menu restart with a count
       pending, and a dijet mass passing and just below its threshold
   * - ``ery_gl_frame_chk``
     - ``c_first_frame``, ``c_request``
     - The first frame of a menu, and a frame with a request
   * - ``ery_gl_regs_chk``
     - ``c_shadow_refused_armed``, ``c_shadow_refused_in_flight``, ``c_clear_with_increment``,
       ``c_switch_done``
     - A shadow write refused while a switch is armed and while one is in flight, a counter
       clear in the cycle of an increment, and the end of a switch

``c_pass`` and ``c_fail`` lie in a generate loop over the condition types, and ``c_absent`` and
``c_cut`` in one over the inputs, so the data holds one merged count for each, and the run judges
that count. Each index is judged by the matching points ``g_type[t]`` and ``g_input[i]`` of
``dv/coverage/cover_global.sv``, which watch the same events (the type points only while the
shadow menu equals the active one).

Cover points of the preprocessor
--------------------------------

``dv/coverage/cover_pre.sv`` binds one cover module into each lane (``ery_pre_lane``), one
into the input unit (``ery_pre_input``) and one into the spy (``ery_pre_spy``). The lane
module follows the beat of each decision down the lane's seven stages, so that its points can
name the channel (``8 x beat + lane``). The isolated pulses and the cut frames are counted per
index from the lines that each run prints at its end (``cover: channel 17 isolated pulses 9``,
``cover: cut at beat 3 frames 1``), as the global points are, and every one of the 64
channels and 8 beats is judged on its own.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Event
   * - ``g_channel[c].pre_isolated_pulse``
     - Channel ``c`` (0 to 63) gives a nonzero ET on the normal path, neither bad nor
       saturated, with ET 0 in the four decisions before and the four after it
   * - ``pre_plateau_peak``
     - A peak whose filter output equals the next one, the first crossing of a plateau, on an
       unmasked channel without saturation
   * - ``pre_sat_assigned_first``, ``pre_sat_assigned_second``
     - A saturated pulse assigned to its first saturated sample ``F`` (``s(F-1) >= SAT_HIGH``),
       and one assigned to ``F + 1`` (``s(F-1) < SAT_HIGH``)
   * - ``pre_sat_before_at_high``, ``pre_sat_before_below_high``
     - The sample before ``F`` exactly at ``SAT_HIGH``, and one count below it
   * - ``pre_masked_decision``, ``pre_bad_decision``
     - A decision of a masked channel, and a bad decision
   * - ``g_cut[k].pre_frame_cut``
     - An expected frame whose beats are valid up to beat ``k - 1`` and not from beat ``k`` on
       (``k`` 0 to 7, so ``k`` = 0 is a frame that never came)
   * - ``pre_lock_delay_zero``, ``pre_lock_delay_max``
     - A phase lock that takes ``ADC_DELAY`` 0, and one that takes 9
   * - ``pre_switch_start``, ``pre_switch_load``
     - The start of a settings switch at crossing ID 0, and the load of the active settings
   * - ``pre_resync_locked``
     - A resync while the phase is locked
   * - ``pre_spy_capture_done``, ``pre_spy_read_in_capture``, ``pre_spy_read_held``
     - A spy capture completed, a spy read requested while a capture runs, and a pending read
       held back by a capture write

The cover properties of the preprocessor checkers (``rtl/chk/pre_checkers.f``) are read and
judged in the same way as those of the global checkers, in the merged data of the
preprocessor part. None is left off.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, as the file, a selector
and the reason. The selector is a line, a range of lines, a regular expression in double
quotes matched against each source line, or ``*`` for the whole file. Patterns are preferred
to line numbers, because they survive edits above the excluded code. A point is excluded when
its line or a line of its block is selected, and so is everything inside an excluded block.

A point is excluded only when no test can reach it, or when the instrumentation cannot count
it. Every exclusion must give its reason. An exclusion that no longer matches a point fails
the run, so that it is removed with the code it described. Points that a test could reach are
never excluded, and they stay in the figures until a test reaches them.

.. list-table::
   :header-rows: 1

   * - File
     - Excluded
     - Reason
   * - ``ery_pkg.sv``
     - Whole file
     - Only ``menu_reset_value``, which is evaluated at elaboration for ``MENU_RESET``
   * - ``ery_pileup.sv``
     - ``recip_table``
     - Constant function, evaluated at elaboration
   * - ``ery_sort_core.sv``
     - ``list_len``
     - Constant function, evaluated at elaboration
   * - ``ery_wsum_csa.sv``
     - ``remaining``, ``level_count``
     - Constant functions, evaluated at elaboration
   * - ``ery_ram_rmw.sv``
     - ``default`` of the request state
     - Full case of four states in two bits
   * - ``ery_tower_cal.sv``
     - Arms of ``clamp_exact``
     - Verilator does not count ``if`` arms that end in ``return`` inside a function
   * - ``ery_seed.sv``
     - Items of ``side_within``
     - Verilator does not count ``case`` items that end in ``return`` inside a function

Note that the ``clamp_exact`` arms run in every crossing, and each item of ``side_within`` in
every crossing of its window size, but Verilator 5.052 reports zero for each of them.

The global stage has exclusions of the same kinds:

.. list-table::
   :header-rows: 1

   * - File
     - Excluded
     - Reason
   * - ``ery_gl_cordic.sv``
     - ``gain_rows``
     - Constant function, evaluated at elaboration
   * - ``ery_gl_sums.sv``
     - ``rows_after``, ``tree_depth``
     - Constant functions, evaluated at elaboration
   * - ``ery_gl_cos_rom.sv``
     - ``default`` of the table
     - The folded phi distance of two jets is at most 48, the last entry, because the input
       number in the high bits of a global phi is 0 to 5
   * - ``ery_gl_cordic.sv``
     - Arm of ``gain_shift`` that returns the shift
     - Verilator does not count ``if`` arms that end in ``return`` inside a function
   * - ``ery_gl_mass.sv``
     - Arm of ``pair_jet`` that returns a jet
     - Verilator does not count ``if`` arms that end in ``return`` inside a function

Note that ``gain_shift`` and ``pair_jet`` run in every crossing, and the unit tests of their
modules check the results against a reference.

Measured figures
----------------

These figures were measured by the ``make coverage`` of ``.ci/run`` (8 jobs) on a clean clone
of commit 3e63819, the RTL and checkers of release 2.4 of the block, release 1.2 of the global
stage and release 1.0 of the preprocessor, with 240 instance tests, 67 global tests and 52
preprocessor tests, every one of them passing and counted, and every cover point hit, in
1,063 s beside ``make mutants`` and the layouts of ``make pnr`` on the same cores. The two
chain cases were left out as described above.

Instance
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - Excluded lines / branches
   * - ``ery_anomaly.sv``
     - 168 / 168 (100.0%)
     - 54 / 54 (100.0%)
     - 0 / 0
   * - ``ery_apb_port.sv``
     - 30 / 30 (100.0%)
     - 14 / 14 (100.0%)
     - 0 / 0
   * - ``ery_egamma.sv``
     - 139 / 139 (100.0%)
     - 16 / 16 (100.0%)
     - 0 / 0
   * - ``ery_line_buf.sv``
     - 11 / 11 (100.0%)
     - 6 / 6 (100.0%)
     - 0 / 0
   * - ``ery_link_crc.sv``
     - 8 / 8 (100.0%)
     - 0 / 0 (100.0%)
     - 0 / 0
   * - ``ery_link_lane.sv``
     - 130 / 130 (100.0%)
     - 46 / 46 (100.0%)
     - 0 / 0
   * - ``ery_link_read.sv``
     - 112 / 112 (100.0%)
     - 40 / 40 (100.0%)
     - 0 / 0
   * - ``ery_link_timer.sv``
     - 52 / 52 (100.0%)
     - 30 / 30 (100.0%)
     - 0 / 0
   * - ``ery_lrjet.sv``
     - 113 / 113 (100.0%)
     - 16 / 16 (100.0%)
     - 0 / 0
   * - ``ery_lrmerge.sv``
     - 137 / 137 (100.0%)
     - 22 / 22 (100.0%)
     - 14 / 0
   * - ``ery_lrmerge_side.sv``
     - 93 / 93 (100.0%)
     - 8 / 8 (100.0%)
     - 0 / 0
   * - ``ery_olr.sv``
     - 98 / 98 (100.0%)
     - 22 / 22 (100.0%)
     - 0 / 0
   * - ``ery_olr_compact.sv``
     - 41 / 41 (100.0%)
     - 10 / 10 (100.0%)
     - 0 / 0
   * - ``ery_olr_match.sv``
     - 40 / 40 (100.0%)
     - 14 / 14 (100.0%)
     - 0 / 0
   * - ``ery_pileup.sv``
     - 95 / 95 (100.0%)
     - 22 / 22 (100.0%)
     - 6 / 0
   * - ``ery_ram_1p_model.sv``
     - 6 / 6 (100.0%)
     - 4 / 4 (100.0%)
     - 0 / 0
   * - ``ery_ram_1r1w_model.sv``
     - 6 / 6 (100.0%)
     - 4 / 4 (100.0%)
     - 0 / 0
   * - ``ery_ram_rmw.sv``
     - 31 / 31 (100.0%)
     - 12 / 12 (100.0%)
     - 2 / 0
   * - ``ery_readout.sv``
     - 3 / 3 (100.0%)
     - 0 / 0 (100.0%)
     - 0 / 0
   * - ``ery_ro_counter.sv``
     - 9 / 9 (100.0%)
     - 0 / 0 (100.0%)
     - 0 / 0
   * - ``ery_ro_derand.sv``
     - 113 / 113 (100.0%)
     - 42 / 42 (100.0%)
     - 0 / 0
   * - ``ery_ro_frame.sv``
     - 161 / 161 (100.0%)
     - 56 / 56 (100.0%)
     - 0 / 0
   * - ``ery_ro_hold.sv``
     - 26 / 26 (100.0%)
     - 12 / 12 (100.0%)
     - 0 / 0
   * - ``ery_ro_latbuf.sv``
     - 36 / 36 (100.0%)
     - 14 / 14 (100.0%)
     - 0 / 0
   * - ``ery_ro_regfile.sv``
     - 387 / 387 (100.0%)
     - 86 / 86 (100.0%)
     - 0 / 0
   * - ``ery_ro_spy.sv``
     - 58 / 58 (100.0%)
     - 18 / 18 (100.0%)
     - 0 / 0
   * - ``ery_ro_wait.sv``
     - 34 / 34 (100.0%)
     - 16 / 16 (100.0%)
     - 0 / 0
   * - ``ery_sb_delay.sv``
     - 5 / 5 (100.0%)
     - 2 / 2 (100.0%)
     - 0 / 0
   * - ``ery_seed.sv``
     - 109 / 109 (100.0%)
     - 22 / 22 (100.0%)
     - 4 / 0
   * - ``ery_sort.sv``
     - 3 / 3 (100.0%)
     - 0 / 0 (100.0%)
     - 0 / 0
   * - ``ery_sort_core.sv``
     - 62 / 62 (100.0%)
     - 28 / 28 (100.0%)
     - 2 / 2
   * - ``ery_sort_merge.sv``
     - 26 / 26 (100.0%)
     - 10 / 10 (100.0%)
     - 0 / 0
   * - ``ery_sort_rank.sv``
     - 19 / 19 (100.0%)
     - 2 / 2 (100.0%)
     - 0 / 0
   * - ``ery_sums.sv``
     - 140 / 140 (100.0%)
     - 44 / 44 (100.0%)
     - 0 / 0
   * - ``ery_sums_ht.sv``
     - 53 / 53 (100.0%)
     - 14 / 14 (100.0%)
     - 0 / 0
   * - ``ery_sums_xy.sv``
     - 89 / 89 (100.0%)
     - 32 / 32 (100.0%)
     - 0 / 0
   * - ``ery_tau.sv``
     - 129 / 129 (100.0%)
     - 22 / 22 (100.0%)
     - 0 / 0
   * - ``ery_tower_cal.sv``
     - 157 / 157 (100.0%)
     - 32 / 32 (100.0%)
     - 6 / 0
   * - ``ery_trig_rom.sv``
     - 290 / 293 (99.0%)
     - 0 / 0 (100.0%)
     - 0 / 0
   * - ``ery_win_sum.sv``
     - 57 / 57 (100.0%)
     - 20 / 20 (100.0%)
     - 0 / 0
   * - ``ery_wsum_csa.sv``
     - 1 / 1 (100.0%)
     - 0 / 0 (100.0%)
     - 14 / 0
   * - Total
     - 3277 / 3280 (99.9%)
     - 812 / 812 (100.0%)
     - 48 / 2

All 105 cover points were hit. The long throughput cases of ``dv/tb/tests_long.txt`` and the
model tests of ``dv/tests.txt`` are not part of the run. The model tests exercise no RTL.

Global stage
~~~~~~~~~~~~

``ery_l1global.sv`` holds only instances and continuous assignments, so it carries no point.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - Excluded lines / branches
   * - ``ery_gl_cordic.sv``
     - 79 / 79 (100.0%)
     - 18 / 18 (100.0%)
     - 8 / 2
   * - ``ery_gl_cos_rom.sv``
     - 51 / 51 (100.0%)
     - 0 / 0 (100.0%)
     - 1 / 0
   * - ``ery_gl_decide.sv``
     - 215 / 215 (100.0%)
     - 54 / 54 (100.0%)
     - 0 / 0
   * - ``ery_gl_frame.sv``
     - 127 / 127 (100.0%)
     - 42 / 42 (100.0%)
     - 0 / 0
   * - ``ery_gl_input.sv``
     - 145 / 145 (100.0%)
     - 70 / 70 (100.0%)
     - 0 / 0
   * - ``ery_gl_mass.sv``
     - 100 / 100 (100.0%)
     - 10 / 10 (100.0%)
     - 2 / 4
   * - ``ery_gl_rank.sv``
     - 93 / 93 (100.0%)
     - 32 / 32 (100.0%)
     - 0 / 0
   * - ``ery_gl_regs.sv``
     - 178 / 178 (100.0%)
     - 48 / 48 (100.0%)
     - 0 / 0
   * - ``ery_gl_sort.sv``
     - 62 / 62 (100.0%)
     - 12 / 12 (100.0%)
     - 0 / 0
   * - ``ery_gl_sums.sv``
     - 163 / 163 (100.0%)
     - 46 / 46 (100.0%)
     - 12 / 0
   * - Total
     - 1213 / 1213 (100.0%)
     - 332 / 332 (100.0%)
     - 23 / 6

All 40 global cover points were hit, each index of ``g_type`` and ``g_input`` on its own, and
all 42 cover properties of the global checkers. The clear of a new-menu mark in the cycle that
the active menu loads is reached only by the global cases, because the unit testbenches of the
sort, sums and CORDIC keep ``menu.load`` and ``mark_clear`` low. The chip cases are not part of
the run.

Preprocessor
~~~~~~~~~~~~

``ery_l1pre.sv`` holds only instances, and the packages and interfaces of the preprocessor
carry no point. No line of the preprocessor is excluded.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - Excluded lines / branches
   * - ``ery_pre_frame.sv``
     - 128 / 128 (100.0%)
     - 49 / 50 (98.0%)
     - 0 / 0
   * - ``ery_pre_input.sv``
     - 115 / 115 (100.0%)
     - 48 / 48 (100.0%)
     - 0 / 0
   * - ``ery_pre_lane.sv``
     - 102 / 102 (100.0%)
     - 8 / 8 (100.0%)
     - 0 / 0
   * - ``ery_pre_peak.sv``
     - 0 / 0 (100.0%)
     - 4 / 4 (100.0%)
     - 0 / 0
   * - ``ery_pre_product.sv``
     - 4 / 4 (100.0%)
     - 2 / 2 (100.0%)
     - 0 / 0
   * - ``ery_pre_regs.sv``
     - 205 / 205 (100.0%)
     - 54 / 54 (100.0%)
     - 0 / 0
   * - ``ery_pre_spy.sv``
     - 48 / 48 (100.0%)
     - 14 / 14 (100.0%)
     - 0 / 0
   * - ``ery_pre_taps.sv``
     - 12 / 12 (100.0%)
     - 4 / 4 (100.0%)
     - 0 / 0
   * - Total
     - 614 / 614 (100.0%)
     - 183 / 184 (99.5%)
     - 0 / 0

All 87 cover points of the preprocessor were hit, each of the 64 channels of
``g_channel`` and each of the 8 beats of ``g_cut`` on its own, and all 20 cover properties of
the preprocessor checkers. The items not reached are given under Uncovered items. Run on its
own with ``python3 scripts/coverage.py --part preprocessor --jobs 2``, the part gave the same
figures and took 164 s from an empty build folder, beside other work on the machine, before
the input unit kept one waiting frame, whose far entry had been its only unreached lines.

Run time
~~~~~~~~

The run of the measured figures took 1,741 s at ``--jobs 3``, with the layouts of ``make pnr``
on the same 8 cores. An earlier run at ``--jobs 4`` on the same parts took 1,406 s, 488 s of
them to compile the models, on a machine that other work kept at a load of about 15 to 21. In an earlier ``.ci/run``
on releases 2.1 and 1.1, without the preprocessor, ``make coverage`` took 2,571 s, 769 s of
them to compile the models, beside ``make mutants`` and with the layouts of ``make pnr`` and
the mutant proofs running on the same 8 cores. The global part alone (``--part global --jobs
4``) took 5 minutes 40 seconds from an empty build folder, beside other work on the machine.

Uncovered items
---------------

.. list-table::
   :header-rows: 1

   * - Item
     - Why it is not reached
     - Stimulus that would reach it
   * - ``ery_trig_rom.sv``, ``default`` arm
     - Taken only for ``instance_id`` 6 or 7, for which the specification gives Ex and Ey of
       zero. No case uses these values.
     - A top-level case with ``instance_id`` 6 or 7 and energy in the region, with Ex and Ey
       of zero expected from the model
   * - ``ery_pre_frame.sv``, arm of ``BANKS > 1``
     - ``BANKS`` is 1 at the present depths, so the select of two alternating stores is
       constant
     - None without a change of ``PRE_LANE_DEPTH`` or ``PRE_HEADER_DELAY``

