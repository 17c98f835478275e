Implementation
==============

``ery_l1calo`` is synthesized whole at the slow corner and laid out unit by unit. Each unit
of ``rtl/ery_l1calo.sv`` is its own top in layout, with the one constraint file
``syn/ery_l1calo.sdc`` and the one flow configuration ``syn/config.mk``. The tools behind each
step, and their versions, are listed in ``tools/README.rst``.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Synthesizes the whole block at the slow corner (ASAP7 RVT SS) with ``ERY_USE_MACROS``,
       so the RAM wrappers become ``fakeram7_64x256``, ``fakeram7_256x256`` and
       ``fakeregfile_64x64`` macros. It fails on an error, on a memory over 4,096 bits built
       from registers, or on a clock that the layout estimate misses.
   * - ``make pnr-<unit>``
     - Synthesizes one unit, runs it from an empty folder through the stock OpenROAD flow to
       a routed, filled layout, times it at both corners and proves the routed netlist equal
       to the RTL of the unit.
   * - ``make pnr``
     - Runs ``pnr-<unit>`` for every unit, then ``gate-sim``.
   * - ``make gate-sim``
     - Synthesizes the block as ``make synth`` does, simulates the netlist from an unknown
       state through reset and runs the top-level case ``basic_n3`` on it.

Build outputs are written to ``build/impl/<top>``. Use ``IMPL_CORES`` to limit the cores of
one run, and ``PNR_UNITS`` to lay out fewer units. To simulate a netlist that ``make synth``
has already written, run ``make -o synth gate-sim``.

``ery_sort`` is instantiated twice, for jets (``K = JET_SORT_K``, 16) and for e/gamma
(``K = EG_SORT_K``, 8). ``make pnr-ery_sort`` lays out the module with its default
parameters, which are those of the jet instance.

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
210 ps at the fast one in ``ery_line_buf``). A virtual clock carries one latency for all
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
2 um halo.

Results
-------

Synthesis
~~~~~~~~~

``make synth`` passes. Every RAM of the block maps to a macro, so no memory is built
from registers.

.. list-table::
   :header-rows: 1

   * - Figure (``make synth``)
     - Whole block
   * - Cells
     - 751,762
   * - Registers
     - 163,680
   * - Area
     - 132,389 um2
   * - Macros
     - 52 ``fakeregfile_64x64``, 3 ``fakeram7_256x256``, 1 ``fakeram7_64x256``
   * - Worst setup slack, layout estimate
     - 3 ps
   * - Worst setup slack, ideal clock and unbuffered nets
     - -310 ps (total -107,097 ps)

The pass of ``make synth`` is judged by the layout estimate, which counts wires, the clock
tree and the buffering of large fan-outs. Its latest path runs from ``u_win_sum.taps_centre``
to ``u_win_sum.window_sum`` and meets the clock with 9 ps to spare. The gain stage of
``rtl/ery_tower_cal.sv`` no longer selects the calibration constants of a row in the cycle of
its multiply. Because the groups of a crossing arrive in order, the group of the next beat is
known, and the gains of its rows are registered a cycle early: once from the menu that the
beat uses without a menu-switch marker (``gain_active``) and once from the shadow menu
(``gain_shadow``), which cannot change while a switch is armed or in flight. The marker then
picks one of the two registers (``gain_now``) for the 24 multipliers of each row. The paths
into ``em_product`` and ``had_product``, which held the latest path with 3 ps to spare before,
are no longer among the four latest paths that ``make synth`` reports, the fourth of which
has 13.6 ps to spare. The routed ``ery_tower_cal`` meets the clock by 297 ps at the slow
corner (see Layout).

The second figure times the netlist with ideal clocks and the wire load of each net taken
from its fan-out alone, before any buffering. Its worst path is now in ``rtl/ery_pileup.sv``
(``u_pileup.width_sum`` to ``u_pileup.scaled``), at -283 ps (total -8,138 ps). It was the lane
multiply of ``rtl/ery_sums_xy.sv`` at -310 ps (total -107,097 ps), a 20 x 16-bit signed
multiply per lane in one stage. The multiply now takes two stages. The first reduces the
partial products with carry-save adders to a registered sum and carry (``product_sum_x``,
``product_carry_x`` and the same for y), and the second adds them (``product_x``,
``product_y``). The lane sum and the accumulation keep their own stages. The addend of a
first step is cleared a cycle early (``acc_base_x``, ``acc_base_y``), so the step flag no
longer gates the accumulator's carry chain. Ex and Ey are ready one cycle later
(``XY_STAGES`` is 9 in ``rtl/ery_sums.sv``), within the slack of the sums schedule, so
``ery_sums`` presents its sums in the same cycle as before. The routed ``ery_sums`` meets the
clock by 287 ps at the slow corner (see Layout), where its latest path is now the 39-bit add
of the accumulation.

Layout
~~~~~~

