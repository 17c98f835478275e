Mutation testing
================

Mutation testing measures whether the tests can see a fault in the RTL. A mutant is a
deliberate test bug: one line of one unit is changed, a copy of the design with that change is
simulated with one named test, and the test must fail. The faults are applied only to copies
under ``build/mutants/<id>/``, never to the product sources.

The table
---------

The table ``dv/mutants/mutants.tsv`` holds 117 mutants, one a row, from ten draws of
``scripts/draw_mutants.py`` and five rows that carry earlier faults again. The first seven
draws cover the units of ``ery_l1calo``, the eighth covers the global stage ``ery_l1global``
(see The global stage, below) and the ninth and tenth the tower preprocessor ``ery_l1pre``
(see The tower preprocessor, below). The first draw gave
M01 to M30 and was committed before any mutant was run. When the seed finder, the e/gamma
finder and the pileup were rebuilt with fewer pipeline stages, the lines of M11 to M15 were
gone, so those rows left the table. Their faults came back later as M57 to M61 (below). A
second draw then added M31 to M36. The third draw added M37 to M40 from the lines of the tau
feature alone (``--since`` with the last revision before it), that is ``ery_tau``, the tau
list hold, the tau lines of the frame builder and register file, the density output of
``ery_pileup`` and the cone-size select of ``ery_win_sum``. The first draw put 30 rows on
about 1,650 candidate lines, and the tau feature has 144, which gives fewer than 3 rows at the
same density. The draw therefore took the least of 4 rows, 2 of each class
(``--per-class 2``). The fourth draw added M41 to M44 from the lines of the large-radius jet
feature alone, that is the new unit ``ery_lrjet`` (unit ``lrjet``, caught by ``lrjet_seed1``)
and the large-radius lines of the frame builder and register file. The feature has 121
candidate lines, which gives 2.2 rows at the first draw's density, so this draw also took 4
rows, 2 of each class. The fifth draw added M45 to M48 from the lines of out-of-time rejection
alone: the timing bits of the link receiver, the rejection and group counts of
``ery_tower_cal``, the crossing totals of ``ery_sums``, and beat 9, the counter and the spy's
timing words in the readout. The feature has 97 candidate lines, which gives 1.8 rows at the
first draw's density, so this draw took 4 rows, 2 of each class, as well. The sixth draw added
M49 to M52 from the lines of jet merging alone: the new unit ``ery_lrmerge`` with
``ery_lrmerge_side`` (unit ``lrmerge``, caught by ``lrmerge_seed1``), the entries of
``ery_lrjet``, the frame wait ``ery_ro_wait`` and the merging lines of the frame builder and
register file. The feature has 211 candidate lines, which gives 3.8 rows at the first draw's
density, so this draw took 4 rows, 2 of each class. ``ery_lrjet`` now ends at its entries, and
the list register that carried M42 (its valid select swapped) is gone. M42 was rewritten onto
the entry register, which has the same select, and was killed there again. M41 followed its
line as it moved. The seventh draw added M53 to M56 from the lines of the anomaly score
alone: the new unit
``ery_anomaly`` (unit ``anomaly``, caught by ``anomaly_seed1``), the tagged hold
``ery_ro_hold`` that now holds the tau lists and the scores, and the score and weight-window
lines of the frame builder and register file. The feature has 201 candidate lines, which
gives 3.7 rows at the first draw's density, so this draw took 4 rows, 2 of each class. The
read-modify-write access of the delta-eta table then moved into ``rtl/ery_ram_rmw.sv``, which
serves the weight RAM too, and M22 (the word select of the merge, ``==`` made ``!=``) follows
its line there, where the same compare reads ``word == WORD_INDEX_W'(index)``. It was killed
again by ``olr_seed1``. Both RAMs and their address selects then moved into
``rtl/ery_ram_shared.sv``, and M53 and M54 follow their lines up ``rtl/ery_anomaly.sv``.
When the register file came to drive both RAMs from one set of request registers, M29, M30,
M35, M36, M40, M44 and M56 followed their lines down ``rtl/ery_ro_regfile.sv``. These seven,
M22, M53 and M54 were killed again by the tests named in the table. When the checkers' copies
of both RAMs came to follow the RAM's own writes, M21, M22, M32, M53 and M54 were run again and
killed, M22 now first by the row check of ``rtl/chk/ery_ram_written_chk.sv`` in ``olr_seed1``. The
withheld jet word of ``ery_lrmerge`` added lines above M49 and M50, which followed their lines
down the file and were killed again by ``lrmerge_seed1``. M51 was killed again by
``readout_lrj_missing`` once that test ran with every assertion of the readout checker on.

The transfer logic of both register files then moved into the APB4 port unit
``rtl/ery_apb_port.sv``, and the rows of the moved and shifted lines followed them:

.. list-table::
   :header-rows: 1

   * - Rows
     - Line that now does the job
   * - M30
     - The ``pready`` of a register answer in the cycle after its setup phase, now in the
       port (``rtl/ery_apb_port.sv``).
   * - M89
     - The write strobe of the access phase, ``write_now`` in ``ery_gl_regs``, is now
       ``request.commit`` in the port, with the same ``&&`` made ``||``.
   * - M29, M35, M36, M40, M44, M56
     - The same lines further down ``rtl/ery_ro_regfile.sv``. M36 (``spy_rd_req``) moved out
       of the setup branch into the start of a held transfer.
   * - M86, M87, M88, M90, M91
     - The same lines further down ``rtl/ery_gl_regs.sv``, and M90 and M91 one line up.

The draw's readout unit now includes ``ery_apb_port.sv``. At the same time the access of
``ery_ram_rmw`` stopped starting RAM cycles in reset, which moved M22 one line down, and a
longer comment above the withheld jet word moved M49 and M50 one line down
``ery_lrmerge.sv``. These 16 rows were run again with ``scripts/run_mutants.py --only M22
M29 M30 M35 M36 M40 M44 M56 M49 M50 M86 M87 M88 M89 M90 M91 --jobs 1``, and each was killed by
the test named in the table. M30 is now caught by the readout checker (``pslverr`` or
``prdata`` without ``pready``) and M89 by the global register checker (a refused transfer
changed a setting).

M57 to M61 carry the faults of the removed rows M11 to M15, each with its old operator and
class, on the line that now does the old line's job. Their test is the one the old row named.

