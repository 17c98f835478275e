Design review
=============

The plan of the block was checked before design work, with only the requirements and the plan
in hand, and then fixed. A second reading of the fixed plan added four more cases (rows 12 to
15). The plan of tau identification was checked the same way before its design work (rows 16
to 18), and so were the plans of large-radius jets and out-of-time rejection (rows 19 to 21,
and rows 23 and 24), of jet merging across instance boundaries (rows 25 to 28) and of the
anomaly score (rows 29 and 30). The plan of the global stage was checked the same way before
its design work (rows G1 to G5), and so were the changes of its closure (one active global
menu beside the shadow, five frame entries and one APB4 port unit for both tops), after their
design, by one reviewer with the requirements and their description only (rows G6 to G9).
The plan of the tower preprocessor was checked the same way before its design work (rows P1 to
P5, and row P6 for its latency budget). Rows P7 and P8 were found while its specification was
written, by working the lag and a change of ``ADC_DELAY`` through it, and rows P9 to P12 by
one reviewer who read the requirements and the specification of the preprocessor only, after
its design. Row 22 is a case that a later reading of the tau path found
untested. Rows R1 to R5 are faults of release 2.2 that were run at the ports of the block after
its layout, and their fixes make release 2.3. Row R6 is a fault of release 2.3 that was found
the same way, and its fix makes release 2.4. Each row gives the failing case, its severity,
the fix or the reason for none, and the test that covers it. Top-level tests are named by their case file in ``dv/tests/cases``,
unit tests by their line in a ``tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Alignment slots indexed by crossing ID modulo 8. An orbit of 3564 crossings is not a
       multiple of 8, so crossings 0 to 3 reuse the slots of 3560 to 3563 only 4 crossings
       later. With 3 crossings of skew a link writes crossing 0 over the unread 3560, which then
       goes out marked good.
     - High
     - Both sides index slots by a 3-bit crossing sequence that never resets at the orbit. The
       expected ID wraps at ``ORBIT_LENGTH``. A write into an unread slot is an overflow and
       leaves the slot bad, and ``ALIGN_DELAY`` is bounded so that it cannot happen legally.
     - ``skew_orbit_wrap``, ``link_rx_skew_wrap``, ``link_rx_skew_wrap_2``,
       ``link_rx_err_overflow``
   * - 2
     - A link that goes dead leaves its slots marked good, and an orbit later the read side
       finds the same crossing ID there and sends towers 89 us old.
     - High
     - A header clears its slot's good flag, a good trailer sets it, and the read clears it. The
       slot also keeps the crossing ID it was written for.
     - ``link_silent``, ``link_rx_silent_orbit``
   * - 3
     - The expected ID advanced only on received frames, so one lost frame or one spurious start
       made every later frame mismatch until a realign.
     - High
     - The expected ID is the local crossing ID less the lag found at lock, so it advances every
       crossing whether a frame arrives or not.
     - ``link_drop_spurious``, ``link_rx_drop_spurious``
   * - 4
     - With every tower saturated, each core column has an equal halo tower before it, so no
       instance reports a jet, an e/gamma or HT for the largest deposit.
     - Medium-high
     - Positions are ordered by eta and column, and instance 0 alone breaks a fully equal row
       at core phi 0 (see row 12). The ring then has exactly one seed.
     - ``saturated_inst0``, ``saturated_inst3``, the model test of the six-instance ring,
       ``long_throughput``
   * - 5
     - The crossing phase was plain reset state. If reset ends 3 cycles after a strobe, every
       later strobe looks unexpected, the crossing counter never matches the links, and every
       link fails its ID check.
     - Medium-high
     - The phase locks on the first strobe after reset or a resync, the ID on the first
       ``bc0``, and status bits show both. Mismatches after lock are counted and ignored.
     - ``reset_phases``, ``phase_step``, ``link_rx_reset_phases``, ``link_rx_phase_step``
   * - 6
     - The delta-eta bank flipped at every menu switch, so a switch that changes only a
       threshold moves the overlap removal onto a bank that was never written.
     - High
     - The bank is an explicit menu field. Both banks are addressed over APB, and a write to the
       bank in use, or selected by an armed or in-flight switch, is refused.
     - ``menu_switch_threshold``, ``olr_policies``
   * - 7
     - Calibrated values of 11 bits at 1/16 GeV clamp a 110 GeV tower with gain 1.5 at the
       saturation code, and a 230 GeV jet reads 16 % low.
     - High
     - 13 bits at 1/32 GeV with a separate saturation flag. Towers are 14 bits, window sums 21
       bits and the sort key 30 bits.
     - ``gain_near_two``, ``saturated_low_gain``
   * - 8
     - The plan held the line buffer in flops on the wrong ground that a RAM would need two read
       ports.
     - Medium
     - The flops stay, on another ground: the history is a two-cycle delay of words of at least
       2,592 bits, which would take about 41 of the 64-bit macros against 5,184 flops. This
       departs from the "SRAM-backed" wording of the requirements.
     - No test needed.
   * - 9
     - With 3 fraction bits a 9 x 9 window under pileup holds up to 162 rounded values, about
       0.23 GeV of spread against 0.14 GeV allowed, and the density rounding is multiplied by
       27. About 8 % of 20 GeV jets would miss the 2 % target.
     - High
     - 4 fraction bits (1/32 GeV), a density with 8 more fraction bits, the window pileup
       rounded once, every rounding to nearest.
     - The accuracy test of the model at N = 3 and N = 9 (``dv/model/tests``),
       ``pileup_heavy_on``
   * - 10
     - A latency buffer written every cycle leaves a one-port macro no cycle for the copy
       engine, and register files would need 20 macros per block.
     - Medium-high
     - One-port RAM of 640 x 256 bits, written with two beats every other cycle and read on the
       cycles between.
     - ``readout_consecutive``, ``readout_random``, ``readout_overflow``
   * - 11
     - Two wide adds or two compare levels per stage leave no margin at the slow corner, and a
       compare-exchange network for the best 16 of 64 is about 20 levels deep.
     - Medium-high
     - One carry-propagate add, one compare level or one multiply per stage, carry-save trees,
       rank sorting and rank merges.
     - Synthesis of each unit at the slow corner. The latency check of every top-level case.
   * - 12
     - An equal plateau across the phi seam (global phi 94, 95 and 0) gives one seed in
       instance 5 and a second in instance 0, because instance 0 ordered its low halo after its
       core.
     - High
     - Every instance orders by its own columns, which agree across every boundary, seam
       included. Instance 0 keeps one seed for a fully equal row by breaking that row at core
       phi 0 only.
     - ``seam_inst0``, ``seam_inst5``, ``plateau``
   * - 13
     - The pileup threshold acted on rounded tower ET, so a tower just below it in the float
       model was excluded in fixed point, moving the window pileup by far more than the 2 %
       budget.
     - High
     - The calibration compares the unrounded EM and hadronic sum with the threshold and sends
       one flag per tower, which the pileup unit uses.
     - ``pileup_heavy_on``, the accuracy test of the model
   * - 14
     - One bit error in the first header after reset locks a link at the wrong lag, and every
       later good frame then fails its ID check until a realign.
     - High
     - A lock stays provisional until the trailer of its frame passes the CRC. A failed attempt
       is dropped and the next header tries again.
     - ``link_first_header``, ``link_rx_first_header``
   * - 15
     - The overlap removal had no priority setting, and its nearest-jet policy broke the rule
       that a jet is removed if and only if a qualifying e/gamma lies within the cut.
     - Medium
     - A priority bit selects whether jets or e/gamma are removed. Every object within the cut of
       a qualifying object of the other kind is removed, so order and equal distances have no
       effect. Qualification selects the e/gamma that take part.
     - ``olr_policies``, the overlap-removal unit tests and checker
   * - 16
     - The sorted tau list leaves its sorter ``TAU_LIST_WAIT`` cycles before the frame builder
       takes the objects of its crossing, and a new list comes every 10 cycles. One hold register
       sends the taus of crossing n + 1 in frame n, and a ring of two is overwritten before it is
       read. Nothing flags it.
     - Medium
     - The lists wait in ``TAU_HOLD_DEPTH`` entries (8 since jet merging), each tagged with its crossing sequence
       number, and the frame builder takes the list whose tag is its crossing. The readout
       checker asserts the tag of every list placed in a frame and that no list is overwritten
       before it is taken.
     - Beat 7 of every top-level case against the model, with the readout checker on in every
       case run with ``dv/tb/sim_chk.f``. ``readout_all_1`` and the other readout unit tests.
   * - 17
     - A tau seed that followed the plan's global-phi order would treat instance 5's high halo as
       before its core phi 15, like instance 0, so two equal towers at global phi 95 and 0 would
       seed in both instances.
     - Medium
     - The tau seed uses the tie rule as built for jets and e/gamma: each instance orders by its
       own columns, which agree across every boundary, and only a fully equal row is broken at
       core phi 0 of instance 0.
     - ``tau_seam_inst0``, ``tau_seam_inst5``, ``tau_boundary_inst2``, ``tau_boundary_inst3``
   * - 18
     - The test plan asked for seeds in the halo with clipped cones, which cannot happen. Tau
       seeds are core towers, and a 9 x 9 cone at core phi 0 or 15 reaches exactly the outer
       halo column.
     - Low
     - The tests place a halo maximum beside a core tower that it stops from seeding, cones that
       reach columns 0 and 23, and cones clipped by the padding at eta 0 and 31.
     - ``tau_halo_max``, ``tau_cone_halo``, ``tau_eta_edges``
   * - 19
     - Beat 0 leaves two cycles after ``ery_olr`` hands over its jets, about seven cycles before
       the large-radius list exists, so a count of large-radius jets sent cannot be in it. The
       field would be wrong, or the latency would have to move.
     - High
     - Beat 0 has no large-radius count. The valid bits of beat 8 give the number sent, and the
       readout checker asserts that beat 0 bits 127:84 stay zero.
     - ``lrj_counts`` (counts 0 and 4, a threshold that lets one or two through), and beats 0
       and 8 of every top-level case against the model
   * - 20
     - ``ery_olr`` loads the ``DPHI2`` of the new menu for the first crossing of a switch about a
       cycle before ``ery_lrjet`` computes the distances of the last crossing of the old menu.
       Sharing the copy of ``ery_olr`` would compute that crossing with two menus.
     - High
     - ``ery_lrjet`` keeps its own copy of ``DPHI2`` and of every other field it uses, each
       loaded when the marker reaches the stage that uses it. Its checker asserts each copy
       against the shadow menu at the marker.
     - ``lrj_switch``, ``lrjet_seed1``, ``lrjet_seed2``, ``lrjet_long``
   * - 21
     - A large-radius ET truncated to 0.5 GeV loses up to 0.47 GeV, 2.3 % of a 20 GeV jet,
       against the 2 % accuracy target of jets.
     - Medium
     - The ET is 17 bits at 1/8 GeV, the exact sum rounded half up once and clipped at full
       scale with the saturated bit set. The accuracy report measures large-radius jets with
       the figures of jets.
     - The large-radius accuracy test at N = 3, 5, 7 and 9 (``test_accuracy.py``),
       ``lrj_round_up``, ``lrj_all_twelve``
   * - 22
     - The tau list hold finds a list by its crossing sequence number, which a resync restarts,
       and no test resynced while a tau list waited for its objects. A frame could take another
       crossing's list, or a list could be left in the hold and matched later.
     - Medium
     - None needed in the hold. Resyncs at every cycle offset across the wait, new locks whose
       lists of sequence 0 and 1 wait beside the old lock's, and new locks 2 to 9 cycles after
       the last crossing start give every frame the list of its own crossing. The readout
       checker had owed the newer of two such lists to the first crossing and was fixed to owe
       the older one. The specification now states which crossing a short lock loses and the
       cycle in which a resync acts.
     - ``tau_resync_sweep``, ``tau_resync_meet``, ``tau_resync_strobe``, ``tau_resync_short``
   * - 23
     - The timing bits arrive in the header, but the alignment buffer of each link keeps payload
       words only and its 64 x 64 register file is full. Up to 8 crossings of a link wait
       there, so the bits of a crossing have nowhere to wait for its read.
     - Medium
     - Each link keeps a side array of 8 slots of 32 bits in registers. A good frame writes its
       header's bits into its slot when it marks the slot good, and the read side takes them
       with the slot, zero for a bad link. The link receiver checker asserts the bits of a good
       link against the header of the frame written to the slot being read.
     - ``oot_skew_max`` (``ALIGN_DELAY`` 63, arrival offsets 1 to 52, bits that differ on every
       link in every crossing), ``oot_bad_links``, ``link_rx_timing_full``,
       ``link_rx_err_timing_bit`` and every ``link_rx`` unit test, which check the timing bits of
       every group
   * - 24
     - ``ery_tower_cal`` forms the pileup flag ``below`` from the unrejected ET. A rejected tower
       above ``PU_THR`` would be left out of its row's density, while a zero tower is below the
       threshold and counts.
     - Medium
     - A rejected tower is a zero tower for every flag. Its ``below`` flag is ``PU_THR > 0``,
       and the tower calibration checker asserts every field of a rejected tower.
     - ``oot_pileup_zero``, and ``test_oot_fixed.py``, which compares the density and jets of a
       rejected tower with those of a raw zero tower
   * - 25
     - With a 15-column reach, a seed at core phi 7 of instance 1 and a subjet at core phi 0 of
       instance 2 are 9 columns apart. The seed takes part only at boundary 0/1 and the subjet
       only at 1/2, so two large-radius jets within R of each other are both reported.
     - High
     - With merging on, the large-radius reach is 8 columns everywhere, inside an instance and
       across a boundary, so every pair within reach lies between two facing halves. With
       merging off the reach stays the whole instance.
     - ``lrm_reach`` and ``lrm_reach_ring`` (pairs 8 and 9 columns apart across a boundary and
       inside one instance, merging on and off), ``test_lrmerge_fixed.py``
   * - 26
     - A (100 GeV, instance k, core phi 14), B (90 GeV, k + 1, phi 2) and C (80 GeV, k + 1,
       phi 8), with a cut that admits 6 columns. B seeds with C as its member, then merges whole
       into A, giving 270 GeV and no C, where one instance would give A with B, and C.
     - Medium
     - Whole-piece merging is the stated rule across a boundary, and the algorithm document
       says that the split can differ from that of one instance.
     - ``lrm_abc`` and ``lrm_abc_ring``, ``test_lrmerge_fixed.py``
   * - 27
     - Six APB ports are armed one by one. An orbit boundary between two arms leaves neighbours
       on different cuts for an orbit, and with a reused menu ID one side merges a piece into the
       other while the other keeps it, counting it twice.
     - High
     - Each word carries a check word that the hardware computes from the active fields the
       boundary decision reads. A mismatch makes the side absent on both sides, and it is
       flagged in beat 9 and counted.
     - ``lrm_staggered_switch_ring`` (same menu ID, a cut that moves a pair across R, no piece
       counted twice), ``lrm_neighbour_reset_ring``, ``lrm_align_mismatch``
   * - 28
     - The boundary adds about 10 cycles, and the chain coded as the rule reads is a
       combinational loop. A common ``ALIGN_DELAY`` makes an instance whose links arrive early
       exceed its own 80-cycle figure.
     - Medium
     - The jets are exchanged early so that the cross distances and order are ready when the
       pieces arrive, the chain is unrolled and pipelined, the latency is 72 cycles from the
       ring's latest link, and the interface document gives the arrival spread of 8 cycles
       that the limit leaves.
     - ``lrm_latency_skew_ring`` (ring testbench, instances whose links arrive at different
       offsets), ``make synth`` and ``make pnr-ery_lrmerge``
   * - 29
     - The free cycles of the weight RAM's read-modify-write are timed from the crossing phase.
       A resync whose new lock starts a crossing less than 10 cycles after the last crossing
       start then puts an APB write on a row read of the network.
     - Medium
     - The access takes a RAM cycle only when the stream's own valid bit, registered one stage
       ahead of the row read, shows no read in it, whatever the spacing of the crossings. The
       RAM holds 16 rows of 512 bits, one row per row group, and a frame that finds no score of
       its crossing gets zero and beat 0 bit 59.
     - ``an_short_lock`` (writes and reads across locks 2 to 9 cycles after the last crossing
       start, every score checked), ``anomaly_seed1``, ``anomaly_seed2``, ``anomaly_long``
       and the checker's assertion that no write meets a network read
   * - 30
     - A stuck tower at raw 255 that is hot-masked would force its region to 1023 if its
       saturation survived the mask.
     - Low
     - None needed. The specification already makes a masked or bad-link tower a zero tower
       for every flag, saturation included, and says so again for the regions.
     - ``an_hot_masked``
   * - G1
     - An instance reset in mid-traffic locks again and runs its reset menu (menu ID 0, no hot
       mask, zero thresholds). Its frames have the right timing, crossing ID, lock bit and
       instance ID, so a stuck tower that its run menu masks saturates the ring's MET and a MET
       condition fires every crossing until the next switch. The same mixing happens for an
       orbit when a boundary falls between the arm writes of the seven menus.
     - High
     - The global menu holds the instance menu ID it expects (``INST_MENU_ID``). An input with
       another menu ID is absent, flagged in the global frame and counted in
       ``INPUT_MISSED``. Run menus use nonzero IDs, and a start bit in beats 1 to 9 cuts an
       input like a drop of its valid.
     - ``chip_instance_reset`` and ``chip_staggered_arm`` (chip testbench), ``gl_wrong_ids``
       and ``gl_absent_cut`` (global testbench)
   * - G2
     - With 7-bit global phi a jet or large-radius slot is 35 bits and a tau slot 33, so four
       no longer fit a beat. Whole slots per beat need 13 beats.
     - High
     - A packed layout of 1,245 of the 1,280 bits, given bit by bit in the interface
       specification: exact field widths, no valid bit per slot (the counts of beat 0 give it),
       slots across beat boundaries, MET and MHT phi of 12 bits.
     - ``gl_full`` (full lists from every input, the largest value in every field), and every
       global and chip case, which compare all ten beats with the model
   * - G3
     - The eta of a row is detector geometry that the block does not know. A constant cosh
       table could be 17 % off in the mass squared of back-to-back jets, and no menu write
       could fix it.
     - Medium
     - ``cosh(eta1 - eta2) = C1 C2 - S1 S2`` from the menu's ``COSH`` and ``SINH`` tables of
       the rows. The cosine of the uniform phi bins stays a generated constant table.
     - ``gl_mass`` (the dijet mass at its threshold with two row geometries, against the
       model's float mass)
   * - G4
     - An empty slot ties with a valid jet of ET 0. With the jet threshold at 0 and pileup
       subtraction on, a valid jet floored to 0 ranks behind another instance's empty slots and
       is dropped, and a condition of four jets at ET 0 passes on an empty crossing.
     - Low
     - The order puts valid entries first, then ET, and only valid entries are counted,
       paired or sent.
     - ``gl_et0`` (valid objects of ET 0 beside empty slots, object conditions at threshold 0
       on an empty crossing)
   * - G5
     - ``FRAME_DELAY`` lowered from 109 to 104 while a frame is sent starts the next frame
       five beats into the current one, which either cuts it unseen or loses a crossing.
     - Low
     - ``FRAME_DELAY`` is taken when each crossing starts, a frame never starts fewer than 10
       cycles after the last, and a crossing that would is skipped and counted in
       ``FRAMES_SKIPPED``.
     - ``gl_frame_delay`` (writes under traffic in both directions)
   * - G6
     - A block reset alone while the host is in a transfer. The host sets up a ``STATUS`` read
       in the last cycle of the reset and waits in its access phase from the first cycle after
       it. The port never saw the setup phase, so ``pready`` never rises and the host waits
       for ever. A delta-eta or weight read held in its wait states when the reset comes ends
       the same way.
     - High
     - Fixed in releases 2.2 and 1.2. The port unit of both tops (``ery_apb_port``) notes a
       setup phase since reset, and answers an access phase without one in the next cycle
       with ``pslverr``, reading zero and writing nothing (*Interface specification*, "Reset"
       and the outcomes where requests meet). Every other answer of the port is unchanged.
       The bound checker of ``ery_apb_port`` asserts the answer and that ``pready`` is low in
       reset.
     - ``reset_held_access`` (a ``STATUS`` read set up in the last cycle of a reset, an
       ``ORBIT_LENGTH`` write set up in its first cycle and a delta-eta read set up in the
       cycle before it, each held through the reset, and reads set up in the first cycle
       after a reset), ``gl_reset_held`` (the same with a ``STATUS`` read, a ``FRAME_DELAY``
       write and a ``MENU_ARM`` write), and ``reset_first_cycle``,
       ``reset_status_first_cycle``, ``olr_reset_write``, ``an_reset_write``, ``gl_reset`` and
       ``gl_reset_sweep`` for the transfers that a reset cuts or that follow it
   * - G7
     - A ``FRAME_DELAY`` write during a switch moves a crossing's taking into the cycle in which
       the active menu loads. If that crossing kept its new-menu mark, it would read the shadow,
       which software may rewrite from the next cycle, and send a menu ID that was never armed
       and trigger bits of a mixed menu. A stage select taken before the load and still in use
       after it would do the same.
     - Medium
     - A crossing taken in the load cycle is not marked, and the load clears every mark and
       every register derived from one, the stage selects of ``ery_gl_decide`` and the mark
       channel of the MET CORDIC included. The bound checker of ``ery_gl_decide`` asserts that
       each stage reads the menu of its crossing.
     - ``gl_switch_load_edge`` (takings in the cycle before, of and after the load, with
       shadow writes from the load on), ``gl_switch_edges``
   * - G8
     - The description of ``ery_ram_rmw`` said that a request held through a reset starts its
       row read after it. Read at the block, a delta-eta write accepted before a reset would
       then land after it and answer a read set up in the first cycle after the reset with
       the write's word.
     - Medium
     - The register file's request is reset, so no access survives a reset of the block, and
       the description now says so. No access reads or writes the RAM while ``rst_n`` is low,
       which the checker of ``ery_ram_rmw`` asserts.
     - ``ram_table_seed1``, ``ram_table_seed2``, ``ram_weight_seed1``, ``ram_weight_seed2``
       (a reset in every cycle of an access), ``olr_reset_write``, ``an_reset_write``
   * - G9
     - The frame store was described as five entries of 1,180 bits. Without the seven spare
       bits of the header, the trigger words and the request bit, an entry holds 1,173 bits.
     - Low
     - The description now gives 1,173 bits an entry and 5,865 bits in all.
     - ``make synth-global`` (register count of ``u_frame``)
   * - P1
     - Settings banks of the preprocessor live unwritten or stale. With the per-channel settings
       in a register file, the active bank holds random contents after reset, so frames with
       random ETs and a clear error flag leave once the crossing ID locks. With banks that swap
       roles, a switch that changes one field runs every channel on settings from two switches
       back.
     - High
     - The settings are reset flops: a shadow copy that software writes and an active copy
       loaded from it at the switch. The reset values mask every channel, and every frame
       carries the source error flag until the first switch after a reset.
     - ``pre_after_reset`` (frames on the reset settings, then the first switch),
       ``pre_switch_one_field``, ``pre_register_map``
   * - P2
     - The saturated-pulse rule overrides the mask and bad samples. A sparking masked channel
       with one sample at 1023 gets ET 255 from the saturated rule, and a saturated pulse beside
       a bad sample gets 255 or 0 depending on which rule is read first.
     - High
     - The rules apply in a fixed order: bad first (ET 0 and the decision bad), then the mask,
       then the saturated-pulse rule, then the normal path. The counters count good, unmasked
       decisions only.
     - ``pre_saturated`` (a saturated pulse on a masked channel and beside a beat error),
       ``pre_lane_saturation``
   * - P3
     - The switch lands three crossings before the boundary. Applied to the decisions made from
       the samples of crossing ``n = 0``, new settings reach the frames of crossings 3561 to
       3563 of the old orbit while the instance switches its menu at crossing 0, and with
       ``ADC_DELAY`` above 2 one frame's decisions could straddle two settings.
     - Medium
     - The first decision with the new settings is that of crossing ``m = 0``, from the ADC
       frame three crossings after the boundary. Each expected ADC frame is tagged at its
       crossing start, and every decision uses the settings of its frame.
     - ``pre_switch`` (pulses in the filter window around the switch, status read at ``S(k)``,
       ``S(k) + 1``, ``E(n1) + 1`` and ``E(n1) + 3``), ``pre_switch_one_field``
   * - P4
     - A frame cut mid-way marks only the later beats bad. Whether an ADC frame is taken is
       known only at beat 7, after the lanes have processed beats 0 to 6, so a frame whose beat 5
       has valid low leaves good samples in the history and ETs and counts from a rejected
       frame.
     - Medium
     - The taken bits of the last seven frames are applied in the frame unit, where a decision
       whose window holds a frame not taken is zeroed and marked bad before the counters count.
       The sample's own bit carries only beat errors.
     - ``pre_beat_errors`` (frames cut at each of beats 0 to 7, missing frames, beat errors)
   * - P5
     - The spy has no room for the bad bits. 64 samples of 10 bits fill a 640-bit word, so a
       capture with a beat error cannot show which samples are bad.
     - Medium
     - 128 words of 82 bits, one ADC beat with its beat error and in-order bit, written beat by
       beat, so that APB reads are served in the free cycles during a capture.
     - ``pre_spy`` (captures with beat errors and a cut frame, read during the capture),
       ``pre_regs_spy``, ``pre_regs_spy_2``
   * - P6
     - The lag at the instance closes only with a short pipeline. With ``ADC_DELAY`` up to 13
       and 17 to 19 cycles from beat 0 to the header, the lag reaches 6 at zero transport and 7
       beyond one cycle of transport, which the instance never locks.
     - Medium
     - ``ADC_DELAY`` is at most 9 and the header leaves 12 cycles after beat 7, with the
       pedestal term folded into the adder of ``f(m)``, the rounding into the gain product and
       the ET compare beside it, so the lag is at most 5 at zero transport.
     - ``pre_adc_delay0``, ``pre_adc_delay9`` (header 12 cycles after beat 7 in every
       frame), ``pre_chain_adc0`` (lag 4 measured on all 24 links)
   * - P7
     - The lag fits, but the alignment buffers do not. An arrival offset of 49 + ``ADC_DELAY``
       cycles needs ``ALIGN_DELAY`` of 60 to 69 at the instance, and the instance takes at
       most 63, so with one timing for both chips a column with ``ADC_DELAY`` above 3 is bad in
       every crossing although its link locks.
     - Medium
     - None in the block. The specification gives the offset, lag and least ``ALIGN_DELAY`` for
       every ``ADC_DELAY`` (*Interface specification*, "Lag at the instance"), and the
       instance is given its ``bc0`` one crossing later than the preprocessors when the offset
       is above 52.
     - ``pre_chain_adc9`` (the instance's ``bc0`` one crossing later, lag 4 and phase 8 on
       all 24 links), ``test_pre_chain.py``
   * - P8
     - ``ADC_DELAY`` switched with the settings. A smaller value at a switch moves the next ADC
       frame into the beats of the previous one and the next link frame into the previous
       frame's words, so both are cut.
     - Medium
     - ``ADC_DELAY`` is taken at the phase lock, so a change needs a resync, and a crossing of a
       new lock whose ADC frame would start less than 10 cycles after the last expected one
       expects no frame.
     - ``pre_adc_delay0`` (a write of 9 under traffic that waits for the next lock),
       ``pre_resync``
   * - P9
     - Two resyncs in quick succession put two frames on the links at once. A lock ends with
       crossing ``a`` at ``E = 100``, a resync locks a crossing at ``E = 102``, which expects no
       frame, and a second resync locks crossing ``c0`` at ``E = 104`` with the ID. Compared only
       with the lock before it, which expected no frame, ``c0`` expects a frame whose beats fall
       on beats 4 to 7 of ``a`` and whose link frame falls on words 4 to 9 of ``a``'s.
     - Medium
     - A crossing of a new lock is compared with the last expected frame of any earlier lock, kept
       through locks that expect none, so ``c0`` expects no frame and ``c1`` is the first sent.
     - ``pre_double_resync`` (these steps, with no frame and no ``MISSING_FRAMES`` count for
       ``c0``)
   * - P10
     - The saturated target fails at its lower edge. An in-time pulse of the saturation
       amplitude with noise of 1 count stays at 1022 or below in about a third of the crossings,
       takes the normal path and gives 195, not 255.
     - Low
     - The target is stated for pulses whose own sample is saturated. A pulse that stays below
       1023 is an unsaturated pulse of the first target.
     - ``test_saturated_lower_edge`` (``test_pre_accuracy.py``, pulses of 973 to 976 counts)
   * - P11
     - The switch boundary at the crossing that locks the ID was ambiguous. After an arm and a
       resync, a strobe with ``bc0`` locks the phase and the ID at a crossing of ID 0, and the
       switch rule did not say whether that crossing is the boundary or the next orbit's is.
     - Low
     - The boundary includes the crossing whose strobe and ``bc0`` lock the ID, as the frame rule
       does.
     - ``pre_switch_at_id_lock``
   * - P12
     - A refused ``CTRL`` write with other command bits was undefined. ``SET_ARM`` with
       ``COUNTER_CLEAR`` or ``RESYNC`` while a switch is armed is refused, and the specification
       did not say whether the other commands act.
     - Low
     - A refused ``CTRL`` write starts none of its commands, as for the instance.
     - ``pre_ctrl_refused``
   * - R1
     - Alignment slots were shared by the crossings of different locks. After a resync, the
       read of an old crossing (or the release of a crossing lost to a short lock) cleared the
       slot that the new lock's crossing of the same sequence number modulo 8 had stored, so
       good links were zeroed and flagged in the first crossings of the new lock.
     - High
     - A crossing whose read start follows a resync that came after its start is stale. It is
       sent with every link bad, and its read releases no slot and reads no buffer. The link
       checker numbers the frames written on each link and checks reads by that number.
     - ``relock_slots``, ``relock_lost_crossing``, ``relock_read_short``,
       ``relock_read_late``, ``link_rx_relock``, ``link_rx_relock_lost``,
       ``link_rx_relock_reading``
   * - R2
     - The event of an accept soon after a resync was undefined while its slot's frame was
       still to be written, and an accept just before a slot's first frame since reset gave
       zero frame words although that frame was in the event's copy.
     - Medium
     - The event carries the last frame of its slot whose beat 0 left before the copy started,
       whole (*Interface specification*, "Level-1 accept and readout"), and the copy decides
       at its first line read whether the slot holds a frame.
     - ``readout_resync_write``, ``readout_accept_write``
   * - R3
     - Each calibrated part was rounded to 1/32 GeV before the window sums, so a fraction that
       is the same on every part adds up. With unit gain and an offset of half an LSB a 20 GeV
       jet at N = 7 read 7 % high.
     - High
     - The calibrated stream carries each tower's residual, and the jet window sums and the
       pileup density take the exact tower ET, rounded once (*Algorithm specification*,
       "Calibration", "Window sums", "Pileup").
     - ``cal_half_lsb_n7``, ``test_cal_accuracy.py``, ``win_pileup_seed1``
   * - R4
     - A reset of one cycle left the large-radius list and the raw stream's towers loaded while
       their sideband was clear.
     - Low
     - Both clear in every reset cycle.
     - ``lrm_reset_one_cycle``, ``lrmerge_short_reset``, ``link_rx_reset_short``
   * - R5
     - Three bound checkers named a crossing by its 8-bit sequence number, which a resync or a
       wrap repeats while crossings are in flight, and fired on a correct design.
     - Low
     - The readout checker matches crossings by their order and counts crossing starts for the
       accept rule, and the link checker numbers written frames.
     - ``resync_monitor_counts``, ``accept_seq_wrap``, ``readout_accept_wrap``,
       ``relock_read_short``
   * - R6
     - The read side kept 8 crossings waiting for their read starts, which holds only while
       crossings start 10 cycles apart. A resync every 2 cycles, each locking on the next strobe,
       starts crossings 2 cycles apart, so at ``ALIGN_DELAY`` 63 new starts overwrote waiting
       crossings. The old lock's last six crossings were never sent, and the lost first crossing
       of the burst was sent with every link bad.
     - High
     - The queue holds 32 crossings, more than can wait at ``ALIGN_DELAY_MAX`` with starts 2
       cycles apart, and the link checker asserts that no start takes a waiting entry.
     - ``resync_burst``, ``resync_burst_random``, ``link_rx_resync_burst``,
       ``link_rx_resync_burst_long``, ``link_rx_resync_burst_random_1``
