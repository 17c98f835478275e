Mutation testing
================

Mutation testing measures whether the tests can see a fault in the RTL. A mutant is a
deliberate test bug: one line of one unit is changed, a copy of the design with that change is
simulated with one named test, and the test must fail. The faults are applied only to copies
under ``build/mutants/<id>/``, never to the product sources.

The table
---------

The table ``dv/mutants/mutants.tsv`` holds 51 mutants, one a row, from seven draws of
``scripts/draw_mutants.py``. The first draw gave M01 to M30 and was committed before any
mutant was run. When the seed finder, the e/gamma finder and the pileup were rebuilt with
fewer pipeline stages, the lines of M11 to M15 were gone, so those rows left the table. A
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
density, so this draw took 4 rows, 2 of each class. ``ery_lrjet`` now ends at its entries, so
the line of M42 (the list register, its valid select swapped) moved to the entry register,
which has the same select, and M42 follows it there. M41 followed its line as it moved. The
seventh draw added M53 to M56 from the lines of the anomaly score alone: the new unit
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
killed, M22 now first by the row check of ``rtl/chk/ery_ram_written_chk.sv`` in ``olr_seed1``.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - ``id``
     - Name of the mutant (``M01`` to ``M56``, without M11 to M15)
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
     - Result of the last recorded run, or ``equivalent`` for a row proved equivalent

The draw works as follows:

1. The units' files are scanned for lines that can carry a fault: assignments and ``if``
   conditions outside port lists, declarations, loop headers and reset conditions.
2. The list of ``file:line`` keys is shuffled once with ``shuf``. Its random source is a byte
   stream made from SHA-256 of a fixed seed (``erinys-jet-mutants-1`` for the first draw,
   ``erinys-jet-mutants-2`` for the second, ``erinys-jet-mutants-3`` for the third,
   ``erinys-jet-mutants-4`` for the fourth, ``erinys-jet-mutants-5`` for the fifth,
   ``erinys-jet-mutants-6`` for the sixth and ``erinys-jet-mutants-7`` for the seventh), so
   each draw can be repeated exactly.
3. The shuffled lines are taken in order, at most one per unit and class in the first pass and
   two in the second, until the draw has its number of control and datapath lines: 15 of
   each in the first draw, 3 of each in the second (``--per-class 3``) and 2 of each in the
   third to seventh. Lines that carry a row already are skipped, and new rows are numbered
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
their mutant does not build or their source line is gone. A later draw only adds rows: run
``python3 scripts/draw_mutants.py --add --seed <new seed>``.

Running the mutants
-------------------

Run every mutant with::

    make mutants

The target calls ``scripts/run_mutants.py`` with the simulator command of the flow. You can
also call the script directly from the repository root, with ``--sim`` or with the command in
``ERY_SIM_CMD``. Use ``--only M04 M08`` to run some rows, ``--jobs N`` to set the parallel
runs, and ``--record`` to write the results into the ``status`` column.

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
     - The source line no longer reads the ``old`` text. The row must then be removed.

The script prints one line per mutant and closes with ``N passed, N failed``. Passed counts
killed mutants. Failed counts survived, not run and dropped mutants, except those waived in
``dv/mutants/waivers.txt``. The script exits non-zero when any mutant fails.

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
M25 waiver rests on the argument above, because its eqy proof below does not close.

Equivalence proofs
------------------

A survivor that no test can kill may instead be proved equivalent to the product with eqy.
Such a row has the status ``equivalent``. The runner takes that status from the table, does
not run the proof, and needs ``dv/mutants/proofs/<id>.eqy`` to exist. It still runs the
mutant, prints ``EQUIVALENT`` when it survives, and counts it neither as failed nor as a
waiver. A row is set to ``equivalent`` only after every partition of its proof is proved.

Run the proofs from the repository root with ``make mutant-proofs``, which calls
``dv/mutants/proofs/run.sh``::

    make mutant-proofs                  # M03, M17, M28, M33, M43 and M52
    make mutant-proofs PROOFS="M03 M25" # named proofs only

The figures below name the script's own command line, which is what the target runs.

The script makes the mutated copies with ``scripts/run_mutants.py --copy-only``, runs each
proof into ``build/mutants/proofs/<id>/`` with at most ``ERY_PROOF_JOBS`` (default 4)
parallel jobs, and exits non-zero unless every proof passed. An eqy proof passes only when
eqy ends with ``DONE (PASS)`` and no partition failed. A failed, undecided or timed-out
partition fails the proof.

