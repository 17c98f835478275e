Known issues
============

This list holds every failing test, missed target, feature not yet built and known weakness
of the block, each with its reason. A test that fails today is also named in
``dv/known_failures.txt``, so that the regression reports it without failing. The results of
implementation are in ``doc/implementation.rst``, and this list repeats only what stops a
release.

Failing tests
-------------

No test of ``make test``, ``make formal``, ``make coverage`` or ``make mutants`` fails.

Implementation
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of the whole block
     - The block has about 750,000 cells, so it is laid out unit by unit
       (``doc/implementation.rst``). Paths between units are covered only by the port budgets
       of the one constraint file.
   * - ``make pnr`` as one command
     - Not run. Each of its steps was run through its own target.
   * - Thin margins
     - In the whole-block synthesis the gain stage of ``ery_tower_cal`` meets the clock by
       3 ps (layout estimate), and the 20 x 16 lane multiply of ``ery_sums_xy`` misses by
       310 ps with ideal clocks and unbuffered nets, although the laid-out unit meets it by
       242 ps. ``ery_seed`` holds at the fast corner by 1.6 ps after routing.
   * - Area
     - ``ery_seed`` and ``ery_egamma`` hold many registers that pad the candidates to the
       fixed depth. The padding could be narrowed.

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Waived mutants
     - M17 is proved equivalent with Yosys's equivalence passes, not with eqy or mcy. M25 is
       waived on its written argument, because eqy left its two accumulator partitions
       undecided (``doc/mutants.rst``).

Verification limits
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Sorter and readout proofs are bounded
     - ``make formal`` proves the sorter to 24 and 32 cycles and the readout path to 30 cycles
       from reset. Unbounded runs did not converge. The readout proof replaces the latency
       buffer and its copy engine with a stand-in, so the buffer is covered by simulation only.
   * - Seed rule for a 24-column plateau
     - Instance 0 breaks a fully equal row at core phi 0. A plateau that fills exactly the 24
       columns of instance 0 without filling the ring can give a second seed in instance 5.
       Narrower plateaus and the full ring give one seed.
   * - Spy status timing
     - The model refuses status and spy reads within 16 cycles of a capture's read start, so
       the exact cycle at which ``SPY_ARMED`` clears and ``SPY_DONE`` sets is not checked.
   * - ``STATUS`` in the first cycle after reset
     - The top-level cases do not read ``STATUS`` with its setup phase in the first cycle
       after reset.
   * - Derandomizer at 25 % ready
     - The model's slowest readout timing forces long gaps between accept bursts at 25 %
       ready, so that case never fills the derandomizer. ``readout_overflow`` fills it with
       the sink held not ready.
   * - Link commands near a header
     - ``REALIGN`` and a ``LINK_ENABLE`` change give a predictable result in the model only
       when no link header falls within about 3 cycles of the write. ``link_control`` keeps
       its headers away from the write.
   * - Accept right after reset
     - An accept of a crossing whose frame was never written since reset sends zero frame
       words. The model does not generate such scripts, so this is not tested at the top
       level.
   * - Instance IDs 6 and 7
     - Not legal. The default arm of the trigonometric table, which only they reach, is not
       covered.