.. list-table::
   :header-rows: 1

   * - Row
     - Old row
     - Line that now does the job
   * - M57
     - M11
     - The pileup now sums, scales and rounds the densities in one stage, so the enable of the
       stage after ``enable_centre`` is ``enable_pileup`` (reset value flipped), where it was
       ``enable_sum``.
   * - M58
     - M12
     - The window mask of the left row taps moved into the window-size select of
       ``ery_seed``, and the line that forms the left taps (``left_tap[d]``) has no select. The
       row puts the old fault on that line in the old line's form, with ``taps`` for
       ``row_taps``, so the taps inside the window read as zero. This is the one row whose new
       text is not an operator applied to the present line.
   * - M59
     - M13
     - The valid condition of the item format in ``ery_seed``, now
       ``quad_valid[SEED_DEPTH][quad] && value.corner == corner``, is inverted.
   * - M60
     - M14
     - The e/gamma finder gives a tie to the earlier neighbour by the strict compare of
       ``first_best``, which is made ``>=``.
   * - M61
     - M15
     - The e/gamma finder no longer pads the valid flags of its candidates. Its items are
       gated by the delayed sideband, whose reset is in ``ery_sb_delay``, shared with the seed
       and tau finders. The reset value of that delay line is flipped.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - ``id``
     - Name of the mutant (``M01`` to ``M121``, without M11 to M15, whose faults M57 to M61
       carry)
   * - ``unit``, ``file``, ``line``
     - Unit and source line that carry the fault
   * - ``class``
     - ``control`` or ``datapath``
   * - ``operator``
     - Fault operator that made the new text
   * - ``old``, ``new``
     - Source text of the line before and after the change, without indentation
   * - ``test``
     - Name of the test, from a test list, that must fail
   * - ``status``
     - Result of the last recorded run, ``equivalent`` for a row proved equivalent, or
       ``unproved`` for a survivor whose proof gave no answer

The draw works as follows:

1. The units' files are scanned for lines that can carry a fault: assignments and ``if``
   conditions outside port lists, declarations, loop headers and reset conditions.
2. The list of ``file:line`` keys is shuffled once with ``shuf``. Its random source is a byte
   stream made from SHA-256 of a fixed seed (``erinys-jet-mutants-1`` for the first draw,
   ``erinys-jet-mutants-2`` for the second, ``erinys-jet-mutants-3`` for the third,
   ``erinys-jet-mutants-4`` for the fourth, ``erinys-jet-mutants-5`` for the fifth,
   ``erinys-jet-mutants-6`` for the sixth, ``erinys-jet-mutants-7`` for the seventh,
   ``erinys-jet-mutants-8`` for the eighth and ``erinys-jet-mutants-9`` for the ninth), so
   each draw can be repeated exactly.
3. The shuffled lines are taken in order, at most one per unit and class in the first pass,
   two in the second and so on, until the draw has its number of control and datapath lines:
   15 of each in the first, eighth and ninth draws, 3 of each in the second (``--per-class 3``) and
   2 of each in the third to seventh. Lines that carry a row already are skipped, and new rows are numbered
   after the highest id.
4. Each line gets the first operator of the fixed list below that applies to it.

A line is control logic when it lies in a reset branch, is an ``if`` condition, or writes a
signal whose name ends in a control word (valid, enable, count, pointer, state, flag, sideband
and the like). The class comes from names alone, so a few rows can be classed by hand
differently. M30 changes ``pready``, an APB handshake, but is classed as datapath because
the name is not split into words.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``reset_value``
     - Flip a ``'0``/``'1``/``1'b0``/``1'b1`` constant in a reset branch
   * - ``eq_ne``
     - ``==`` and ``!=`` swapped
   * - ``lt_le``, ``gt_ge``
     - ``<`` and ``<=``, ``>`` and ``>=`` swapped
   * - ``add_sub``
     - Binary ``+`` and ``-`` swapped, or ``+=`` and ``-=``
   * - ``and_or``, ``land_lor``
     - ``&`` and ``|``, ``&&`` and ``||`` swapped
   * - ``drop_negation``
     - ``!`` or ``~`` removed
   * - ``invert_condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``swap_ternary``
     - Arms of ``c ? a : b`` swapped
   * - ``const_01``
     - A 0/1 constant flipped outside a reset branch
   * - ``off_by_one``
     - A decimal constant increased by one

Operators never touch index or part-select expressions. Rows are never removed except when
their mutant does not build. When a row's line is gone, the row moves with the same operator
to the line that now does that job. A later draw only adds rows: run
``python3 scripts/draw_mutants.py --add --seed <new seed>``.

Running the mutants
-------------------

Run every mutant, or only the rows that you name, with::

    make mutants
    make mutants MUTANTS="M66 M80" JOBS=2

The target calls ``scripts/run_mutants.py`` with the simulator command of the flow. You can
also call the script directly from the repository root, with ``--sim`` or with the command in
``ERY_SIM_CMD``. Use ``--only M04 M08`` to run some rows (``MUTANTS`` passes them on),
``--jobs N`` to set the parallel runs, and ``--record`` to write the results into the
``status`` column.

For each row, the script checks that the source line still reads exactly the ``old`` text,
copies ``rtl/`` and ``dv/`` into ``build/mutants/<id>/``, replaces the line, and runs the row's
test in the copy. Top-level cases get their vectors from the model once, in
``build/mutants/vectors/``. Every catching test is first run without a fault, and its mutants
are not run if that baseline fails.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - Killed
     - The test failed by a testbench check, a bound assertion, the cycle watchdog or the
       comparison with the model
   * - Survived
     - The test passed
   * - Not run
     - Build error, wall-clock time-out, a simulator exit without a check failure, or a
       baseline that fails. This is never a kill.
   * - Dropped
     - The source line no longer reads the ``old`` text. The row must then follow its line, or
       move to the line that now does its job.

The script prints one line per mutant and closes with ``N passed, N failed, N unproved``.
Passed counts killed mutants. Failed counts survived, not run and dropped mutants, except those
waived in ``dv/mutants/waivers.txt``, those proved equivalent and the survivors of rows recorded
``unproved``. An unproved survivor is printed as ``UNPROVED (survived)`` and counted on its own,
never as passed, and ``doc/known_issues.rst`` must give its longest proof run. A row recorded
``unproved`` that does not survive counts as killed or failed like any other row. The script
exits non-zero when any mutant fails.

Waivers
-------

At most two mutants may be waived, each with a reason, and only when it is equivalent or
cannot be observed at the block's ports.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Reason
   * - M17
     - Equivalent. Both sorters have a tree list of K entries, so the line after the default
       overwrites every bit of ``fresh_item``.
   * - M25
     - Unobservable. ``step`` is read only while ``running`` is high, and the ``start`` that
       sets ``running`` also loads ``step`` with zero.

The M17 proof uses Yosys's equivalence passes (``equiv_make``, ``equiv_struct``,
``equiv_simple``, ``equiv_induct``) on the jet and e/gamma sorter cores, product against
mutant, in ``dv/mutants/proofs/M17.ys``. It proved 74,177 of 74,177 equivalence cells in
11 minutes. The same check with eqy did not finish its partitioning within 12 minutes. The
M25 waiver rests on the argument above, because neither its eqy proof nor the equivalence
checker at the ports of ``ery_sums_xy`` decides it (below).

Equivalence proofs
------------------

A survivor that no test can kill may instead be proved equivalent to the product. Such a row
has the status ``equivalent``. The runner takes that status from the table, does not run the
proof, and needs ``dv/mutants/proofs/<id>.eqy`` or ``dv/mutants/proofs/<id>.cut`` to exist.
It still runs the mutant, prints ``EQUIVALENT`` when it survives, and counts it neither as
failed nor as a waiver. A row is set to ``equivalent`` only after its proof has passed.

Run the proofs from the repository root with ``make mutant-proofs``, which calls
``dv/mutants/proofs/run.sh``::

    make mutant-proofs                  # every proof, M03 to M119
    make mutant-proofs PROOFS="M28 M57" # named proofs only