Each eqy proof is set up as follows:

1. The gold design is the product source and the gate design is the mutant copy in
   ``build/mutants/<id>/``. A unit with interface ports is read through a wrapper with plain
   ports in ``dv/mutants/proofs/`` (``ery_link_rx_ports.sv``, ``ery_readout_ports.sv``). Both designs are flattened, and memories are mapped to
   registers.
2. Registers without a reset start at zero in both designs (``setundef -init -zero``), and
   X propagation is off. Both designs therefore start in the same state, and the proof
   covers every input sequence from there, with a reset in any cycle. It does not cover
   other power-up contents of the unreset registers inside a partition.
3. The mutated register and the registers that qualify its use are kept out of name matching,
   so they fall into one partition with their reset logic. M25 leaves them out with
   ``gold-nomatch``. M03, M28, M33 and M43 match only the ports and the registers outside
   that group (``nodefault``). Every matched net is a cut point, and each is proved in one
   partition.
4. Each partition is proved with ABC's PDR (``engine abc pdr``). The M25 partitions that hold
   multipliers are given k-induction with an SMT solver instead.

M03, M28, M33 and M43 leave the following registers out of matching:

.. list-table::
   :header-rows: 1

   * - Mutant
     - Registers
   * - M03
     - ``tm_bcid_locked`` and ``tm_start`` in the link timer, ``in_valid_q``, ``in_start_q``
       and ``enable_q`` in every lane
   * - M28
     - ``line_index`` and ``read_pending`` (``line_we``) in the latency buffer
   * - M33
     - ``product_pair_first``, ``product_first``, ``acc_base_x`` and ``acc_base_y``, the
       valid and first flags of every stage before ``lane_valid``, ``running`` and ``step``
   * - M43
     - ``hold_lrjets``, ``building`` and ``beat_index`` in the frame builder

M33 keeps the whole step control in the partition of ``acc_x`` and ``acc_y``, because the
mutant's ``acc_base`` differs from the product's after a reset until the first step of the
next crossing. The proof needs the flags to show that no ``lane_valid`` comes before that step.
With ``lane_valid`` matched as a cut point instead, the ``acc_x`` and ``acc_y`` partitions
fail. The lane multiply is cut at the registers ``operand_*``, ``product_sum_*``,
``product_carry_*``, ``product_x``, ``product_y`` and ``lane_sum_*``, which are matched.
Each multiplier then lies in a partition with the same logic on both sides, and PDR proves
it in 3 s or less. The combinational nets of the lanes (``lane_column``, ``lane_cos``,
``lane_sin``, ``reduced_sum`` and ``reduced_carry``) are not matched.

A RAM whose inputs do not depend on the mutated register is read as a black box and everted
(``expose -evert``). Its inputs then become outputs that the proof must show equal, and its
read data becomes one input shared by both designs. This holds because a RAM that receives the
same inputs returns the same data, as long as both copies start with the same contents. The
link buffers of M03 and the latency buffer RAM of M28 are treated this way. The event RAM of
the derandomizer is mapped to registers instead, because its write address carries
``line_index`` while ``line_we`` is low. M43 everts the latency buffer RAM too, although its
write data carries the held list. Its inputs are then outputs of the proof, shown equal in
every cycle, so both copies of the RAM still hold the same contents.

The link receiver wrapper passes ``xing_start`` out through one register. The port is
driven by the timer's ``tm_start``, which qualifies the read queue's copy of
``tm_bcid_locked``. If the port net were matched, ``tm_start`` would become a free cut point
and the queue's partition would fail. Comparing the port one cycle late still compares every
cycle of it.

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
       was stopped after 15 minutes.
   * - M28
     - ``M28.eqy``, ``ery_readout`` with plain ports (``ery_readout_ports.sv``)
     - Proved, 383 of 383 partitions, in 420 s by ``run.sh M03 M28 M43`` with 4 parallel
       jobs, on the readout with beat 9 and the spy's timing bits. The eight partitions of the
       spy RAM words take the longest.
   * - M33
     - ``M33.eqy``, ``ery_sums_xy``
     - Proved, 109 of 109 partitions, in 109 s by ``run.sh`` with 2 parallel jobs. The
       longest partitions are ``lane_sum_x`` and ``lane_sum_y``, at about 9 s each.
   * - M43
     - ``M43.eqy``, ``ery_readout`` with plain ports (``ery_readout_ports.sv``)
     - Proved, 387 of 387 partitions, in 406 s by ``run.sh M03 M28 M43`` with 4 parallel
       jobs, on the readout with beat 9 and the spy's timing bits. The held list lies in the
       partition of the latency buffer's write data, which carries ``trig_data`` as well.