Each row was measured by ``make pnr-<unit>`` with the present ``syn/config.mk`` and hooks.
WNS and TNS are in ps, taken from the routed and extracted layout at the slow (WC) and fast
(BC) corners. The cells are those of the routed netlist without fill, decap and tap cells.
The flow time is that of the stock flow on 4 cores, on a machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Unit (``make pnr-<unit>``)
     - Cells (synthesis)
     - Area um2 (synthesis)
     - Cells (routed)
     - WC setup WNS / TNS
     - WC hold WNS / TNS
     - BC setup WNS / TNS
     - BC hold WNS / TNS
     - Unrouted nets
     - Router DRC
     - Flow time s
     - Layout check
     - Equivalence
   * - ery_line_buf
     - 21784
     - 3218
     - 44413
     - 1688.0 / 0.0
     - 22.1 / 0.0
     - 1802.0 / 0.0
     - 11.4 / 0.0
     - 0
     - 0
     - 162
     - pass
     - equivalent
   * - ery_olr
     - 16680
     - 3997
     - 19915
     - 1521.6 / 0.0
     - 37.2 / 0.0
     - 1727.1 / 0.0
     - 14.1 / 0.0
     - 0
     - 0
     - 154
     - pass
     - equivalent
   * - ery_pileup
     - 23159
     - 3427
     - 32521
     - 252.3 / 0.0
     - 15.1 / 0.0
     - 1142.6 / 0.0
     - 12.1 / 0.0
     - 0
     - 0
     - 150
     - pass
     - equivalent
   * - ery_sums
     - 30697
     - 4712
     - 35854
     - 287.2 / 0.0
     - 16.6 / 0.0
     - 1308.2 / 0.0
     - 13.7 / 0.0
     - 0
     - 0
     - 399
     - pass
     - equivalent
   * - ery_link_rx
     - 33039
     - 10443
     - 53140
     - 834.9 / 0.0
     - 28.0 / 0.0
     - 1373.2 / 0.0
     - 13.6 / 0.0
     - 0
     - 0
     - 169
     - pass
     - equivalent
   * - ery_readout
     - 38253
     - 19906
     - 50535
     - 887.0 / 0.0
     - 34.7 / 0.0
     - 1335.2 / 0.0
     - 14.7 / 0.0
     - 0
     - 0
     - 201
     - pass
     - equivalent
   * - ery_win_sum
     - 68314
     - 9558
     - 81983
     - 482.5 / 0.0
     - 36.1 / 0.0
     - 1441.9 / 0.0
     - 11.4 / 0.0
     - 0
     - 0
     - 212
     - pass
     - equivalent
   * - ery_tower_cal
     - 87011
     - 11836
     - 100611
     - 297.4 / 0.0
     - 37.2 / 0.0
     - 1129.1 / 0.0
     - 13.1 / 0.0
     - 0
     - 0
     - 796
     - pass
     - equivalent
   * - ery_egamma
     - 119677
     - 18873
     - 157021
     - 584.0 / 0.0
     - 20.6 / 0.0
     - 1347.6 / 0.0
     - 12.6 / 0.0
     - 0
     - 0
     - 381
     - pass
     - equivalent
   * - ery_sort
     - 147444
     - 20751
     - 173708
     - 440.3 / 0.0
     - 42.3 / 0.0
     - 1204.0 / 0.0
     - 13.5 / 0.0
     - 0
     - 0
     - 486
     - pass
     - equivalent
   * - ery_seed
     - 194503
     - 28764
     - 243997
     - 982.6 / 0.0
     - 28.4 / 0.0
     - 1497.2 / 0.0
     - 1.6 / 0.0
     - 0
     - 0
     - 507
     - pass
     - equivalent

Every unit is laid out whole, as its own top, also those over 40,000 cells. ``ery_sort`` was
laid out with the parameters of the jet instance (``K`` 16, ``ITEM_W`` ``JET_W``).

Every unit passes: every net is routed, the router reports no violation, setup and hold
slack are positive at both corners, and the routed netlist is proved equal to the RTL of the
unit. ``ery_seed`` has the least hold slack, 1.6 ps at the fast corner on its ``cand``
outputs, where detailed routing took most of the 15 ps hold margin.

Hold repair after the clock tree and after global routing aims at 15 ps of slack
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), because the flow does not repair timing after
detailed routing. With no margin, ``ery_seed`` missed hold at the fast corner by 6.3 ps on
the same outputs.

Netlist simulation
~~~~~~~~~~~~~~~~~~

The netlist of ``make synth`` was simulated with ``make -o synth gate-sim`` (the netlist
tests of ``make pnr``), with the ASAP7 cell models and the RAM macro models in ``syn/sim``
(written to the behaviour that the RAM wrappers expect), without timing. Every register
starts unknown.

.. list-table::
   :header-rows: 1

   * - Test (``make gate-sim``)
     - Result
   * - ``syn/sim/ery_reset_x_tb.sv``: reset held 16 cycles, reset values checked in reset,
       then ``trig_valid``, ``trig_sof``, ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``,
       ``pslverr`` and ``busy`` checked known on each of 400 cycles after reset
     - Passed
   * - ``tb_l1calo`` with the case ``basic_n3`` (90 crossings, 76 APB writes, 13 reads)
     - Passed

Not run
-------

The following were not run, and none of them is counted as passed.

.. list-table::
   :header-rows: 1

   * - Item
     - State
   * - Layout of the whole block
     - Not run. The block has 751,762 cells, so it is laid out unit by unit. Paths between
       units are covered only by the port budgets of the constraints. The tightest of them
       in the block synthesis, from ``ery_link_rx`` into the gain stage of
       ``ery_tower_cal``, meets the layout estimate by 3 ps.
   * - Layout of the e/gamma ``ery_sort`` (``K`` 8, ``ITEM_W`` ``EG_W``)
     - Not run. The ports of ``ery_sort`` are interfaces whose widths follow the defaults of
       ``ery_cand_if`` and ``ery_sorted_if`` when the module is the top, so a top-level
       parameter alone does not give the e/gamma ports. The e/gamma instance needs a wrapper
       that builds the interfaces with its parameters. It is the smaller of the two.
   * - ``make pnr`` as one command
     - Not run as one command. Every unit was run with its own ``make pnr-<unit>``, and the
       netlist tests with ``make -o synth gate-sim`` on the netlist of ``make synth``, so the
       results are those of the same steps.