The script makes the mutated copies with ``scripts/run_mutants.py --copy-only``, runs each
proof into ``build/mutants/proofs/<id>/``, and exits non-zero unless every proof passed. A
proof at a cut (``<id>.cut``) runs the equivalence checker through the command in the make
variable ``EQ_MUTANT_CMD`` (``tools/tools.mk``) with a budget of ``ERY_PROOF_BUDGET`` seconds
(default 900), and passes only when the checker proves the two designs equivalent. An eqy
proof runs with at most ``ERY_PROOF_JOBS`` (default 4) parallel jobs and passes only when eqy
ends with ``DONE (PASS)`` and no partition failed. A failed, undecided or timed-out proof
fails.

Proofs at a cut
~~~~~~~~~~~~~~~

M28, M43, M52 and M57 are proved at the ports of a cut: the smallest set of modules that holds
the mutated line and every module that reads the mutated register, or a signal that the
mutation can change. Each cut is read through a wrapper with plain ports in
``dv/mutants/proofs/``. M28, M43 and M52 are proved with the equivalence checker. Their file
``<id>.cut`` names the cut's top, the sources with the wrapper, and any RAM that is kept as a
box, and the script swaps the row's file for its mutated copy. M57 is proved with eqy at its
cut (below).

The checker proves the following claim. Both designs start with ``rst_n`` low for one cycle.
From then on every input of the cut, ``rst_n`` included, is free in every cycle, and every
output of the cut must be equal in every cycle. Registers without a reset start with the same
contents in both designs. A RAM kept as a box is compared at its pins, so its inputs must be
equal in every cycle and its read data is one input shared by both designs. This holds
because a RAM that receives the same inputs returns the same data, as long as both copies
start with the same contents.

The cut loses nothing, for the following reasons:

1. Only modules inside the cut differ between the product and the mutant.
2. Every reader of a signal that the mutation can change is inside the cut, so every signal
   that leaves the cut is an output of the proof and is shown equal in every cycle.
3. The logic outside the cut sees the cut only through those outputs. It therefore receives the
   same values in both designs, and its registers and the block's ports follow the same
   sequence.
4. The inputs of the cut are free in the proof. In the block they are driven by the logic
   outside the cut, which gives one of the sequences that the proof covers.

A proof at a cut that misses a reader can fail although the block is equivalent, but it can
never pass for a mutant that the block shows at its ports.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Cut and wrapper
     - Readers inside the cut
   * - M28
     - ``ery_ro_latbuf`` and ``ery_ro_derand`` (``ery_ro_latbuf_derand_ports.sv``), with the
       latency buffer RAM as a box
     - ``line_index`` is an output of the latency buffer that only the derandomizer reads. It
       forms the write address of the event RAM and is compared with the last line, both under
       ``line_we``. The event RAM stays logic, because its write address carries
       ``line_index`` while ``line_we`` is low. The latency buffer RAM does not depend on
       ``line_index``.
   * - M43
     - ``ery_ro_frame`` (``ery_ro_frame_ports.sv``)
     - ``hold_lrjets`` is internal to the frame builder and is read only by beat 8.
   * - M52
     - ``ery_ro_wait`` and ``ery_ro_frame`` (``ery_ro_wait_frame_ports.sv``)
     - ``objects_entry`` selects the stored jets, e/gammas and sideband of the wait. The jets
       and e/gammas go only to the frame builder. The sideband, gated by ``objects_due``, goes
       to the tau list hold and the score hold as well, so the wrapper shows it, and the
       wait's sums, at its ports. The holds then receive the same inputs in both designs.
   * - M57
     - ``ery_pileup`` and ``ery_seed`` (``ery_pileup_seed_ports.sv``)
     - ``enable_pileup`` sets the jet ET of the cycle after reset, and only the seed finder
       reads the jet ET. It reads it under its own sideband, which is reset.

The equivalence checker gave no answer on the cut of M57 within its 900 s budget, so M57 is
proved at the same cut with eqy (``M57.eqy``), set up as under Proofs with eqy. The candidate
items and keys carry the fault through the quad pipeline of the seed finder. On those two
partitions PDR had no verdict after 10 minutes, with several thousand clauses in its last
frame, so they are proved by k-induction over 16 cycles. That is more than the 10 cycles from the reset of the
enable to the items.

The proofs of M28, M43 and M52 were made with eqy at the ports of the whole readout until the
readout gained the frame wait, the anomaly score and the shared RAM module. On that readout
the M28 proof left one of 396 partitions without a verdict, after 50 minutes in one run and
after an hour in another, and the M52 proof had no verdict on the same partition after
20 minutes. M43 was not run again. The open partition was the 8-entry tau list hold, which
reads none of the three lines. The cuts above leave it out, and the eqy files of the three
proofs and the readout wrapper were removed.