M03 and M28 are reset values of registers that are ports of their own module, so neither is
equivalent at that module's ports. An earlier proof of M03 at the link timer's ports proved
22 of 23 partitions and failed on ``tm_bcid_locked`` itself. With ``rst_n`` held low for one
cycle, the register reads 1 in the mutant and 0 in the product until the first cycle after
reset is released. Both proofs are therefore made one level up, at the ports of the unit
that reads the register together with its qualifier.

Results
-------

The table below gives the ``status`` column of ``dv/mutants/mutants.tsv``, as recorded by
``scripts/run_mutants.py --record`` (the script of ``make mutants``) on the present RTL, with
the anomaly score. Together the runs give 44 killed, M03, M28, M33 and M43 recorded equivalent, M17
and M25 waived, and M52 surviving as a known survivor (``dv/known_failures.txt``). The rows of
the sixth draw: M49 and M50 were killed by ``lrmerge_seed1``, M51 by ``readout_lrj_missing``,
a readout test written for it in which some crossings get no large-radius list, and M52 is
the reset value of the entry numbers of ``ery_ro_wait``, which are read only under their
delayed strobes (below). M41 and M42 were killed again on their moved lines by
``lrjet_seed1``. Of the seventh draw, M53 (the reset value of the crossing state after the last group) and
M54 (the rounding of the score) were killed by ``anomaly_seed1``, M55 (the flag that counts
``ANOMALY_COUNT``) by the readout checker in ``readout_all_1``, and M56 (the decode of the
weight window) by ``readout_all_1``.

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
     -
     -
   * - seed
     - M31
     -
     -
     -
   * - egamma
     - M16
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
     - M28, M43
     - M52 (known survivor)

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
``M52.eqy`` proves it at the readout's ports like M43. The proof has not been decided: the
partition of the tau list hold, which jet merging made 8 entries deep, ran for more than 20
minutes without a verdict, so M52 stays a known survivor until the proof passes. M28 and M43
keep the status of their proofs on the readout with out-of-time rejection. Their proofs on
the readout with the frame wait were started again and had not finished when these results
were recorded, so they are not counted as proved again. On the readout with the anomaly score,
``run.sh M28 M43 M52`` with 3 parallel jobs proved 395 of the 396 partitions of M28 and was
stopped after 50 minutes, with the partition of the tau list hold still open. On the present
readout, whose RAMs sit in the shared RAM module, ``run.sh M28 M43 M52`` with 2 parallel jobs
again proved 395 of the 396 partitions of M28 in about 13 minutes; the
partition of the tau list hold had no verdict after a further hour, when the run ended. M43
and M52 had not started.

M43 flips the reset value of ``hold_lrjets``, the held large-radius list in ``ery_ro_frame``.
The list is read only in beat 8, and ``beat_index`` stays at the header beat from reset until
the objects of the first crossing arrive. Those objects clear the list in the same cycle that
starts the frame, and a large-radius list before them is cut to ``hold_lrj_count``, which
resets to zero. No test can therefore see it, and ``M43.eqy`` proves it equivalent at the
ports of ``ery_readout``.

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
``sums.sb.valid`` is low. M03 and M28 are proved equivalent at the ports of ``ery_link_rx``
and ``ery_readout``. M11 was proved equivalent at the pileup unit's ports, and its row left
the table with its line. M17 and M25 stay waived for the reasons given under Waivers.

Eleven rows of the first run survived with the test that the draw named for their unit.
Five of them (M01, M04, M08, M14, M15) were killed by other existing tests, and those tests
are named in the table. The units without their own testbench (tower_cal, line_buf, win_sum,
pileup, seed, egamma, sums) are tested by top-level cases, with the bound checkers where a
``_chk`` case exists.