The checker was also run by hand, with the same script, on three mutants that tests kill:
M51 (a reset value of the frame builder's large-radius hold, beside M43) and M39 at the frame
builder, and M27 at the latency buffer and derandomizer. It found each of them not
equivalent, in under 30 s.

Proofs with eqy
~~~~~~~~~~~~~~~

M03, M33, M57, M66, M80, M107, M115 and M119 are proved with eqy (the last three under Proofs
of the preprocessor draw). The equivalence checker, run by hand on M03
and M33 with the claim of the proofs at a cut and at the same ports as their eqy proofs, gave
no answer within its 900 s budget on either, nor did it on M66 and M80 (below). Each eqy proof
is set up as follows:

1. The gold design is the product source and the gate design is the mutant copy in
   ``build/mutants/<id>/``. A unit with interface ports is read through a wrapper with plain
   ports in ``dv/mutants/proofs/`` (``ery_link_rx_ports.sv``, ``ery_pileup_seed_ports.sv``,
   ``ery_gl_input_frame_ports.sv``, ``ery_gl_decide_ports.sv``). A wrapper must drive
   every field of the interfaces that its units read from a port of its own.
   Both designs are flattened, and memories are mapped to registers.
2. Registers without a reset start at zero in both designs (``setundef -init -zero``), and
   X propagation is off. Both designs therefore start in the same state, and the proof
   covers every input sequence from there, with a reset in any cycle. It does not cover
   other power-up contents of the unreset registers inside a partition.
3. The mutated register and the registers that qualify its use are kept out of name matching,
   so they fall into one partition with their reset logic. M25, M66 and M80 leave them out
   with ``gold-nomatch`` and match every other net by name. M03, M33 and M57 match only the
   ports and the registers outside that group (``nodefault``). Every matched net is a cut
   point, and each is proved in one partition.
4. Each partition is proved with ABC's PDR (``engine abc pdr``). The M25 partitions that hold
   multipliers and the M57 partitions of the candidate items and keys are given k-induction
   with an SMT solver instead. M66 and M80 stop each partition after 300 s (``timeout`` of the
   strategy), and a partition stopped there fails the proof.

M03, M33, M57, M66 and M80 leave the following registers out of matching:

.. list-table::
   :header-rows: 1

   * - Mutant
     - Registers
   * - M03
     - ``tm_bcid_locked`` and ``tm_start`` in the link timer, ``in_valid_q``, ``in_start_q``
       and ``enable_q`` in every lane
   * - M33
     - ``product_pair_first``, ``product_first``, ``acc_base_x`` and ``acc_base_y``, the
       valid and first flags of every stage before ``lane_valid``, ``running`` and ``step``
   * - M57
     - ``enable_pileup`` and ``jet_value`` (with ``jet_next``) in the pileup, and in the seed
       finder every register but ``seed``, ``tower_et``, ``window_size``, ``seed_thr``,
       ``jet_thr`` and ``row_equal``, so the quad pipeline and the sideband delay line stay in
       the partitions of the outputs
   * - M66
     - ``xing.first`` and ``xing.start``, the first flag and the start strobe of the crossing
       context, which then lie in the partition of each store entry of the frame builder
   * - M80
     - ``sum_select``, ``sum_menu`` and ``sum_in_valid`` in the condition unit, which then
       lie in the partition of each stored pass bit ``sum_store``

M33 keeps the whole step control in the partition of ``acc_x`` and ``acc_y``, because the
mutant's ``acc_base`` differs from the product's after a reset until the first step of the
next crossing. The proof needs the flags to show that no ``lane_valid`` comes before that step.
With ``lane_valid`` matched as a cut point instead, the ``acc_x`` and ``acc_y`` partitions
fail. The lane multiply is cut at the registers ``operand_*``, ``product_sum_*``,
``product_carry_*``, ``product_x``, ``product_y`` and ``lane_sum_*``, which are matched.
Each multiplier then lies in a partition with the same logic on both sides, and PDR proves
it in 3 s or less. The combinational nets of the lanes (``lane_column``, ``lane_cos``,
``lane_sin``, ``reduced_sum`` and ``reduced_carry``) are not matched.

The link buffers of M03 do not depend on the mutated register, so they are read as black boxes
and everted (``expose -evert``). Their inputs then become outputs that the proof must show
equal, and their read data becomes one input shared by both designs, as for a box of the
equivalence checker.

The link receiver wrapper passes ``xing_start`` out through one register. The port is
driven by the timer's ``tm_start``, which qualifies the read queue's copy of
``tm_bcid_locked``. If the port net were matched, ``tm_start`` would become a free cut point
and the queue's partition would fail. Comparing the port one cycle late still compares every
cycle of it.

M03 is the reset value of a register that is a port of its own module, so it is not
equivalent at that module's ports. An earlier proof at the link timer's ports proved 22 of 23
partitions and failed on ``tm_bcid_locked`` itself. With ``rst_n`` held low for one cycle, the
register reads 1 in the mutant and 0 in the product until the first cycle after reset is
released. The proof is therefore made one level up, at the ports of the unit that reads the
register together with its qualifier. M28 is the same case, and its cut holds the
derandomizer for this reason.

Proof results
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Mutant
     - Proof
     - Result
   * - M03
     - ``M03.eqy``, ``ery_link_rx`` with plain ports (``ery_link_rx_ports.sv``)
     - Proved, 1025 of 1025 partitions, in 867 s by ``run.sh M03 M28 M43`` with 4 parallel
       jobs, on the link receiver with the timing bits. The read side's copy of the timing bits
       is the longest partition, at about 11 minutes.
   * - M25
     - ``M25.eqy``, ``ery_sums_xy``
     - Not proved. With the lane multiply in two stages, 70 of 93 partitions are proved,
       ``acc_x`` and ``acc_y`` among them. Two partitions of the carry-save outputs of the
       lane multiplier were undecided after 12 minutes, and 21 had not started when the run
       was stopped after 15 minutes. The equivalence checker, run by hand at the ports of
       ``ery_sums_xy`` with the claim of the proofs at a cut, gave no answer within its
       900 s budget.
   * - M28
     - ``M28.cut``, latency buffer and derandomizer
     - Proved in 109 s by ``make mutant-proofs PROOFS="M57 M28 M43 M52"``
   * - M33
     - ``M33.eqy``, ``ery_sums_xy``
     - Proved, 109 of 109 partitions, in 109 s by ``run.sh`` with 2 parallel jobs. The
       longest partitions are ``lane_sum_x`` and ``lane_sum_y``, at about 9 s each.
   * - M43
     - ``M43.cut``, frame builder
     - Proved in 5 s by ``make mutant-proofs PROOFS="M57 M28 M43 M52"``
   * - M52
     - ``M52.cut``, wait and frame builder
     - Proved in 133 s by ``make mutant-proofs PROOFS="M57 M28 M43 M52"``
   * - M57
     - ``M57.eqy``, pileup and seed finder (``ery_pileup_seed_ports.sv``)
     - Proved, 44 of 44 partitions, in 477 s by ``make mutant-proofs PROOFS="M57"`` with
       ``ERY_PROOF_JOBS=2``. The induction of ``cand_item`` is the longest partition, at about
       7 minutes. The equivalence checker at the same cut gave no answer in 900 s.

One whole run of ``make mutant-proofs`` with ``ERY_PROOF_JOBS=2`` on release 2.0, beside a
CI run on the same machine, proved every proof: M03 in 744 s (1025 partitions), M17 in 666 s,
M28 in 21 s, M33 in 46 s (109 partitions), M43 in 2 s, M52 in 39 s and M57 in 379 s (44
partitions).

One whole run of ``make mutant-proofs`` with ``ERY_PROOF_JOBS=2`` on commit 9a2d7f6 (releases
2.1 and 1.1), beside ``.ci/run`` and the layouts of ``make pnr``, proved M03 in 2,231 s (1025
partitions), M17 in 1,124 s, M28 in 46 s, M33 in 99 s (109 partitions), M43 in 5 s, M52 in
96 s, M57 in 1,574 s (44 partitions) and M68 in 100 s. It did not prove M66 and M80, for the
reasons below, and both are now proved with eqy (Proofs of the global draw):

* M66 first failed because its wrapper ``ery_gl_input_frame_ports.sv`` still read the menu ID
  of ``counts``, which the frame builder no longer reports. With the wrapper following the
  ports of the one active menu, ``make mutant-proofs PROOFS="M66"`` gave no answer within its
  900 s budget, and a trial with the start state of unreset registers chosen after reset gave
  none either. The frame entries lost their reset in release 1.1, and the checker finds no
  relation between the two designs' registers.
* M80 failed on the partition of ``sum_menu``, which is now the select of the shadow or the
  active menu by ``sum_select`` and differs in the mutant from reset until the first ring sums
  arrive. With ``sum_menu`` left out of matching as well, the partitions of the sums stage's
  results failed instead, because the stage's input valid is matched and so free at their
  border. The wrapper also left the active menu, its load and the new-menu marks undriven.

Release 2.3 changes three units that proofs read: the read side of the link receiver (M03), the
latency buffer (M28) and the pileup (M57). ``make mutant-proofs PROOFS="M28 M57 M03"`` with
``ERY_PROOF_JOBS=2`` on the RTL of release 2.3, beside ``.ci/run`` on the same cores, proved M28
in 270 s, M57 in 982 s (44 partitions) and M03 in 1,500 s (1027 partitions). The other proofs
read no unit that release 2.3 changes and were not run again.

Release 2.4 changes the read side of the link receiver again (its queue holds 32 crossings).
``make mutant-proofs PROOFS="M03"`` with ``ERY_PROOF_JOBS=2`` on commit 33b029b (release 2.4),
beside a layout of the link receiver, proved M03 in 429 s (1099 partitions). No other proof
reads that unit, and the others were not run again.

Results
-------

A run of ``make mutants`` in ``.ci/run`` on a clean clone of commit 8c905c6 (releases 2.1 and
1.1) closed with 75 passed, 0 failed, 9 proved equivalent and 2 waived over all 86 rows of both
blocks, in 725 s beside ``make coverage``. The equivalence proofs of the 9 rows were run again
on the same RTL by ``make mutant-proofs`` (see Equivalence proofs).

The table below gives the ``status`` column of ``dv/mutants/mutants.tsv``, as recorded by
``scripts/run_mutants.py --record`` (the script of ``make mutants``) on release 2.0. A run of
``make mutants`` in ``.ci/run`` on a clean clone of the release closed with 48 passed, 0
failed, 6 proved equivalent and 2 waived. Together the runs give 48 killed, M03, M28, M33, M43, M52 and M57 proved
equivalent, and M17 and M25 waived. No mutant survives. The rows of the sixth draw: M49 and
M50 were killed by ``lrmerge_seed1``, M51 by ``readout_lrj_missing``, a readout test written
for it in which some crossings get no large-radius list, and M52 is the reset value of the
entry numbers of ``ery_ro_wait``, which are read only under their delayed strobes (below).
M41 and M42 were killed again on their moved and rewritten lines by ``lrjet_seed1``. Of the
seventh draw, M53 (the reset value of the crossing state after the last group) and
M54 (the rounding of the score) were killed by ``anomaly_seed1``, M55 (the flag that counts
``ANOMALY_COUNT``) by the readout checker in ``readout_all_1``, and M56 (the decode of the
weight window) by ``readout_all_1``. Of the rows that carry the old faults again, M58 and M59
were killed by the seed checker in ``basic_n3_chk``, M60 by the scoreboard of that case and
M61 by the stream checker, and M57 survived ``pileup_heavy_on`` and is proved equivalent
(below).

.. list-table::
   :header-rows: 1

   * - Unit
     - Killed
     - Waived
     - Proved equivalent
     - Survived
   * - link_rx
     - M01, M02
     -
     - M03
     -
   * - tower_cal
     - M04, M05, M45
     -
     -
     -
   * - line_buf
     - M06, M07
     -
     -
     -
   * - win_sum
     - M08, M09
     -
     -
     -
   * - pileup
     - M10
     -
     - M57
     -
   * - seed
     - M31, M58, M59
     -
     -
     -
   * - egamma
     - M16, M60, M61
     -
     -
     -
   * - tau
     - M37, M38
     -
     -
     -
   * - lrjet
     - M41, M42
     -
     -
     -
   * - lrmerge
     - M49, M50
     -
     -
     -
   * - sort
     - M18, M19, M20
     - M17
     -
     -
   * - olr
     - M21, M22, M32
     -
     -
     -
   * - anomaly
     - M53, M54
     -
     -
     -
   * - sums
     - M23, M24, M26, M34, M46, M47
     - M25
     - M33
     -
   * - readout
     - M27, M29, M30, M35, M36, M39, M40, M44, M48, M51, M55, M56
     -
     - M28, M43, M52
     -

M33 flips the reset value of ``product_pair_first`` in ``ery_sums_xy``. The flag is 1 in the
first cycle after reset and follows ``operand_first`` from then on. Its only readers are the
rounding constant of the lane sum, which is added only under ``product_valid``, and the clear
of ``acc_base_x`` and ``acc_base_y``, which the first step of every crossing repeats before
they are read. No test can therefore see it, and ``M33.eqy`` proves it equivalent at the ports
of ``ery_sums_xy``, with ``ex`` and ``ey`` compared in every cycle.
M34 changes one sine value of instance 3. The test that the draw named for the sums unit runs
instance 0, so the row names ``saturated_inst3``, which runs instance 3 with full column sums.
M38 moves the tau seed of a fully equal row in instance 0 away from core phi 0. The test that
the draw named for the tau unit has no such row, so the row names ``tau_saturated_inst0``.
The draw names ``basic_n3_chk`` for the tower calibration and sums units, and that case sends
no timing bits, so M45 to M47 name ``oot_random_all``, which rejects towers in every crossing.
M48 breaks the saturation of the counters, which no simulation reaches at 32 bits, so the row
names ``readout_counter``, which runs the counter at 4 and 6 bits until it saturates.

M52 flips the reset value of ``objects_entry``, the delayed entry numbers of the objects' store
in ``ery_ro_wait``. The entry is read only when its delayed strobe ``objects_due`` is set, and
the strobes reset to zero, so no port of the readout shows it and no test can kill it.
``M52.cut`` proves it equivalent at the ports of the wait and the frame builder.

M57 flips the reset value of ``enable_pileup``, the enable of the pileup subtraction. In the
first cycle after reset the mutant subtracts the pileup register from the window sums, but the
jet ET of that cycle reaches only the seed finder, whose sideband is still zero at that stage.
No port shows it, and ``M57.eqy`` proves it equivalent at the ports of the pileup and the seed
finder.

M43 flips the reset value of ``hold_lrjets``, the held large-radius list in ``ery_ro_frame``.
The list is read only in beat 8, and ``beat_index`` stays at the header beat from reset until
the objects of the first crossing arrive. Those objects clear the list in the same cycle that
starts the frame, and a large-radius list before them is cut to ``hold_lrj_count``, which
resets to zero. No test can therefore see it, and ``M43.cut`` proves it equivalent at the
ports of the frame builder.

The first run of ``make mutants``, on the first draw, closed with ``24 passed, 4 failed``.
Its four survivors were M03, M11, M23 and M28, each the reset value of a register that is read
only together with a qualifier held low in and just after reset:

.. list-table::
   :header-rows: 1

   * - Mutant
     - Register
     - Why no port shows it
   * - M03
     - ``tm_bcid_locked`` (link timer)
     - Read only by ``attempt_start``, which needs a header in the first stage, and by the
       read queue when ``tm_start`` is high. Both come from registers in reset.
   * - M23
     - ``sums.sums`` (sums output)
     - The readout takes the sums only when ``sums.sb.valid`` is high, and that sideband is
       reset.
   * - M28
     - ``line_index`` (latency buffer)
     - Used only with ``line_we``, which is ``read_pending`` and is reset.

M23 is killed by the idle check of the energy sums checker (``a_idle_zero`` in
``rtl/chk/ery_sums_chk.sv``), which requires the sums and their sideband to be zero whenever
``sums.sb.valid`` is low. M03 is proved equivalent at the ports of ``ery_link_rx``, and M28
at the ports of the latency buffer and the derandomizer. M11 was proved equivalent at the
pileup unit's ports, and its row left the table with its line. Its fault is now M57. M17 and
M25 stay waived for the reasons given under Waivers.

Eleven rows of the first run survived with the test that the draw named for their unit.
Five of them (M01, M04, M08, M14, M15) were killed by other existing tests, and those tests
are named in the table. The units without their own testbench (tower_cal, line_buf, win_sum,
pileup, seed, egamma, sums) are tested by top-level cases, with the bound checkers where a
``_chk`` case exists.

The global stage
----------------

The eighth draw added M62 to M91 over the units of the global stage. Run it with::

    python3 scripts/draw_mutants.py --add --block global --seed erinys-jet-mutants-8 --per-class 15

``--block global`` takes the candidate lines from the global units alone. The top
``ery_l1global`` only connects its units and has no candidate line. The units, their files and
the test that the draw names for each are given below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Test named by the draw
   * - ``gl_input``
     - ``ery_gl_input.sv``
     - ``gl_soak``
   * - ``gl_sort``
     - ``ery_gl_sort.sv``, ``ery_gl_rank.sv``
     - ``gl_sort_random``
   * - ``gl_sums``
     - ``ery_gl_sums.sv``, ``ery_gl_cordic.sv``
     - ``gl_sums_random``
   * - ``gl_decide``
     - ``ery_gl_decide.sv``, ``ery_gl_mass.sv``, ``ery_gl_cos_rom.sv``
     - ``gl_soak``
   * - ``gl_frame``
     - ``ery_gl_frame.sv``
     - ``gl_soak``
   * - ``gl_regs``
     - ``ery_gl_regs.sv``
     - ``gl_soak``

``gl_soak`` is the longest global case with the bound checkers. It runs 2,000 crossings of
random traffic with input faults, menu loads and switches, counter reads and clears, resyncs
and changes of ``FRAME_DELAY``, so it reaches the input queue, the conditions, the frame builder
and the registers in most of their states. The merge and the ring sums have unit testbenches
that compare every list and every sum with a reference over a wider range of values, so their
rows name ``gl_sort_random`` and ``gl_sums_random``.

Size of the draw
~~~~~~~~~~~~~~~~

The global units have 781 candidate lines. At the first draw's density of 30 rows on about
1,650 lines they would get 14 rows. The feature draws used that density because each feature
added lines to a block that had its draw already. The global stage is a second top, with its
own ports, test lists and checkers, so the block rule applies to it: 30 rows, 15 of each
class, as in the first draw. The block rule also gives more rows than the density, so the
global stage is drawn at least as densely as ``ery_l1calo``. The candidates include the
49 lines of the generated cosine table ``ery_gl_cos_rom.sv``, as the first draw included
``ery_trig_rom.sv``.

Results of the global draw
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every row of the draw was run against the test that the draw named, with
``scripts/run_mutants.py --only M62 ... M91 --jobs 3``. That run closed with 22 killed and
8 survived: M66, M68, M71, M77, M78, M80, M82 and M83. Five of the survivors are killed by
other tests, and the other three are proved equivalent. Fixes of the condition unit then
moved the lines of M79, M80 and M81 down ``ery_gl_decide.sv`` and ``ery_gl_mass.sv``, and the
rows followed them.

With the tests named in the table, ``scripts/run_mutants.py --only M62 ... M91 --jobs 1
--record`` closed with 27 killed, M66 and M68 proved equivalent and M80 surviving before its
proof, in 395 s with the baselines. That is what the global rows add to ``make mutants`` on one
core. Spread over 8 jobs it comes to about a minute, but this is an estimate, because a whole
run of ``make mutants`` with the global rows has not been made. No row of the global draw is waived, and the two waivers of the table stay M17 and
M25.

When the stage copies of the global menu gave way to one active menu, the rows of the changed
files followed their lines. M73 and M74, on the load of the MHT threshold copy of
``ery_gl_sums``, moved to the select of that threshold (``mht_thr_now``, now a swapped
ternary) and to the clear of the crossing's new-menu mark in the same unit, which acts on the
load of the active menu as the old line acted on the load of the copy. The load of that mark at
beat 0 (``else if (beat_first)``) also took over part of the old line's job, and the same fault
placed there survived ``gl_sums_random``, ``gl_switch_edges``, ``gl_prescale_switch`` and
``gl_soak``. It changes the mark only in cycles where nothing reads it: inverted, the mark is
loaded on beats 1 to 9 instead of beat 0, with the same value, and cleared between crossings,
while the only reader takes it one cycle after beat 9. The row stands on the clear, and the
survivor on the load is listed in ``doc/known_issues.rst``. M80, on the reset
of the sum stage copy, moved to the reset of that stage's select (``sum_select``), and its
eqy proof leaves ``sum_select`` out of matching beside ``sum_menu``. The other global
rows only changed line numbers. ``scripts/run_mutants.py --only`` over the 23 rows of the
changed files (M62 to M67, M72 to M76, M79, M80 and M82 to M91) then closed with 21 killed and
M66 and M80 counted equivalent. Both rows were proved again on their present lines, as given
under Proofs of the global draw.

Releases 2.2 and 1.2 moved the lines of six rows again. M30 and M89 name the same text further
down ``rtl/ery_apb_port.sv`` (lines 83 and 102), and M73, M75 and M76 the same text further up
``rtl/ery_gl_sums.sv`` (lines 205, 280 and 367). The line of M74 is gone: the sums unit no
longer keeps the crossing's new-menu mark from beat 0 and clears it at a menu load, but delays
the mark of the beats by one cycle, so that it is the mark of beat 9 when the sums read it.
The clear at a load is now the ``&& !menu.load`` term of that register,
``score_new_menu <= beats.new_menu && !menu.load``, and M74 moves there with its operator:
the condition of the clear, ``menu.load``, is inverted, which gives
``beats.new_menu && !(!(menu.load))``. Like M58, M74 is therefore a row whose new text is the
old operator applied to one term of the present line. ``gl_sums_random`` never loads a menu,
so the row names ``gl_switch_load_beat9``, the global case that loads the active menu in the
cycle of beat 9. The load at beat 0, whose fault survived every global case, is gone with
the old line. ``make mutants MUTANTS="M30 M73 M74 M75 M76 M89" JOBS=2`` closed with 6 passed
and 0 failed in 53 s. M74 was killed by the condition unit's checker (a sums stage that reads
a menu other than its crossing's), M30 by the readout checker, M89 by the global register
checker, and M73, M75 and M76 by the reference of ``gl_sums_random``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Killed
     - Proved equivalent
     - Survived
   * - gl_input
     - M62, M63, M64, M65, M67
     - M66
     -
   * - gl_sort
     - M69, M70, M71
     - M68
     -
   * - gl_sums
     - M72, M73, M74, M75, M76
     -
     -
   * - gl_decide
     - M77, M78, M79, M81
     - M80
     -
   * - gl_frame
     - M82, M83, M84, M85
     -
     -
   * - gl_regs
     - M86, M87, M88, M89, M90, M91
     -
     -

The survivors of the named test are the following.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Why the named test missed it
     - Outcome
   * - M71
     - The total of the objects present starts at all ones, so the count is one low, and
       ``K`` when no object is present. ``gl_sort_random`` always has more than ``K``
       objects, and the count saturates at ``K``.
     - Killed by ``gl_sort_few``, whose lists are not full.
   * - M77, M78
     - Each changes one ``COSD`` entry by one (distance 29 and 46). That moves ``DIFF`` by
       2^10, which changes ``DM`` only where ``DIFF`` lies within 2^10 of a rounding step, and
       the pass bit only where the pair is on the mass threshold. No existing case has such a
       pair at those distances.
     - Killed by ``gl_mass_cosine`` (below).
   * - M82, M83
     - The frame builder clears the jet and e/gamma slots from the count on, and the mutants
       keep the slot at the count. For inputs in their order the merge leaves every slot from
       the count on empty, so the clear is seen only when an input breaks its order and the
       merge places an object on the slot at the count. In ``gl_soak`` and ``gl_list_order``
       the lists are too full for that.
     - Killed by the frame checker (``ery_gl_frame_chk``) in ``gl_list_order_sparse``
       (below).
   * - M66, M68, M80
     - No port of the global stage shows them.
     - Proved equivalent (below).

``gl_mass_cosine`` is written by ``scripts/gen_gl_mass_cosine_case.py``. For every phi
distance from 0 to 48 it places two jet pairs, one with ``DIFF`` 2^10 below a rounding step of
``DM`` and one 2^10 above it. The ``COSH`` and ``SINH`` tables of the menu step ``CH`` by 2^10
from row to row, so one of rows 1 to 4, paired with row 0, puts each distance on either side
of a step. The ETs put each pair on the threshold of one mass condition, failing at its
``DM`` and passing at ``DM + 1``, or passing at its ``DM`` and failing at ``DM - 1``. A
``COSD`` entry one away from its value therefore flips the pass bit of one of the two pairs
of its distance. The generator computes ``COSD`` from the formula of the specification, and
the expected pass bits come from the model.

``gl_list_order_sparse`` sends few objects per crossing (occupancy 0.12) while inputs break
the list order: the jets of one input, then the e/gamma list of another, then every list of
every input. With few objects the count stays below ``K``, and the merge can rank an object
out of order at the count. The list fields of those crossings are undefined, so the
testbench does not compare them with the model. The frame checker rebuilds each beat from the
lists at the frame builder's inputs and requires every slot from the count on to be zero,
and it stops both mutants.

The conditions of ``gl_list_order_sparse`` are taken from the ring sums alone, as in
``gl_list_order``. A jet or e/gamma condition would read lists that are undefined for those
crossings.

Proofs of the global draw
~~~~~~~~~~~~~~~~~~~~~~~~~

M68 is proved at a cut with the equivalence checker, set up as under Proofs at a cut. M66 and
M80 are proved with eqy at a cut, set up as under Proofs with eqy.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Cut and wrapper
     - Readers inside the cut
   * - M66
     - ``ery_gl_input`` and ``ery_gl_frame`` (``ery_gl_input_frame_ports.sv``)
     - ``xing.first`` is read only by the frame builder, which writes it into the store entry
       of ``xing.start_tag`` when ``xing.start`` is set. The mutant sets it in reset and in the
       first cycle after it, where the product clears it. ``xing.start`` resets to zero and is
       set only in the cycle after a taking, when both designs have loaded ``xing.first`` with
       the same value. The store entries have no reset, so the proof gives them the same start
       state in both designs.
   * - M68
     - The four merges of ``ery_gl_sort``, with the merge's parameters
       (``ery_gl_rank_ports.sv``)
     - The compare ``i < j`` lies in the branch where ``j`` differs from ``i``, so ``i <= j``
       gives the same value. The merges have plain ports, and the wrapper sets the parameters
       of the jet, e/gamma, tau and large-radius merges.
   * - M80
     - ``ery_gl_decide`` (``ery_gl_decide_ports.sv``), with ``ery_gl_mass`` as a box
     - ``sum_select`` is read only by the sums stage, to pick the shadow or the active menu.
       The mutant sets it from reset until the first ring sums arrive, when both designs load
       it from the crossing's mark, and the stage judges nothing before that. The ring sums'
       ``ex`` and ``ey`` and the vectors' phi are tied to zero in the wrapper, because the
       condition unit does not read them. The dijet mass does not read ``sum_menu`` either.

``make mutant-proofs PROOFS="M68"`` proved M68 in 63 s beside one other job. Before the frame
entries lost their reset in release 1.1, the equivalence checker proved M66 at the same cut in
476 s.

On release 1.1 the equivalence checker gave no answer on M66 or M80 within its 900 s budget,
because it found no relation between the two designs' registers: the unreset frame entries
of M66 and the stage menus of M80, which differ from reset until the first load. Both are
therefore proved with eqy, and the M80 wrapper now drives the active menu, its load and the
four new-menu marks from ports. ``M66.eqy`` leaves ``xing.first`` and ``xing.start`` out of
matching, so each store entry is proved together with the flag, the strobe and their resets.
``M80.eqy`` leaves ``sum_select``, ``sum_menu`` and ``sum_in_valid`` out of matching, so each
stored pass bit is proved together with the select and the stage's input valid, and the
dijet mass, which does not read them, is read as a black box and everted, as the link buffers
of M03 are. Each partition is stopped after 300 s.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Result of ``make mutant-proofs PROOFS="M66 M80" ERY_PROOF_JOBS=2``
   * - M66
     - Proved, 223 of 223 partitions, in 232 s. The five store entries are the longest
       partitions, at about 15 s each.
   * - M80
     - Proved, 130 of 130 partitions, in 332 s. The longest partition is ``prescale_count``,
       at about 70 s, and each stored pass bit ``sum_store`` took under 40 s.

The whole run took 578 s with the mutated copies, on a machine of 8 cores with a load of about
25. The equivalence checker was not run again on these cuts. ``make mutants MUTANTS="M66 M80"
JOBS=2`` on the same RTL passed the baseline of ``gl_soak``, printed both rows as
``EQUIVALENT (survived)`` and closed with 0 passed, 0 failed, 0 unproved, in 84 s.

Each proof was also run by hand, with the same eqy file, on a design with a fault that the
ports show, at the line that the proof depends on. With the crossing's first flag loaded from
``take_q && !take_first_q``, the M66 proof failed on all five store entries in 375 s. With
the sums stage's select loaded with 1 on every ring sums, in place of the crossing's mark, the
M80 proof failed on all five ``sum_store`` partitions in 406 s.

Earlier runs of the M80 proof passed 134 of 134 partitions in 318 s with 2 parallel jobs, on
the reset of the stage's menu copy that the select replaced, and a first run with the dijet mass as logic proved 185 of 186
partitions and failed on the product register ``et_high_2`` of the mass, although both
designs read the same mass source. The partition gave the undefined bits of its cone a free
value on each side, so the failure says nothing about the mutant. The equivalence checker was
also run by hand with the same script on two mutants that tests kill, M71 at the cut of M68
and M64 (the reset value of the input queue's next tag) at the cut of M66. It found M71 not
equivalent in 48 s and M64 in 117 s.

The tower preprocessor
----------------------

The ninth draw added M92 to M121 over the units of the preprocessor. Run it with::

    python3 scripts/draw_mutants.py --add --block pre --seed erinys-jet-mutants-9 --per-class 15

``--block pre`` takes the candidate lines from the preprocessor's units alone. The top
``ery_l1pre`` only connects its units and has no candidate line. The draw was committed before
any of its rows was run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Test named by the draw
   * - ``pre_input``
     - ``ery_pre_input.sv``
     - ``pre_frame_basic``
   * - ``pre_lane``
     - ``ery_pre_lane.sv``, ``ery_pre_taps.sv``, ``ery_pre_peak.sv``, ``ery_pre_product.sv``
     - ``pre_lane_random``
   * - ``pre_frame``
     - ``ery_pre_frame.sv``
     - ``pre_frame_basic``
   * - ``pre_regs``
     - ``ery_pre_regs.sv``
     - ``pre_regs_all_1``
   * - ``pre_spy``
     - ``ery_pre_spy.sv``
     - ``pre_regs_spy``

Each unit has a unit testbench with its bound checkers, and the draw names the broadest test
of it. ``pre_frame_basic`` runs the input and frame units together, with random strobes, ADC
delays, frame faults and resyncs. ``pre_lane_random`` compares the eight lanes with the
testbench's own model of the algorithm. ``pre_regs_all_1`` and ``pre_regs_spy`` drive the
register and spy units through the APB bus model. The shared modules that the preprocessor
reuses (the crossing timer, the CRC, the counters, the RAM and the APB port) stay in the
readout and link receiver units of the block's draws.

The preprocessor's units have 533 candidate lines. The preprocessor is a third top with its own
ports, test lists and checkers, so the block rule applies to it as it did to the global stage:
30 rows, 15 of each class.

Results of the preprocessor draw
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make mutants MUTANTS="M92 ... M121" JOBS=2`` with the tests that the draw named closed with
25 passed and 5 failed, in 12 s of mutant runs. The five survivors were M92, M97, M107, M115
and M119.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Fault
     - Outcome
   * - M92
     - The input unit takes ``ADC_DELAY`` in every cycle but the lock, in place of at the lock
       only. ``pre_frame_basic`` changes the delay only while unlocked.
     - Killed by the input checker in ``pre_adc_delay0`` (a beat outside the slots of the
       expected frames), which writes the delay while the phase is locked. The row names it.
   * - M97
     - The near entry of the frame queue takes every pushed frame, and keeps counting down
       only while a frame waits in it and none is pushed.
     - Survived every test that a compliant bus can run (below). The row left the table with the
       far entry of the queue.
   * - M107
     - Reset value of ``good_q``, the good flag of the frame being sent
     - Proved equivalent (below)
   * - M115
     - Reset value of ``phase_locked_q``, the register file's copy of the phase lock
     - Proved equivalent (below)
   * - M119
     - Reset value of ``read_part``, the part of a pending spy read
     - Proved equivalent (below)

Before the proofs each survivor was also run against other cases and unit tests, from a
temporary table with ``scripts/run_mutants.py --table``. M92 survived 13 of the 14 it was given
and was killed only by ``pre_adc_delay0``. M107 survived ``pre_frame_reset``,
``pre_reset_traffic`` and both random-start cases of those, M115 survived
``pre_reset_traffic``, ``pre_regs_all_2`` and both random-start cases, and M119 survived
``pre_spy``, ``pre_regs_spy_2`` and ``pre_reset_traffic_random_init``. M97 survived all 41
tests of ``dv/tb/tests_pre.txt`` and ``dv/unit/pre_*/tests.txt`` outside the chain testbench.

M97 differed from the product only when a frame was pushed while the near entry of the input
unit's two-entry queue still waited for its beat 0. A frame pushed at crossing start ``S``
waits ``ADC_DELAY`` cycles, and the next frame is expected only when its beat 0 is at least 10
cycles after this one, so a second push within the wait needs an ``ADC_DELAY`` of 11 or more,
which the register refuses. The far entry was therefore never loaded, and ``make coverage``
found its lines unreached. The queue now holds one frame, the input checker asserts that no
frame is pushed while another waits (``a_one_queued``), and M97 left the table with its line.
M96, the push of the queue's valid bit, followed its line up the file and was killed again by
``pre_frame_basic``.
A further draw with seed ``erinys-jet-mutants-10`` and one row of each class added M122 (a lane
result zeroed to all ones, killed by ``pre_lane_random``) and M123 (the halo link sent when
either the frame is sent or the halo is enabled, killed by ``pre_frame_basic``), so the
preprocessor keeps 30 rows drawn by the rule and one more.

Proofs of the preprocessor draw
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proofs are eqy proofs, set up as under Proofs with eqy, each through a wrapper with plain
ports in ``dv/mutants/proofs/``.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Cut and wrapper
     - Registers left out of matching, and why the ports do not show the fault
   * - M107
     - ``ery_pre_frame`` (``ery_pre_frame_ports.sv``)
     - ``good_q``, ``sending_q``, and the payload, words, trailer flag and CRC logic built
       from them. ``good_q`` is read only by the payload, which reaches the links and the CRCs
       only while ``sending_q`` is set. ``sending_q`` resets to zero and is set by a launch,
       which loads ``good_q`` in the same cycle.
   * - M115
     - ``ery_pre_regs`` with the crossing timer of the input unit that drives its lock
       status (``ery_pre_regs_timer_ports.sv``)
     - ``phase_locked_q``, ``locked_delay`` and the status word in the register file, the
       lock status and every register of the timer. The copy is read only to find the rising
       edge of the lock, and the timer's lock is low in the first cycle after a reset, so the
       edge is never seen there. The timer is inside the cut, because at the register file's
       own ports the lock is a free input.
   * - M119
     - ``ery_pre_spy`` (``ery_pre_spy_ports.sv``), with its RAM as a box, everted
     - ``read_part``, ``read_pending``, ``read_now``, ``read_zero`` and ``reading``.
       ``read_part`` is read only while ``reading`` is set, which follows a pending read, and
       every read request loads ``read_part`` as it sets the pending flag.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Result of ``dv/mutants/proofs/run.sh``
   * - M107
     - Proved, 80 of 80 partitions, in 111 s with 1 job (``run.sh M107``)
   * - M115
     - Proved, 578 of 578 partitions, in 367 s with 2 jobs (``run.sh M115``). Most
       partitions are the settings and counters of the register file, each under a second.
   * - M119
     - Proved, 44 of 44 partitions, in 29 s with 1 job (``run.sh M119``)

The first tries of the three proofs failed on their set-up, not on the mutants, and were
mended as follows. The M119 proof first matched ``read_now``, so ``reading`` had a free input.
The M107 proof first matched the CRC unit's inner nets, which carry the payload combinationally
and differ in the mutant after a reset without reaching a port. The M115 proof first matched
the status word, whose lock bit then entered the partition of the spy's crossing ID as a free
input. No proof of this draw was run by hand on a design with a fault that the ports show.

With the three proofs recorded, ``scripts/run_mutants.py --only M92 ... M121 --jobs 2
--record`` closed with 26 passed, 0 failed, M107, M115 and M119 proved equivalent and M97
reported as a known survivor, in 20 s. After M97 left, ``--only M122 M123 --record`` closed with
2 passed. No row of the draw is waived, and the two waivers of the
table stay M17 and M25. The whole ``make mutants`` over all 117 rows, run by ``.ci/run`` on commit b756c64, closed
with 103 passed and 0 failed, 12 proved equivalent and 2 waived, in 184 s.

.. list-table::
   :header-rows: 1

   * - Unit
     - Killed
     - Proved equivalent
     - Survived
   * - pre_input
     - M92, M93, M94, M95, M96
     -
     -
   * - pre_lane
     - M98, M99, M100, M101, M102, M103, M122
     -
     -
   * - pre_frame
     - M104, M105, M106, M108, M109, M123
     - M107
     -
   * - pre_regs
     - M110, M111, M112, M113, M114
     - M115
     -
   * - pre_spy
     - M116, M117, M118, M120, M121
     - M119
     -
