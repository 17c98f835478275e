Interface specification
=======================

``ery_l1calo`` processes the towers of one 32 x 16 region of the calorimeter, with 4 halo
columns on each side, once every bunch crossing. This document gives everything that can be
seen at its ports and registers. The arithmetic of the trigger path is in the companion
document, *Algorithm specification*. Names in ``CAPITALS`` are constants of the package
``ery_pkg`` or registers of ``ery_regs_pkg``, and every value below is given once.

Ports
-----

Every port is synchronous to the rising edge of ``clk``. Vectors are little-endian, and
``link_data[i]`` is the 64-bit word of link ``i``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``instance_id``
     - in
     - 3
     - Strap, 0 to 5: the phi sector of this block. Held constant. Values 6 and 7 are not
       legal. They order seeds like instances 1 to 5 and give Ex and Ey of zero.
   * - ``bx_strobe``
     - in
     - 1
     - High for one cycle at the start of each crossing, every tenth cycle.
   * - ``bc0``
     - in
     - 1
     - High together with the strobe that starts crossing 0 of an orbit.
   * - ``link_valid``
     - in
     - 24
     - Link word valid, one bit per link.
   * - ``link_start``
     - in
     - 24
     - High on the header word of a frame.
   * - ``link_data``
     - in
     - 24 x 64
     - Link words.
   * - ``trig_valid``
     - out
     - 1
     - Trigger frame beat valid. High for 10 consecutive cycles per crossing.
   * - ``trig_sof``
     - out
     - 1
     - High on beat 0 of a frame.
   * - ``trig_data``
     - out
     - 128
     - Trigger frame beat. Zero when ``trig_valid`` is low.
   * - ``nb_low_out``
     - out
     - 416
     - Words to the previous instance of the ring (section *Neighbour ports*).
   * - ``nb_high_out``
     - out
     - 416
     - Words to the next instance of the ring.
   * - ``nb_low_in``
     - in
     - 416
     - Words from the previous instance (its ``nb_high_out``).
   * - ``nb_high_in``
     - in
     - 416
     - Words from the next instance (its ``nb_low_out``).
   * - ``l1a``
     - in
     - 1
     - Level-1 accept, one cycle.
   * - ``busy``
     - out
     - 1
     - The derandomizer is nearly full. High from the second cycle of a reset to the first
       cycle after it.
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream readout master.
   * - ``m_axis_tready``
     - in
     - 1
     -
   * - ``m_axis_tdata``
     - out
     - 64
     -
   * - ``m_axis_tlast``
     - out
     - 1
     - High on the last word of an event.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 slave.
   * - ``paddr``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     -
   * - ``pstrb``
     - in
     - 4
     - Byte strobes of a write.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``pready``, ``pslverr``
     - out
     - 1
     -

Reset
-----

``rst_n`` is sampled on the clock. From the first edge at which it is low until the edge at
which it is high again, every pipeline, FIFO, counter and register is cleared, the menu
included, and the ports behave as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - During reset
   * - Links, ``bx_strobe``, ``bc0``, ``l1a``, ``nb_low_in``, ``nb_high_in``
     - Ignored.
   * - ``nb_low_out``, ``nb_high_out``
     - Zero, so no valid word is sent.
   * - ``trig_valid``, ``trig_sof``, ``trig_data``
     - Low.
   * - ``m_axis_tvalid``, ``m_axis_tlast``, ``m_axis_tdata``
     - Low.
   * - ``pready``, ``pslverr``, ``prdata``
     - Low. No APB transfer completes.
   * - ``busy``
     - High.

Every output but ``pready``, ``pslverr`` and ``prdata`` comes from flops, so in the first cycle
in which ``rst_n`` is low it still carries its value of before the reset. A beat, neighbour
word or stream word due in that cycle is sent, ``busy`` follows the free events as in any
cycle, a frame or event in progress stops after that cycle, and the table above holds from the
next cycle.

In the first cycle with ``rst_n`` high every port works normally. An APB transfer whose
setup phase is in that cycle completes as it would at any other time, and a strobe in that
cycle locks the crossing phase. RAM contents are not cleared, and no RAM word is used before
it has been written after reset.

A host that is not reset with the block can still be waiting in an access phase when the
reset ends, because the reset cut its transfer or because it set the transfer up during the
reset. The port answers an access phase (``psel`` and ``penable`` high) that has had no setup
phase since the reset in the cycle after the first such cycle with ``rst_n`` high, with
``pready`` and ``pslverr`` high and ``prdata`` zero. A read so answered returns zero and a
write changes nothing. A delta-eta table or weight RAM access held in its wait states when
the reset comes ends the same way. A host that sets its transfer up in the last cycle of a
reset therefore sees it refused after one wait state.

Crossing timing
---------------

A crossing lasts ``XING_CYCLES`` = 10 cycles. The block keeps its own crossing phase, crossing
ID and crossing sequence number.

* **Phase lock.** The first cycle after reset, or after a resync command (``CTRL.RESYNC``), in
  which ``bx_strobe`` is high is the start of a crossing, and the phase is locked
  (``STATUS.PHASE_LOCKED``). Crossing ``n`` starts in cycle ``S(n)`` and ``S(n+1) = S(n) + 10``.
  A cycle ``t`` belongs to crossing ``n`` when ``S(n) <= t < S(n) + 10``.
* **Crossing ID.** Until the ID is locked, the first crossing after phase lock has ID 0 and each
  crossing adds 1, wrapping to 0 after ``ORBIT_LENGTH - 1``. The first ``bc0`` that is high
  together with ``bx_strobe`` at a crossing start gives that crossing ID 0 and locks the ID
  (``STATUS.BCID_LOCKED``). The ID then keeps counting and wrapping at ``ORBIT_LENGTH``.
* **Sequence number.** Counts crossings from 0 at phase lock and never wraps at the orbit. Its
  low 8 bits are carried in the frame header.
* **Errors after lock.** A strobe in a cycle that is not a crossing start is counted in
  ``STROBE_ERRORS`` and ignored. A ``bc0`` in any cycle that is not the start of a crossing
  whose ID is 0 is counted in ``BC0_ERRORS`` and ignored, once the ID is locked. Before the ID
  is locked, a ``bc0`` that does not come with a strobe at a crossing start (alone, or with a
  strobe off the phase) is counted in ``BC0_ERRORS`` and ignored. A missing strobe is not an error.
* **Resync.** ``CTRL.RESYNC`` clears the phase lock, the ID lock and every link lock. It acts
  in its access cycle ``t``: no crossing starts in cycle ``t``, even one that the phase would
  start there, and a strobe in cycle ``t`` locks nothing. The first strobe in cycle ``t + 1``
  or later locks the phase again, so a new lock starts at least 2 cycles after the last
  crossing start. Crossings already started finish normally.

The menu switch, the L1 accept and the links are all defined against these local crossings.

Tower links
-----------

Link ``i`` (0 to 23) carries phi column ``i`` of the region. Columns 4 to 19 are the core (core
phi 0 to 15), columns 0 to 3 and 20 to 23 are halo copies sent by the source. Each crossing, a
link sends a frame of 10 words on 10 consecutive cycles with ``link_valid`` high, and
``link_start`` high on the first.

.. list-table:: Link frame
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0, header
     - 11:0
     - Crossing ID of the towers.
   * -
     - 20:16
     - Link ID, equal to the link's index.
   * -
     - 24
     - Source error flag.
   * -
     - 63:32
     - Timing bits. Bit ``32 + r`` is set when the pulse of the tower at eta row ``r`` was out
       of time.
   * -
     - others
     - Reserved, ignored.
   * - 1 to 8, payload
     - 16j+15:16j
     - Tower of eta row ``4(k-1)+j`` for payload word ``k``, ``j`` = 0 to 3.
   * - 9, trailer
     - 15:0
     - CRC. Bits 63:16 are ignored.

A tower holds the EM ET in bits 7:0 and the hadronic ET in bits 15:8, 0.5 GeV per count, and a
count of 255 means saturated.

The CRC is CRC-16-CCITT: polynomial ``0x1021``, initial value ``0xFFFF``, no reflection and no
final XOR. It covers the header and the 8 payload words, 576 bits, each word from bit 63 down
to bit 0, in word order. For each bit ``b`` the register is updated as
``feedback = crc[15] ^ b; crc = (crc << 1) ^ (feedback ? 0x1021 : 0)``.

Link lock
~~~~~~~~~

Each enabled link (``LINK_ENABLE``) locks by itself once the crossing ID is locked. A header
word (``link_valid`` and ``link_start`` high) in a cycle of crossing ``m``, at phase
``p = t - S(m)``, starts a lock attempt when its link ID matches, its source error flag is
clear, its crossing ID is below ``ORBIT_LENGTH``, and its lag
``L = (ID(m) - header ID) mod ORBIT_LENGTH`` is at most ``LINK_LAG_MAX`` = 6.
The attempt succeeds when the next 8 cycles carry valid payload words without a start flag
and the ninth carries a valid trailer without a start flag and with the correct CRC. The link
is then locked (``LINK_LOCKED``), its towers are stored for crossing ``m - L``, and that frame
counts as good. An attempt that fails leaves the link unlocked and counts no error. The next
header starts a new attempt, and a header inside an attempt aborts it and starts another.
The lock trusts the first frame that passes its CRC, so a source that sends a wrong crossing ID
with a correct CRC in that frame locks the link at the wrong lag. Every later frame of that link
then fails its BCID check until a realign.

Once locked, the link expects a header at phase ``p`` of every crossing ``j``, with crossing ID
``ID(j) - L`` (mod ``ORBIT_LENGTH``), and stores that frame for crossing ``j - L``. The expected
ID therefore advances by one every crossing whether a frame arrives or not.

Link words are timed at the input. A word in cycle ``c`` is the value of ``link_valid``,
``link_start`` and ``link_data`` in that cycle, and ``h`` is the cycle of a header word. An
attempt whose header is in cycle ``h`` and that succeeds locks the link from cycle ``h + 11``,
the first cycle in which a ``LINK_LOCKED`` read shows it. A header can start an attempt when
the crossing ID is locked in its cycle, which includes the cycle of the strobe and ``bc0`` that
lock it.

A frame of a locked link is good when every check below passes. Each failed check is counted
once per frame, in the link's counter for that kind.

.. list-table:: Link errors
   :header-rows: 1

   * - Kind
     - Counter index
     - Condition, for a locked and enabled link
   * - CRC
     - 0
     - The trailer does not match the CRC of the frame. The CRC is taken over ``link_data`` of
       the header and the eight payload cycles whatever ``link_valid`` and ``link_start``, and is
       checked when the trailer word has ``link_valid`` high.
   * - BCID
     - 1
     - The header's crossing ID is not the expected one.
   * - LINK_ID
     - 2
     - The header's link ID is not the link's index.
   * - SOURCE
     - 3
     - The header's source error flag is set.
   * - FRAMING
     - 4
     - ``link_valid`` is low, or ``link_start`` is high, on a payload or trailer word; or a start
       flag arrives at any phase other than ``p``. A start flag at another phase is otherwise
       ignored and marks the frame in progress, if any, bad.
   * - MISSING
     - 5
     - No header (``link_valid`` and ``link_start`` high) at phase ``p``.
   * - OVERFLOW
     - 6
     - The header's alignment slot still holds a frame that the read side has not read.

A start flag counts only in a cycle with ``link_valid`` high. Each error is counted in a
fixed cycle, given below for the crossing whose header is expected in cycle ``h``. A count
made in cycle ``c`` is seen by a register read whose setup phase is in cycle ``c + 1`` or
later.

.. list-table:: Cycle in which a link error is counted
   :header-rows: 1

   * - Error
     - Counted in cycle
   * - MISSING
     - ``h + 2``.
   * - FRAMING, for a start flag in cycle ``s`` (``h < s <= h + 9``) after a missing header
     - ``s + 2``. Only the first such flag of the crossing is counted.
   * - CRC, BCID, LINK_ID, SOURCE, OVERFLOW and FRAMING of a frame whose header is in cycle ``h``
     - ``h + 11``, two cycles after the trailer.

A frame cut short by a resync, a realign, a reset or a disable never reaches its trailer, so
none of the errors counted at the trailer is counted for it.

Realign and link enable
~~~~~~~~~~~~~~~~~~~~~~~

A link stays locked whatever its errors, until ``CTRL.REALIGN``, ``CTRL.RESYNC``, a reset, or
a clear of its ``LINK_ENABLE`` bit. A disabled link counts nothing and is bad in every
crossing.

A command of this kind splits the words of the link at a boundary. Words up to the boundary
are received, checked and counted under the old setting, and later words under the new one.
For a write whose access phase is in cycle ``t``, the boundary and its effects are as follows.

.. list-table:: Link commands
   :header-rows: 1

   * - Write
     - Last word under the old setting
     - ``LINK_LOCKED`` reads 0 from
     - Link bad in crossings whose read starts in
   * - ``CTRL.REALIGN`` or ``CTRL.RESYNC``
     - ``t - 1``
     - ``t + 1``
     - ``t + 1`` or later, until relocked
   * - ``LINK_ENABLE`` bit cleared
     - ``t``
     - ``t + 3``
     - ``t + 1`` or later
   * - ``LINK_ENABLE`` bit set
     - ``t``
     - Not locked
     - Every crossing until the link locks

A frame whose header is up to the boundary and whose trailer is after it is cut short. It is
not stored and counts none of the errors that are counted at the trailer. Every frame that the
link stored before the boundary is discarded and its slot is freed, so it can cause no
``OVERFLOW``, and a crossing whose read starts in cycle ``t + 1`` or later is good for the link
only when its frame was received after the boundary.
A crossing whose read starts in cycle ``t`` or earlier keeps its result.

After the boundary, an enabled link starts a lock attempt at its first header, once the
crossing ID is locked, and locks as described in *Link lock*. The frame of a successful
attempt is stored for its crossing and can make that crossing good.

The table below gives the outcome for a source that sends a frame every crossing, with the
header of one frame in cycle ``h`` and the write's access phase in cycle ``t = h + d``. For
``REALIGN`` and a cleared bit the link is locked and expects its header in cycle ``h``. For a
set bit the link was disabled.

.. list-table:: Link commands near a header
   :header-rows: 1
   :widths: 16 10 26 28 20

   * - Write
     - ``d``
     - Frame with header ``h - 10``
     - Frame with header ``h``
     - First lock attempt
   * - ``REALIGN``
     - -4 to -1
     - Cut short.
     - Lock attempt.
     - ``h``, locked from ``h + 11``
   * - ``REALIGN``
     - 0
     - Complete. Its errors are counted in ``h + 1``. Discarded.
     - Lock attempt.
     - ``h``, locked from ``h + 11``
   * - ``REALIGN``
     - 1 to 4
     - Complete, as for ``d`` = 0.
     - Cut short. If its header is missing, MISSING is counted in ``h + 2``.
     - ``h + 10``, locked from ``h + 21``
   * - ``LINK_ENABLE`` cleared
     - -4 to -2
     - Cut short.
     - Not received.
     - None
   * - ``LINK_ENABLE`` cleared
     - -1
     - Complete. Its errors are counted in ``h + 1``.
     - Not received.
     - None
   * - ``LINK_ENABLE`` cleared
     - 0 to 4
     - Complete, as for ``d`` = -1.
     - Cut short. If its header is missing, MISSING is counted in ``h + 2``.
     - None
   * - ``LINK_ENABLE`` set
     - -4 to -1
     - Not received.
     - Lock attempt.
     - ``h``, locked from ``h + 11``
   * - ``LINK_ENABLE`` set
     - 0 to 4
     - Not received.
     - Not received.
     - ``h + 10``, locked from ``h + 21``

A lock attempt here is one that passes. The crossing of the frame with header ``h`` is then
good when the attempt is at ``h``, and bad when it is at ``h + 10``.

Alignment and read side
~~~~~~~~~~~~~~~~~~~~~~~

Each link stores up to ``SLOTS`` = 8 crossings. The read side starts reading crossing ``n`` in
cycle ``S(n) + ALIGN_DELAY`` and reads the towers of all 24 links together. Link ``i`` is good
for crossing ``n`` when it is enabled and locked, and its good frame for crossing ``n`` had its
trailer at the input no later than cycle ``S(n) + ALIGN_DELAY - 2``. Otherwise its 32 towers are
replaced by zeros for crossing ``n`` only, and bit ``i`` is set in the crossing's bad-link mask.
The read releases the slot. A frame whose crossing started before the phase locked is
checked but never stored. A crossing whose read starts after a resync that came after its own
start belongs to the old lock. It is bad on every link, and its read releases no slot. A frame
that the new lock has already stored in that slot is kept for its own crossing, and a relocked
link whose frame meets the trailer rule above is good from crossing 0 of the new lock, also
when crossings of earlier locks still wait for their reads. A link that arrives too late for
``ALIGN_DELAY`` is bad in every crossing and can count ``OVERFLOW`` errors, because its slots
are written after their reads.
Between crossings the towers on the internal stream are zero.
The timing bits of a good link's header travel with its towers to the crossing they belong to,
and those of a bad link are zero for that crossing, like its towers.
A link whose header arrives at phase ``p`` with lag ``L`` has its trailer at
``S(n) + a + 9``, where ``a = 10 L + p`` is its arrival offset. It is good when
``ALIGN_DELAY >= a + 11``. ``ALIGN_DELAY`` may be set from ``ALIGN_DELAY_MIN`` = 11 to
``ALIGN_DELAY_MAX`` = 63, so arrival offsets of 0 to 52 cycles are absorbed, which is more
than 4 crossings of skew between links. No link can then overwrite a slot before it is read.

Latency
-------

The first beat of the frame of crossing ``n`` is on ``trig_data`` in cycle
``F(n) = S(n) + ALIGN_DELAY + FRAME_OFFSET``, ``FRAME_OFFSET`` = 69. Measured from the last
payload word of the latest link with ``ALIGN_DELAY`` at its smallest good value (``a + 11``), the
latency is ``LATENCY`` = 72 cycles. It is the same for every menu, every occupancy and every
link error, merging on or off. A frame is sent for every crossing that starts while the phase
is locked, so frames follow each other every 10 cycles with no gap.

In a ring with merging on, every instance uses the same ``ALIGN_DELAY``, set for the ring's
latest link, and the latency of 72 cycles is counted from that link. An instance whose own
latest link arrives ``d`` cycles earlier sees its frames ``72 + d`` cycles after that link. The
80-cycle limit therefore leaves an arrival spread of up to 8 cycles between the latest links of
the instances of a ring.

Trigger frame
-------------

A frame is 10 beats of 128 bits on consecutive cycles. Slots beyond the menu's object counts,
and slots without an object, are zero.

.. list-table:: Frame beats
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - 0
     - 11:0
     - Crossing ID.
   * -
     - 14:12
     - Instance ID.
   * -
     - 31:16
     - Menu ID of the menu that computed the crossing.
   * -
     - 55:32
     - Bad-link mask, bit ``i`` for link ``i``.
   * -
     - 56
     - The crossing ID was locked when the crossing started.
   * -
     - 57
     - First crossing of a new menu.
   * -
     - 58
     - Anomaly flag of the crossing, a copy of beat 9 bit 80.
   * -
     - 59
     - No anomaly score of the crossing was found (see below).
   * -
     - 67:64
     - Number of jets sent.
   * -
     - 71:68
     - Number of e/gamma sent.
   * -
     - 79:72
     - Crossing sequence number, low 8 bits.
   * -
     - 83:80
     - Number of taus sent.
   * -
     - others
     - Zero.
   * - 1 to 3
     - 32s+31:32s
     - Jet ``4(b-1)+s`` for beat ``b``, lane ``s``, in the jet slot format.
   * - 4 to 5
     - 32s+31:32s
     - E/gamma ``4(b-4)+s``, in the e/gamma slot format.
   * - 6
     - 31:0
     - ET in bits 22:0, saturation in bit 31.
   * -
     - 63:32
     - HT in bits 29:0, saturation in bit 31.
   * -
     - 95:64
     - Ex, two's complement sign-extended to bits 30:0, saturation in bit 31.
   * -
     - 127:96
     - Ey, as Ex.
   * - 7
     - 32s+31:32s
     - Tau ``s``, in the tau slot format.
   * - 8
     - 32s+31:32s
     - Large-radius jet ``s``, in the large-radius slot format.
   * - 9
     - 9:0
     - Out-of-time flagged core towers of the crossing.
   * -
     - 25:16
     - Out-of-time rejected core towers.
   * -
     - 54:32
     - Calibrated ET of the rejected core towers, 1/32 GeV.
   * -
     - 79:64
     - Anomaly score.
   * -
     - 80
     - Anomaly flag, set when the score is at or above ``ANOMALY_THR``.
   * -
     - 81
     - An input region of the anomaly score was saturated.
   * -
     - 96
     - The low side was absent for merging (merging on).
   * -
     - 97
     - The high side was absent for merging (merging on).
   * -
     - others
     - Zero.

Beat 0 carries no count of large-radius jets, because it leaves before their list is formed.
The valid bits of beat 8 give the number sent. Normal operation never leaves a frame without its
large-radius list, but a frame whose list has not arrived by beat 8 carries a zero beat 8 and
zero bits 97:96 in beat 9. The anomaly score is ready long before its frame,
so its flag is also placed in beat 0. The score waits in the block tagged with the crossing's
sequence number, and the frame takes the score whose tag is its own. A frame that finds none
carries zeros in beat 9 bits 81:64 and in beat 0 bit 58, and sets beat 0 bit 59. Normal operation never leaves a
frame without its score, so bit 59 marks a fault, or a frame after a write to ``ALIGN_DELAY``
under traffic. *Algorithm specification*, "Anomaly score", defines the score, the flag and the
saturated bit. The counts of beat 9 cover the 16 core columns
only, so each tower is counted by exactly one instance of the ring. *Algorithm specification*,
"Out-of-time rejection", defines which towers are flagged and rejected.

.. list-table:: Jet slot (``jet_t``)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - Valid.
   * - 21:1
     - Jet ET, 1/32 GeV.
   * - 25:22
     - Core phi.
   * - 30:26
     - Eta.
   * - 31
     - Saturated.

.. list-table:: E/gamma slot (``eg_t``)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - Valid.
   * - 14:1
     - Cluster ET, 1/32 GeV.
   * - 18:15
     - Core phi.
   * - 23:19
     - Eta.
   * - 24
     - Isolated.
   * - 25
     - Passes the H/E cut.
   * - 26
     - Saturated.
   * - 31:27
     - Zero.

.. list-table:: Tau slot (``tau_t``)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - Valid.
   * - 18:1
     - Tau ET, 1/32 GeV.
   * - 22:19
     - Core phi.
   * - 27:23
     - Eta.
   * - 28
     - Isolated.
   * - 29
     - Saturated.
   * - 31:30
     - Zero.

.. list-table:: Large-radius slot (``lrjet_t``)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - Valid.
   * - 17:1
     - Large-radius ET, 1/8 GeV, clipped at full scale.
   * - 21:18
     - Core phi of the seed jet.
   * - 26:22
     - Eta of the seed jet.
   * - 30:27
     - Number of subjets, 1 to 15, clipped at 15 after merging.
   * - 31
     - Saturated: a subjet is saturated or the ET is clipped.

Neighbour ports
---------------

Six instances on one chip form a ring for the merging of large-radius jets (*Algorithm
specification*, "Jet merging across instances"). Instance ``k + 1`` lies at the high phi edge of
instance ``k``, and instance 0 at the high edge of instance 5. Wire the ports as follows.

.. list-table::
   :header-rows: 1

   * - Output of instance ``k``
     - Input it drives
   * - ``nb_high_out``
     - ``nb_low_in`` of instance ``(k + 1) mod 6``
   * - ``nb_low_out``
     - ``nb_high_in`` of instance ``(k - 1) mod 6``

Every instance of the ring must share ``clk``, ``bx_strobe`` and ``bc0``, take each instance ID
0 to 5 once, and run with the same ``ORBIT_LENGTH`` and ``ALIGN_DELAY``. The outputs come from
flops and the inputs go straight into flops, so the wire between two instances has the whole
cycle.

Words
~~~~~

Each port carries one word of ``NB_W`` = 416 bits per cycle.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - Valid.
   * - 1
     - Kind: 0 jet word, 1 piece word.
   * - 13:2
     - Crossing ID.
   * - 29:14
     - Check word.
   * - 31:30
     - Zero.
   * - 32j+63:32j+32
     - Slot ``j``, ``j`` = 0 to 11.

Slot ``j`` belongs to jet ``j`` of the crossing's list after overlap removal (the list that
large-radius jets read, rank ``j``). It is filled only when that jet is valid and its core phi
lies in the half that faces the port: 0 to 7 on ``nb_low_out``, 8 to 15 on ``nb_high_out``.
Otherwise it is zero. In a jet word a filled slot holds the jet in the jet slot format. In a
piece word it holds the jet's piece.

.. list-table:: Piece slot
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - Kind: 0 none, 1 local seed, 2 unassigned subjet.
   * - 26:2
     - ``SUM``, 1/32 GeV.
   * - 30:27
     - ``SUBJETS``.
   * - 31
     - Saturated.

A piece slot of kind none is zero.

For crossing ``n``, whose frame starts in cycle ``F(n)`` (section *Latency*), the jet word is on
both outputs in cycle ``F(n) - 10`` and the piece word in cycle ``F(n) - 4``. Both are sent for
every crossing that has a frame, whatever the menu. In every other cycle the outputs are zero.
Crossings that have frames start at least 10 cycles apart, because a lock that starts less
than 10 cycles after the start of the last crossing that was read (a lost crossing does not
count) loses its first crossing (section *Defined outcomes where requests meet*), and a lost
crossing sends no word. Should two crossings reach
the merging stage 6 cycles apart or fewer, the piece word of the earlier crossing is sent and
the jet word of the later one is not, so both neighbours treat the later crossing's side as
absent. A reset between a crossing's word cycles and its frame cuts the frame but not a word
already sent.

Check word
~~~~~~~~~~

The check word is a CRC-16 with polynomial 0x1021 and initial value 0xFFFF, with no final
inversion, over 338 bits of the instance's own menu for the crossing, each field most
significant bit first: ``LRJ_MERGE`` bit 0, ``LRJ_CUT`` (9 bits), ``LRJ_DETA2`` entries 0 to 31
(8 bits each, entry 0 first), then ``DPHI2`` entries 0 to 8 (8 bits each, entry 0 first). These
are the fields that the boundary rule reads. The menu ID is left out, because software can reuse
it for different contents. The reset menu gives 0xD8A6.

Taking a side
~~~~~~~~~~~~~

An instance samples ``nb_low_in`` and ``nb_high_in`` in cycles ``F(n) - 10`` and ``F(n) - 4`` of
its own crossing ``n``, the cycles in which it drives its own words. It takes a side for crossing
``n`` when all of the following hold, and otherwise that side is absent for the crossing:

* ``LRJ_MERGE`` is set in its own menu for crossing ``n``.
* The word sampled in cycle ``F(n) - 10`` is valid and a jet word, and the word sampled in cycle
  ``F(n) - 4`` is valid and a piece word.
* Both carry the crossing ID of its own crossing ``n``.
* Both carry its own check word of crossing ``n``.

With ``LRJ_MERGE`` set, an absent low side sets bit 96 of beat 9 and an absent high side bit 97,
and each such frame adds one to ``MERGE_LOW_ABSENT`` or ``MERGE_HIGH_ABSENT``. With
``LRJ_MERGE`` clear, both bits are zero, the counters do not count and the inputs are ignored.
Both instances of a boundary see the same mismatch, so both treat the boundary as absent and no
piece is counted twice.

Reset and menu switches in a ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An instance in reset sends no valid word and ignores its inputs. Its neighbours see that side as
absent, flag it and count it. A word due in the first cycle of the reset is still sent (section
*Reset*). A reset that starts in the cycle of a crossing's piece word or later therefore leaves
that crossing's side taken by both neighbours, although the instance's own frame of the
crossing is cut short or never sent. A reset that starts from the cycle of the jet word up to
the cycle before the piece word leaves that side absent for the crossing.

After reset the instance's menu has ``LRJ_MERGE`` clear and ``ALIGN_DELAY`` its reset value, so
software must write ``ALIGN_DELAY`` again before it arms the menu. The instance merges again from
the first crossing of a menu switch that brings it a menu whose check word equals its
neighbours'.

Software arms the six instances one after another, so an orbit boundary can fall between two
arms. For up to one orbit two neighbours then compute with different menus. When their check
words differ, the boundary between them is absent on both sides, flagged and counted, for those
crossings, and merges again from the first crossing that both compute with equal check words.
When a switch changes none of the fields of the check word, merging goes on across it, because
each of the other fields is applied by one side alone.

Level-1 accept and readout
--------------------------

The trigger output is copied into a latency buffer of ``LATBUF_XINGS`` = 128 crossings. An
``l1a`` in a cycle of crossing ``m`` accepts the frame of crossing ``m - L1_LATENCY`` (sequence
numbers). ``L1_LATENCY`` may be set from ``L1_LATENCY_MIN`` = 20 to ``L1_LATENCY_MAX`` = 120
crossings, which keeps the accepted frame written and not yet overwritten for every legal
``ALIGN_DELAY``. An ``l1a`` before the phase is locked is ignored.

An accept of a crossing whose frame was never written since reset (within ``L1_LATENCY``
crossings of the phase lock) sends an event whose frame words are zero, and so is the crossing
ID in its word 0.

The accepted crossing's frame is in slot ``m - L1_LATENCY`` modulo 128 of the buffer. A frame
is written into the slot of its sequence number modulo 128 in the cycles in which its beats 0,
2, 4, 6 and 8 are on ``trig_data``, and the buffer is read for events in every other cycle,
called a copy cycle. Taken accepts are copied in accept order, each in 5 copy cycles. The copy
of an accept whose ``l1a`` is in cycle ``a`` starts in the first copy cycle ``c`` that is no
earlier than ``a + 4`` and follows the last copy cycle of the previous taken accept. The event
carries the last frame of its slot whose beat 0 was on ``trig_data`` before cycle ``c``, whole,
and that frame's own crossing ID in word 0. A frame of the slot that starts after ``c`` is
never in the event. Where no frame of the slot started since reset, the frame words and the
crossing ID are zero. When no copy of an earlier accept runs in cycle ``a + 4`` or later, the
event therefore carries the slot's frame whose beat 0 is on ``trig_data`` in cycle ``a + 4`` or
earlier, and a frame that starts in ``a + 5`` or later is not in it.

A resync restarts the sequence numbers but keeps the latency buffer, so an accept within
``L1_LATENCY`` crossings of a phase lock that follows a resync points before the first crossing
of the new lock. Its slot can hold a frame from before the resync, or receive the frame of a
crossing that started before the resync after the accept, and the event carries whichever the
rule above gives. The readout system can discard such events by their crossing ID, or send no
accept for ``L1_LATENCY`` crossings after a resync.

Each accept is numbered: the event number is the value of ``L1A_COUNT`` before the accept
counted itself. It is written into the derandomizer of ``DERAND_EVENTS`` = 8 events when the
derandomizer has a free event in cycle ``a + 1``, so an event whose last word the sink takes in
cycle ``a`` makes room for it, and no other accept was taken in the same crossing. Otherwise it
is dropped and counted in ``L1A_DROPPED``, and the next event written into the derandomizer
carries the dropped flag. An event whose ``l1a`` is in cycle ``a`` occupies the derandomizer
from cycle ``a + 1`` until the cycle in which the sink takes its last word, and is free again
from the cycle after. ``busy`` is high in every cycle in which the number of free events is
below ``BUSY_THRESHOLD`` as held in that cycle, so it rises in the cycle after the accept that
leaves too few free events, or after the write that raises the threshold. It is also high
from the second cycle of a reset to the first cycle after it (section *Reset*).
``BUSY_CYCLES`` counts the cycles with ``busy`` high after that first cycle.

Events leave in accept order on the AXI4-Stream master, 21 words each, ``m_axis_tlast`` on the
last. The master follows AXI4-Stream: once ``m_axis_tvalid`` is high, it and the word stay
unchanged until ``m_axis_tready`` is high. Accepts that follow each other every crossing are
all served while the derandomizer has room. With ``m_axis_tready`` high, the first word of an
event is valid at most 20 cycles after its ``l1a``, or after the last word of the event before
it, whichever is later.

.. list-table:: Readout event
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - 31:0
     - Event number.
   * -
     - 43:32
     - Crossing ID of the accepted frame.
   * -
     - 46:44
     - Instance ID.
   * -
     - 47
     - Dropped flag: an accept was dropped since the previous event was written.
   * -
     - 63:48
     - Zero.
   * - ``2b+1``
     - 63:0
     - Bits 63:0 of frame beat ``b``, ``b`` = 0 to 9.
   * - ``2b+2``
     - 63:0
     - Bits 127:64 of frame beat ``b``.

Configuration port
------------------

The APB4 slave answers every transfer. Registers complete with no wait state. Delta-eta table
accesses wait for a free slot of the overlap-removal unit, and weight RAM accesses for cycles in
which the anomaly network does not read its weights. Both complete within 24 wait states.
Spy RAM reads complete within 4 wait states.

A transfer is refused with ``pslverr`` high, and then changes nothing and reads zero, when:

* its address is not in the map below;
* it writes a read-only register or the spy RAM;
* it writes a register (not the delta-eta table or the weight RAM) with ``pstrb`` other than
  ``4'b1111``;
* it writes a value outside a field's legal range;
* it writes the shadow menu (``0x0800`` to ``0x0AFF``) while a menu switch is armed or in flight;
* it writes ``CTRL`` with ``MENU_ARM`` set while a switch is armed or in flight;
* it writes a delta-eta bank or a weight bank that is in use (see below);
* it reads the spy RAM while a capture is armed;
* its access phase has had no setup phase since the last reset (section *Reset*).

A register transfer has its access phase in the cycle after its setup phase. A write whose
access phase is in cycle ``t`` changes its register at the end of that cycle, so a read whose
setup phase is in cycle ``t + 1`` or later returns the new value. Where this document times an
effect from a write in cycle ``t``, ``t`` is the cycle of its access phase.

A register read returns the value the register held in the cycle of the setup phase. Reserved
bits read as zero and ignore writes. A refused ``CTRL`` write starts none of its
commands.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``IDENT``
     - RO
     - 0x45525931
     - Block identifier.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00020400
     - Release of the block and its register map, major in bits 31:16 and minor in bits 15:8.
       Release 2.4 has every feature of this specification.
   * - 0x0008
     - ``CTRL``
     - WO
     - 0
     - Write 1 to act, reads 0. Bit 0 ``RESYNC``, bit 1 ``REALIGN`` (all links relock), bit 2
       ``MENU_ARM``, bit 3 ``COUNTER_CLEAR`` (every counter), bit 4 ``SPY_ARM``.
   * - 0x000C
     - ``STATUS``
     - RO
     - 0x40
     - Bit 0 ``PHASE_LOCKED``, 1 ``BCID_LOCKED``, 2 ``MENU_ARMED``, 3 ``MENU_IN_FLIGHT``, 4
       ``SPY_ARMED``, 5 ``SPY_DONE``, 6 ``BUSY`` (the ``busy`` output, so set in the first
       cycle after reset).
   * - 0x0010
     - ``INSTANCE``
     - RO
     - strap
     - Bits 2:0 ``instance_id``.
   * - 0x0014
     - ``ORBIT_LENGTH``
     - RW
     - 3564
     - Bits 11:0, crossings per orbit, legal 16 to 4095.
   * - 0x0018
     - ``ALIGN_DELAY``
     - RW
     - 40
     - Bits 5:0, cycles, legal 11 to 63.
   * - 0x001C
     - ``LINK_ENABLE``
     - RW
     - 0xFFFFFF
     - Bit ``i`` enables link ``i``.
   * - 0x0020
     - ``LINK_LOCKED``
     - RO
     - 0
     - Bit ``i``: link ``i`` is locked.
   * - 0x0024
     - ``L1_LATENCY``
     - RW
     - 100
     - Bits 6:0, crossings, legal 20 to 120.
   * - 0x0028
     - ``BUSY_THRESHOLD``
     - RW
     - 2
     - Bits 3:0, free events, legal 0 to 8.
   * - 0x002C
     - ``SPY_BCID``
     - RW
     - 0
     - Bits 11:0, crossing ID captured by the spy.
   * - 0x0030
     - ``ACTIVE_MENU_ID``
     - RO
     - 0
     - Bits 15:0, ID of the menu in use at the frame builder.
   * - 0x0040
     - ``L1A_COUNT``
     - RO
     - 0
     - Accepts received while the phase is locked.
   * - 0x0044
     - ``EVENT_COUNT``
     - RO
     - 0
     - Events whose last word was sent.
   * - 0x0048
     - ``BUSY_CYCLES``
     - RO
     - 0
     - Cycles with ``busy`` high, outside reset.
   * - 0x004C
     - ``L1A_DROPPED``
     - RO
     - 0
     - Accepts dropped.
   * - 0x0050
     - ``STROBE_ERRORS``
     - RO
     - 0
     - Strobes at an unexpected phase.
   * - 0x0054
     - ``BC0_ERRORS``
     - RO
     - 0
     - ``bc0`` at an unexpected crossing.
   * - 0x0058
     - ``OOT_REJECTED``
     - RO
     - 0
     - Out-of-time rejected core towers, summed over the frames sent.
   * - 0x005C
     - ``MERGE_LOW_ABSENT``
     - RO
     - 0
     - Frames sent with beat 9 bit 96 set.
   * - 0x0060
     - ``MERGE_HIGH_ABSENT``
     - RO
     - 0
     - Frames sent with beat 9 bit 97 set.
   * - 0x0064
     - ``ANOMALY_COUNT``
     - RO
     - 0
     - Frames sent with beat 9 bit 80 set.
   * - 0x0100 + 0x80 k + 4 i
     - ``LINK_ERR[k][i]``
     - RO
     - 0
     - Errors of kind ``k`` (0 to 6, table *Link errors*) on link ``i``, 16 bits.
   * - 0x0800
     - ``MENU_ID``
     - RW menu
     - 0
     - Bits 15:0.
   * - 0x0804
     - ``JET_CFG``
     - RW menu
     - 0
     - Bits 1:0 window size code (N = 3, 5, 7, 9 for 0 to 3), bit 8 pileup subtraction enable.
   * - 0x0808
     - ``JET_SEED_THR``
     - RW menu
     - 0
     - Bits 13:0, tower ET.
   * - 0x080C
     - ``JET_THR``
     - RW menu
     - 0
     - Bits 20:0, jet ET.
   * - 0x0810
     - ``PU_THR``
     - RW menu
     - 0
     - Bits 13:0, tower ET.
   * - 0x0814
     - ``EG_SEED_THR``
     - RW menu
     - 0
     - Bits 12:0, EM ET.
   * - 0x0818
     - ``EG_THR``
     - RW menu
     - 0
     - Bits 13:0, cluster ET.
   * - 0x081C
     - ``EG_CUTS``
     - RW menu
     - 0
     - Bits 7:0 H/E cut, bits 15:8 isolation cut, each in 1/64.
   * - 0x0820
     - ``OLR_CFG``
     - RW menu
     - 0
     - Bit 0 enable, 1 jet priority, 2 qualify on ET, 3 qualify on isolation, 4 qualify on H/E,
       8 delta-eta bank select.
   * - 0x0824
     - ``OLR_CUT``
     - RW menu
     - 0
     - Bits 8:0, delta-R squared cut.
   * - 0x0828
     - ``OLR_EG_MIN_ET``
     - RW menu
     - 0
     - Bits 13:0, cluster ET.
   * - 0x082C
     - ``OBJ_COUNTS``
     - RW menu
     - 0x448C
     - Bits 3:0 jets sent, legal 0 to 12. Bits 7:4 e/gamma sent, legal 0 to 8. Bits 11:8 taus
       sent, legal 0 to 4. Bits 15:12 large-radius jets sent, legal 0 to 4.
   * - 0x0830
     - ``SUM_TOWER_THR``
     - RW menu
     - 0
     - Bits 13:0, tower ET.
   * - 0x0834
     - ``HT_THR``
     - RW menu
     - 0
     - Bits 20:0, jet ET.
   * - 0x0840 + 4 w
     - ``DPHI2[w]``
     - RW menu
     - 0
     - ``w`` = 0 to 3. Byte ``j`` is delta-phi squared for a phi difference of ``4w + j``.
   * - 0x0880
     - ``TAU_CFG``
     - RW menu
     - 0x1
     - Bits 1:0 cone size code (N_c = 5, 7, 9 for 1 to 3), legal 1 to 3. Bit 8 ring pileup
       subtraction enable, bit 9 isolated taus only.
   * - 0x0884
     - ``TAU_SEED_THR``
     - RW menu
     - 0
     - Bits 13:0, tower ET.
   * - 0x0888
     - ``TAU_THR``
     - RW menu
     - 0
     - Bits 17:0, tau ET.
   * - 0x088C
     - ``TAU_ISO``
     - RW menu
     - 0
     - Bits 7:0 isolation cut, bits 10:8 shift ``s``.
   * - 0x0890
     - ``LRJ_SUBJET_THR``
     - RW menu
     - 0
     - Bits 20:0, jet ET.
   * - 0x0894
     - ``LRJ_SEED_THR``
     - RW menu
     - 0
     - Bits 20:0, jet ET.
   * - 0x0898
     - ``LRJ_THR``
     - RW menu
     - 0
     - Bits 20:0, large-radius sum at 1/32 GeV.
   * - 0x089C
     - ``LRJ_CUT``
     - RW menu
     - 0
     - Bits 8:0, large-radius delta-R squared cut.
   * - 0x08A0 + 4 w
     - ``LRJ_DETA2[w]``
     - RW menu
     - 0
     - ``w`` = 0 to 7. Byte ``j`` is delta-eta squared for an eta difference of ``4w + j``.
   * - 0x08C0
     - ``OOT_CFG``
     - RW menu
     - 0
     - Bits 1:0 out-of-time rejection mode, legal 0 to 2: 0 off, 1 reject flagged towers below
       ``OOT_THR``, 2 reject every flagged tower.
   * - 0x08C4
     - ``OOT_THR``
     - RW menu
     - 0
     - Bits 13:0, tower ET.
   * - 0x08C8
     - ``LRJ_MERGE``
     - RW menu
     - 0
     - Bit 0, merging of large-radius jets with the neighbour instances.
   * - 0x08CC
     - ``ANOMALY_CFG``
     - RW menu
     - 0
     - Bit 0 ``ENABLE`` of the anomaly score, bit 4 weight bank select, bits 11:8 shift ``s1``,
       bits 15:12 shift ``s2``.
   * - 0x08D0
     - ``ANOMALY_THR``
     - RW menu
     - 0
     - Bits 15:0, score threshold of the anomaly flag.
   * - 0x08D4
     - ``ANOMALY_OFFSET``
     - RW menu
     - 0
     - Bits 19:0, output offset ``c``, two's complement.
   * - 0x0900 + 8 r
     - ``CAL_EM[r]``
     - RW menu
     - 0x200
     - Eta row ``r``: bits 10:0 gain (unsigned, 9 fraction bits), bits 29:16 offset (signed,
       1/1024 GeV).
   * - 0x0904 + 8 r
     - ``CAL_HAD[r]``
     - RW menu
     - 0x200
     - As ``CAL_EM``, for hadronic ET.
   * - 0x0A00 + 4 c
     - ``HOT_MASK[c]``
     - RW menu
     - 0
     - Column ``c`` = 0 to 23. Bit ``r`` masks the tower at eta row ``r``.
   * - 0x0A60 + 4 j
     - ``ANOMALY_BIAS[j]``
     - RW menu
     - 0
     - Hidden unit ``j`` = 0 to 15. Bits 19:0, bias ``b_j``, two's complement.
   * - 0x0AA0 + 4 w
     - ``ANOMALY_OUT[w]``
     - RW menu
     - 0
     - ``w`` = 0 to 3. Byte ``k`` is the output weight ``v_j`` of hidden unit ``j = 4w + k``, two's
       complement.
   * - 0x1000 + 0x400 b + 0x20 r + 4 w
     - ``DETA2[b][r][w]``
     - RW table
     - none
     - Bank ``b``, e/gamma eta ``r``, ``w`` = 0 to 7. Byte ``j`` is delta-eta squared for jet eta
       ``4w + j``. Byte strobes apply.
   * - 0x2000 + 4 (12 r + w)
     - ``SPY[r][w]``
     - RO
     - none
     - Eta row ``r``, ``w`` = 0 to 11. Bits 15:0 the raw tower of column ``2w``, bits 31:16 of
       column ``2w+1``.
   * - 0x2600 + 4 c
     - ``SPY_TIMING[c]``
     - RO
     - none
     - Column ``c`` = 0 to 23. Bit ``r`` is the timing bit of the tower at eta row ``r``.
   * - 0x3000 + 0x200 b + 0x40 g + 4 w
     - ``ANOMALY_W[b][g][w]``
     - RW table
     - none
     - Bank ``b``, region row ``g`` = 0 to 7, ``w`` = 0 to 15. Byte ``k`` is the weight
       ``W[j][i]`` of hidden unit ``j = 4 (w mod 4) + k`` and region ``i = 4g + w div 4``, two's
       complement. Byte strobes apply.

The delta-eta table is not reset. Software must write every entry of a bank before a menu
selects it.

The weight RAM holds two banks of 8 rows of 512 bits, one row per region row with the 64
weights of its four regions, and is not reset either. Software must write every word of a bank
before a menu with ``ANOMALY_CFG.ENABLE`` set selects it. A write is a read-modify-write of one
row, so a word with some strobes low keeps its other bytes. A read returns the word as last
written, and a word never written since power-up reads an undefined value.

The active weight bank is the bank field of the menu in use, whether or not ``ENABLE`` is set.
After reset that is bank 0, so writes to bank 0 are refused until a menu selects bank 1. Load
bank 1 first, as for the delta-eta table. A switch to the other bank frees the bank it leaves
once the first crossing of the new menu has read its weights. A write to the bank that a switch
leaves is refused before cycle ``R`` of that crossing (its read start, ``S(n) + ALIGN_DELAY``)
and accepted from cycle ``R + 21`` on. In cycles ``R`` to ``R + 20`` either outcome can occur,
so software that needs a definite answer writes that bank once ``STATUS.MENU_IN_FLIGHT`` is
clear.

The spy RAM is ``SPY`` and ``SPY_TIMING`` together. Both hold the captured crossing as the read
side delivers it, so a link that is bad in that crossing reads zero in both.

Menu switch
~~~~~~~~~~~

Every setting that shapes trigger results is in the shadow menu (``0x0800`` to ``0x0AFF``).
``OLR_CFG`` selects the delta-eta bank and ``ANOMALY_CFG`` the weight bank. The trigger path computes with an active menu, which
software cannot write. A menu switch copies the shadow menu to the active menu for whole
crossings only.

1. Software writes the shadow menu.
2. A write of ``CTRL.MENU_ARM`` arms the switch (``STATUS.MENU_ARMED``).
3. The first crossing with crossing ID 0 whose read starts after the arming write has completed
   is the first crossing computed with the new menu, once the crossing ID is locked. From that
   read on, the switch is in flight (``STATUS.MENU_IN_FLIGHT``) and no longer armed.
4. The switch stays in flight up to and including the cycle of the last beat of that crossing's
   frame, so a shadow write or ``MENU_ARM`` whose setup phase is in that cycle is refused. The
   frame has header bit 57 set and carries the new menu ID. From the next cycle ``STATUS`` shows
   the switch ended and ``ACTIVE_MENU_ID`` the new menu ID.

Shadow menu writes and a second ``MENU_ARM`` are refused while the switch is armed or in flight,
so the shadow menu never changes under a switch. A switch changes no latency and loses no
crossing, whatever it changes, the window size included.

The active menu after reset equals the shadow menu's reset values.

Defined outcomes where requests meet
------------------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Shadow write against an armed or in-flight switch
     - The write is refused with ``pslverr``.
   * - ``MENU_ARM`` against an armed or in-flight switch
     - Refused with ``pslverr``.
   * - APB write to the delta-eta table against the matrix reads
     - A write to the active bank, or to the bank selected by the shadow ``OLR_CFG`` while a
       switch is armed or in flight, is refused. A write to the bank that a switch leaves is
       refused when its setup phase is before cycle ``R + 43`` of the first crossing of the new
       menu (``R`` its read start), and served from that cycle. Any other write, and every read,
       takes a cycle that the matrix does not use. No crossing ever sees a partly written row.
   * - APB write to the weight RAM against the network's reads
     - A write to the active weight bank, or to the bank selected by the shadow ``ANOMALY_CFG``
       while a switch is armed or in flight, is refused. Any other write, and every read, takes
       cycles in which the network does not read the RAM. The network reads a row for every row
       group of a crossing with ``ENABLE`` set that the read side delivers, also across a resync
       that locks less than 10 cycles after the start of the last crossing that was read, and no
       crossing ever sees a
       partly written row.
   * - A reset against a write to the delta-eta table or the weight RAM
     - The reset acts at the first rising edge at which ``rst_n`` is low, so in the cycle in
       which ``rst_n`` first falls the outputs still come from before it. A transfer whose
       ``pready`` is high in that cycle completes, and its word holds the bytes written. Any
       other transfer in progress does not complete before the reset, and the addressed word
       then holds either its old value or the bytes written. A read cut by a reset changes no
       word. Every other word of both RAMs keeps its value. A transfer whose setup phase is in
       the first cycle after reset is served as at any other time.
   * - A reset against any APB transfer, with the host not reset
     - A transfer whose ``pready`` is high in the cycle in which ``rst_n`` first falls
       completes. A host that holds the access phase of any other transfer through the reset,
       or that sets a transfer up while ``rst_n`` is low, has it refused with ``pslverr`` in the
       cycle after the first cycle with ``rst_n`` high, reading zero and writing nothing
       (section *Reset*). A transfer whose setup phase is in the first cycle after reset is
       served as at any other time.
   * - Spy capture against an APB read of the spy RAM
     - A spy RAM read whose setup phase is in a cycle in which ``SPY_ARMED`` is set is refused.
       This is from cycle ``t + 1`` after a ``SPY_ARM`` write in cycle ``t`` up to cycle
       ``R + 9`` of the captured crossing. A read whose setup phase is in cycle ``R + 10`` or
       later returns the capture.
   * - Spy status during a capture
     - The captured crossing ``n`` has its read start in cycle ``R = S(n) + ALIGN_DELAY``, and
       its last row group is stored in cycle ``R + 9``. After a ``SPY_ARM`` write in cycle
       ``t``, a ``STATUS`` read whose setup phase is in cycle ``t + 1`` to ``R + 9`` shows
       ``SPY_ARMED`` set and ``SPY_DONE`` clear. From cycle ``R + 10`` it shows ``SPY_ARMED``
       clear and ``SPY_DONE`` set, until the next ``SPY_ARM``.
   * - Which crossing the spy captures
     - A ``SPY_ARM`` write in cycle ``t`` captures the first crossing whose read starts in cycle
       ``t + 1`` or later and whose crossing ID equals ``SPY_BCID`` as held in cycle
       ``R + 2``. A ``SPY_BCID`` write in cycle ``w`` therefore applies to crossings whose read
       starts in cycle ``w - 1`` or later, unless a capture has already started.
   * - A spy RAM read before any capture since reset
     - Reads zero without an error.
   * - ``SPY_ARM`` while armed
     - Re-arms, also during a capture, which is then abandoned. The capture is of the crossing
       given in the row above for the new write.
   * - Counter clear against an increment in the same cycle
     - A ``COUNTER_CLEAR`` write in cycle ``t`` clears every counter at the end of cycle ``t``.
       An event counted in cycle ``t`` is lost, and one counted in cycle ``t + 1`` or later is
       kept. A read whose setup phase is in cycle ``t + 1`` returns zero.
   * - Two ``l1a`` in one crossing
     - The first is served as usual, or dropped when the derandomizer is full. The second is
       always dropped.
   * - An accept at a full derandomizer
     - Dropped, counted in ``L1A_DROPPED``, and flagged in the next event written.
   * - A write to ``ALIGN_DELAY``, ``ORBIT_LENGTH`` or ``L1_LATENCY`` under traffic
     - Takes effect at once. Crossings and events in progress may be lost or mixed. Use it while
       idle. A link whose lock attempt is under way may lock at a wrong lag, so realign the
       links after writing ``ORBIT_LENGTH`` under traffic.
   * - A resync whose new phase starts a crossing less than 10 cycles after the start of the
       last crossing that was read (a lost crossing does not count)
     - That crossing, the first of the new lock, is lost. Its towers are not read, although
       each link's slot for it is freed unless another resync comes before its read start,
       and no frame is sent for it. It takes sequence number 0, so the first frame of the new
       lock carries sequence number 1. The crossing before it and its frame finish normally,
       and the later crossings of the new lock are sent as usual.
   * - A link header at an overflowing slot
     - The slot's frame is bad for its crossing, and an ``OVERFLOW`` error is counted.

Counters saturate at their largest value. Global counters are 32 bits, link counters 16 bits.
Each event is counted in one cycle, given below, and a read whose setup phase is in a later
cycle includes it.

.. list-table:: Cycle in which an event is counted
   :header-rows: 1

   * - Counter
     - Event
     - Counted in cycle
   * - ``LINK_ERR``
     - Link error
     - As in the table *Cycle in which a link error is counted*.
   * - ``STROBE_ERRORS``
     - ``bx_strobe`` in cycle ``s`` at an unexpected phase
     - ``s + 1``
   * - ``BC0_ERRORS``
     - ``bc0`` in cycle ``b`` at an unexpected crossing
     - ``b + 1``
   * - ``L1A_COUNT``
     - ``l1a`` in cycle ``a``, counted when the phase is locked in cycle ``a + 1``
     - ``a + 1``
   * - ``L1A_DROPPED``
     - ``l1a`` in cycle ``a`` that is dropped
     - ``a + 1``
   * - ``EVENT_COUNT``
     - Last word of an event taken by the sink in cycle ``e``
     - ``e``
   * - ``BUSY_CYCLES``
     - ``busy`` high in cycle ``b``, other than the first cycle after reset
     - ``b``
   * - ``OOT_REJECTED``
     - The rejected core towers of a crossing, all at once, by the count in beat 9 of its frame
     - The cycle in which beat 9 of that frame is on ``trig_data``
   * - ``MERGE_LOW_ABSENT``, ``MERGE_HIGH_ABSENT``
     - A frame with beat 9 bit 96 or 97 set
     - The cycle in which beat 9 of that frame is on ``trig_data``
   * - ``ANOMALY_COUNT``
     - A frame with beat 9 bit 80 set
     - The cycle in which beat 9 of that frame is on ``trig_data``

A frame cut short before its beat 9 adds nothing to ``OOT_REJECTED``, the merge counters or
``ANOMALY_COUNT``. After a frame whose content is undefined (a write to ``ALIGN_DELAY`` under
traffic), these counters are undefined until the next ``COUNTER_CLEAR``:

* ``OOT_REJECTED`` when any link has sent a timing bit before that crossing, because a tower is
  rejected only by its timing bits.
* The merge counters when the menu of that crossing has ``LRJ_MERGE`` set.
* ``ANOMALY_COUNT`` when the menu of that crossing has ``ANOMALY_CFG.ENABLE`` set, because a
  crossing with ``ENABLE`` clear has a zero flag.

The phase is locked in cycle ``a + 1`` when ``STATUS.PHASE_LOCKED`` read in that cycle is set,
so an ``l1a`` together with the strobe that locks the phase is counted, and one in the cycle of
a resync's access phase is not.

Global stage
------------

``ery_l1global`` is the second top of this repository. It sits beside the six instances of a
ring on the same clock, strobe and ``bc0``, takes their six trigger frames every crossing and
sends one global frame: ring-wide object lists, ring sums with missing ET and missing HT, and
32 trigger bits from a menu of conditions with prescales. Its arithmetic is in *Algorithm
specification*, "Global stage". Names in ``CAPITALS`` below are constants of ``ery_gl_pkg`` or
registers of ``ery_gl_regs_pkg``.

Ports of the global stage
~~~~~~~~~~~~~~~~~~~~~~~~~

Every port is synchronous to the rising edge of ``clk``. Input ``i`` (0 to 5) takes the
trigger output of the instance whose ``instance_id`` is ``i``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``bx_strobe``, ``bc0``
     - in
     - 1
     - Crossing strobe and orbit marker, shared with the instances.
   * - ``in_valid``
     - in
     - 6
     - Bit ``i`` is ``trig_valid`` of instance ``i``.
   * - ``in_sof``
     - in
     - 6
     - Bit ``i`` is ``trig_sof`` of instance ``i``.
   * - ``in_data``
     - in
     - 6 x 128
     - ``in_data[i]`` is ``trig_data`` of instance ``i``.
   * - ``gl_valid``
     - out
     - 1
     - Global frame beat valid, high for 10 consecutive cycles per frame.
   * - ``gl_sof``
     - out
     - 1
     - High on beat 0 of a global frame.
   * - ``gl_data``
     - out
     - 128
     - Global frame beat. Zero when ``gl_valid`` is low.
   * - ``gl_request``
     - out
     - 1
     - Trigger request of the crossing, high only together with ``gl_sof``.
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - as the instance
     - APB4 slave, as in *Ports*.
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - as the instance
     -

Every input port goes straight into a flop, so the wires from the instances have the whole
cycle. Every output but ``pready``, ``pslverr`` and ``prdata`` comes from flops, so in the first
cycle in which ``rst_n`` is low it still carries its value of before the reset. A beat due in
that cycle is sent, a frame in progress stops after that cycle, and from the next cycle
``gl_valid``, ``gl_sof``, ``gl_request`` and ``gl_data`` are low. During reset every input is
ignored and ``pready``, ``pslverr`` and ``prdata`` are low. A reset clears every
pipeline, store, counter and register, the menu included. In the first cycle with ``rst_n``
high every port works normally, as for the instance (section *Reset*), and an access phase
that has had no setup phase since the reset is refused in the next cycle as for the instance.
A reset of an instance alone changes nothing in the global stage but the frames it sees.

Crossings of the global stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The global stage keeps its own crossing phase, crossing ID and crossing sequence with exactly
the rules of section *Crossing timing*: phase lock on the first strobe after reset or after
``CTRL.RESYNC``, ID lock on the first ``bc0`` at a crossing start, ``ORBIT_LENGTH``, and the
strobe and ``bc0`` error counters. Crossing ``n`` starts in cycle ``S(n)``.

Each crossing that starts while the phase is locked expects the first beat of every input in
cycle ``E(n) = S(n) + D(n)``, where ``D(n)`` is ``FRAME_DELAY`` as held in cycle ``S(n)``. With
direct wires from the instances, set ``FRAME_DELAY`` to ``ALIGN_DELAY + FRAME_OFFSET`` of the
instances, which must all use the same ``ALIGN_DELAY``.

Crossings are taken in the order in which they start. Crossing ``n`` is *sent* when
``E(n) >= E(p) + 10``, where ``p`` is the last crossing sent since reset, or when no crossing
has been sent since reset. Otherwise it is *skipped*: nothing is taken
for it, no global frame is sent, and it is counted in ``FRAMES_SKIPPED``. A crossing is skipped
only after ``FRAME_DELAY`` is lowered under traffic, or after a resync whose new lock starts a
crossing less than 10 cycles after the last one. A ``FRAME_DELAY`` write therefore applies to
whole crossings, frames never overlap, and a frame never starts fewer than 10 cycles after the
previous one.

Taking an input
~~~~~~~~~~~~~~~

For a sent crossing ``n``, input ``i`` is *taken* when, in cycle ``E(n)``:

* ``in_valid[i]`` and ``in_sof[i]`` are high;
* beat 0 bits 11:0 equal the crossing ID of crossing ``n``;
* beat 0 bit 56 (the instance's crossing ID was locked) is set;
* beat 0 bits 14:12 equal ``i``;
* beat 0 bits 31:16 equal ``INST_MENU_ID`` of the global menu that computes crossing ``n``.

Otherwise input ``i`` is *absent* for the crossing. A taken input is *cut* at beat ``c``, the
first of beats 1 to 9 (cycle ``E(n) + c``) in which ``in_valid[i]`` is low or ``in_sof[i]`` is
high. The beats of an input are *used* from beat 0 up to, but not including, the beat at which
it is cut. A beat that is not used adds nothing: its objects are not listed, its sums are not
added, and its anomaly flag or score is not seen. An absent input uses no beat. Beat 0 of a
taken input is always used.

Absent and cut inputs are flagged in the global frame and counted in ``INPUT_MISSED[i]``. A
crossing counts once per input, absent or cut. The fields of a used beat are taken as they are.
The lists of each input must be in the order the instance sends them (*Algorithm
specification*, "Global stage"). For an input whose lists are not, the order and content of the
global lists are undefined, but the frame is sent on time and every other field holds.

Global frame
~~~~~~~~~~~~

The global frame of a sent crossing ``n`` starts in cycle ``E(n) + GL_LATENCY``,
``GL_LATENCY`` = 40, and is 10 beats of 128 bits on consecutive cycles. The latency is the same
for every menu, every occupancy and every absent or cut input. ``gl_request`` is high with beat
0 when the crossing's trigger word after prescale is not zero.

The frame is one vector ``F`` of 1,280 bits, beat ``b`` being ``F[128 b + 127 : 128 b]``. Lists
are packed without a valid bit per slot: the counts in beat 0 give the number of slots that
hold an object, and every later slot is zero. Fields whose range crosses a beat boundary simply
continue in the next beat.

.. list-table:: Global frame
   :header-rows: 1

   * - Bits of ``F``
     - Content
   * - 11:0
     - Crossing ID.
   * - 12
     - The crossing ID was locked (``STATUS.BCID_LOCKED``) when the crossing started.
   * - 13
     - First crossing of a new global menu.
   * - 14
     - Trigger request, a copy of ``gl_request``.
   * - 31:16
     - Menu ID of the global menu that computed the crossing.
   * - 37:32
     - Bit ``32 + i``: input ``i`` was absent.
   * - 45:40
     - Bit ``40 + i``: input ``i`` was cut.
   * - 51:48
     - Number of jets sent, 0 to 12.
   * - 55:52
     - Number of e/gamma sent, 0 to 8.
   * - 58:56
     - Number of taus sent, 0 to 4.
   * - 62:60
     - Number of large-radius jets sent, 0 to 4.
   * - 95:64
     - Trigger word before prescale, bit ``64 + k`` for condition ``k``.
   * - 127:96
     - Trigger word after prescale, bit ``96 + k`` for condition ``k``.
   * - 535:128
     - Jet slots 0 to 11, slot ``j`` in bits ``128 + 34 j`` upward.
   * - 767:536
     - E/gamma slots 0 to 7, slot ``e`` in bits ``536 + 29 e`` upward.
   * - 895:768
     - Tau slots 0 to 3, slot ``t`` in bits ``768 + 32 t`` upward.
   * - 1031:896
     - Large-radius slots 0 to 3, slot ``l`` in bits ``896 + 34 l`` upward.
   * - 1057:1032
     - Ring ET, 1/32 GeV.
   * - 1058
     - Ring ET saturated.
   * - 1091:1059
     - Ring HT, 1/32 GeV.
   * - 1092
     - Ring HT saturated.
   * - 1119:1093
     - Ring Ex, two's complement, 1/32 GeV.
   * - 1120
     - Ring Ex saturated.
   * - 1147:1121
     - Ring Ey, as Ex.
   * - 1148
     - Ring Ey saturated.
   * - 1175:1149
     - MET magnitude, 1/32 GeV.
   * - 1187:1176
     - MET phi, 2 pi / 4096 per count.
   * - 1188
     - MET saturated.
   * - 1214:1189
     - MHT magnitude, 1/32 GeV.
   * - 1226:1215
     - MHT phi, 2 pi / 4096 per count.
   * - 1227
     - MHT saturated.
   * - 1243:1228
     - Largest anomaly score of the used inputs.
   * - 1244
     - OR of the anomaly flags of the used inputs.
   * - others
     - Zero.

Each slot keeps the fields of the instance's slot, with the core phi replaced by the global phi
``g = 16 i + p`` of 7 bits and no valid bit. Fields are listed from bit 0 of the slot upward.

.. list-table:: Global slots
   :header-rows: 1

   * - Slot
     - Width
     - Fields from bit 0
   * - Jet
     - 34
     - ET 21 bits, global phi 7, eta 5, saturated 1.
   * - E/gamma
     - 29
     - Cluster ET 14 bits, global phi 7, eta 5, isolated 1, H/E passed 1, saturated 1.
   * - Tau
     - 32
     - Tau ET 18 bits, global phi 7, eta 5, isolated 1, saturated 1.
   * - Large-radius jet
     - 34
     - ET 17 bits at 1/8 GeV, global phi 7, eta 5, subjet count 4, saturated 1.

The bit budget is 128 bits of header, 408 of jets, 232 of e/gamma, 128 of taus, 136 of
large-radius jets, 117 of sums, 79 of MET and MHT and 17 of the anomaly summary, 1,245 bits of
the 1,280.

Global registers
~~~~~~~~~~~~~~~~

The APB4 port of the global stage follows section *Configuration port* exactly: no wait state,
the same refusals with ``pslverr`` (unmapped address, a write to a read-only register, ``pstrb``
other than ``4'b1111`` on a write, a value outside a field's legal range, a shadow menu write
or a ``MENU_ARM`` while a switch is armed or in flight, an access phase without a setup phase
since the last reset), the same timing of reads and writes,
and reserved bits that read zero. Counters are 32 bits and saturate.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Address
     - Register
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``IDENT``
     - RO
     - 0x45525947
     - Block identifier.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010200
     - Release of the global stage and its register map, major in bits 31:16 and minor in
       bits 15:8. Release 1.2 has every feature of this specification.
   * - 0x0008
     - ``CTRL``
     - WO
     - 0
     - Write 1 to act, reads 0. Bit 0 ``RESYNC``, bit 2 ``MENU_ARM``, bit 3
       ``COUNTER_CLEAR``.
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``PHASE_LOCKED``, 1 ``BCID_LOCKED``, 2 ``MENU_ARMED``, 3 ``MENU_IN_FLIGHT``.
   * - 0x0014
     - ``ORBIT_LENGTH``
     - RW
     - 3564
     - Bits 11:0, crossings per orbit, legal 16 to 4095.
   * - 0x0018
     - ``FRAME_DELAY``
     - RW
     - 109
     - Bits 7:0, cycles from a crossing start to the first beat of its input frames, legal 10
       to 159.
   * - 0x0030
     - ``ACTIVE_MENU_ID``
     - RO
     - 0
     - Bits 15:0, ID of the menu of the last global frame sent with bit 13 set, or of the
       reset menu.
   * - 0x0040
     - ``REQUEST_COUNT``
     - RO
     - 0
     - Global frames sent with a trigger request.
   * - 0x0044
     - ``FRAMES_SKIPPED``
     - RO
     - 0
     - Crossings skipped.
   * - 0x0050
     - ``STROBE_ERRORS``
     - RO
     - 0
     - Strobes at an unexpected phase.
   * - 0x0054
     - ``BC0_ERRORS``
     - RO
     - 0
     - ``bc0`` at an unexpected crossing.
   * - 0x0080 + 4 i
     - ``INPUT_MISSED[i]``
     - RO
     - 0
     - Input ``i`` = 0 to 5: sent crossings in which it was absent or cut.
   * - 0x0100 + 4 k
     - ``COND_PASSED[k]``
     - RO
     - 0
     - Condition ``k`` = 0 to 31: frames sent with bit ``64 + k`` set.
   * - 0x0180 + 4 k
     - ``COND_ACCEPTED[k]``
     - RO
     - 0
     - Frames sent with bit ``96 + k`` set.
   * - 0x0800
     - ``MENU_ID``
     - RW menu
     - 0
     - Bits 15:0.
   * - 0x0804
     - ``INST_MENU_ID``
     - RW menu
     - 0
     - Bits 15:0, the menu ID that every input must carry.
   * - 0x0808
     - ``MHT_JET_THR``
     - RW menu
     - 0
     - Bits 20:0, jet ET of the jets that enter MHT.
   * - 0x0900 + 4 r
     - ``COSH[r]``
     - RW menu
     - 0x1000
     - Eta row ``r`` = 0 to 31: bits 19:0, cosh of the row's eta centre, unsigned with 12
       fraction bits.
   * - 0x0980 + 4 r
     - ``SINH[r]``
     - RW menu
     - 0
     - Bits 19:0, sinh of the row's eta centre, two's complement with 12 fraction bits.
   * - 0x0C00 + 16 k
     - ``COND_CFG[k]``
     - RW menu
     - 0
     - Condition ``k`` = 0 to 31. Bits 3:0 ``TYPE``, legal 0 to 9 (table *Condition types*).
       Bits 5:4 ``COUNT``, the minimum count less one. Bit 6 ``ISO`` and bit 7 ``HOE``, the
       flags required of an object. Bit 8 ``SCORE`` of the anomaly type. Bits 14:10
       ``ETA_LOW`` and 19:15 ``ETA_HIGH``, the eta window of an object. Bits 24:20
       ``MIN_DETA`` of the dijet mass. Bit 31 ``ENABLE``.
   * - 0x0C04 + 16 k
     - ``COND_THR[k]``
     - RW menu
     - 0
     - Bits 31:0, threshold in the units of the quantity compared.
   * - 0x0C08 + 16 k
     - ``COND_MASS[k]``
     - RW menu
     - 0
     - Bits 31:0, dijet mass squared threshold in GeV squared.
   * - 0x0C0C + 16 k
     - ``PRESCALE[k]``
     - RW menu
     - 0
     - Bits 23:0, prescale factor ``P``. 0 blocks the condition.

.. list-table:: Condition types
   :header-rows: 1

   * - ``TYPE``
     - Condition
   * - 0 to 3
     - Jets, e/gamma, taus, large-radius jets: count of the listed objects that pass.
   * - 4 to 7
     - Ring ET, ring HT, MET magnitude, MHT magnitude against ``COND_THR``.
   * - 8
     - Anomaly: any used flag, or the largest used score against ``COND_THR``.
   * - 9
     - Dijet mass over pairs of the first four jets.

The shadow menu is ``0x0800`` to ``0x0DFF``. A menu switch follows section *Menu switch*, with
the crossing start in place of the read start: after a ``MENU_ARM`` write in cycle ``t``, the
first crossing with crossing ID 0 that starts in cycle ``t + 1`` or later while the ID is locked
is the first crossing computed with the new menu. If that crossing is skipped, the next crossing
sent is the first of the new menu instead, and the switch stays armed until it starts. A
``STATUS`` read shows the switch armed up to cycle ``S(n) + 1`` of the first crossing of the new
menu and in flight from cycle ``S(n) + 2``, and it stays in flight until the last beat of its
global frame has been sent. A shadow write or ``MENU_ARM`` whose
setup phase is in the cycle of that last beat is served, and a ``STATUS`` read whose setup
phase is in that cycle still shows the switch in flight. That frame has bit 13 set and carries
the new menu ID, and ``ACTIVE_MENU_ID`` shows it from the cycle after its last beat. A switch restarts every prescale counter, so the first
crossing of the new menu is the first passing crossing of each condition.

.. list-table:: Defined outcomes where requests meet in the global stage
   :header-rows: 1

   * - Requests
     - Outcome
   * - Shadow write or ``MENU_ARM`` against an armed or in-flight switch
     - Refused with ``pslverr``.
   * - ``COUNTER_CLEAR`` write in cycle ``t`` against an increment
     - Every counter is cleared at the end of cycle ``t``. An event counted in cycle ``t`` is
       lost, one counted in cycle ``t + 1`` or later is kept. Prescale counters are not
       counters in this sense and are not cleared.
   * - ``FRAME_DELAY`` write under traffic
     - Applies from the first crossing that starts in the cycle after the write's access
       phase. Crossings are skipped as given under *Crossings of the global stage*, never cut
       or mixed.
   * - ``ORBIT_LENGTH`` write under traffic
     - Takes effect at once, as for the instance.
   * - Resync under traffic
     - Crossings already started are sent as usual. A first crossing of the new lock whose
       ``E`` is less than 10 cycles after the last sent one is skipped.
   * - Reset of the global stage under traffic
     - A frame in progress stops after the first cycle of the reset, whose beat is still sent.
       After reset the phase locks again on the next strobe,
       and the first crossing of the new lock is sent.
   * - Reset of the global stage against an APB transfer
     - As for the instance. A transfer whose ``pready`` is high in the first cycle of the reset
       completes, an access phase held through the reset or set up in it is refused in the
       cycle after the first cycle with ``rst_n`` high, and a transfer set up in that first
       cycle is served as usual.

Counters count in these cycles. A read whose setup phase is in a later cycle includes the
event.

.. list-table:: Cycle in which a global counter counts
   :header-rows: 1

   * - Counter
     - Counted in cycle
   * - ``STROBE_ERRORS``, ``BC0_ERRORS``
     - As for the instance.
   * - ``FRAMES_SKIPPED``
     - ``S(n) + 1`` of the skipped crossing.
   * - ``INPUT_MISSED[i]``
     - ``E(n) + 11``.
   * - ``COND_PASSED``, ``COND_ACCEPTED``, ``REQUEST_COUNT``
     - ``E(n) + GL_LATENCY``, the cycle of beat 0.

Tower preprocessor
------------------

``ery_l1pre`` is the third top of this repository. One preprocessor serves one phi column of
the calorimeter: every crossing it takes one 10-bit sample of each of the 64 channels of the
column (32 eta rows, each with an EM and a hadronic channel), filters each channel, finds the
crossing of each pulse, converts the filter output to an 8-bit tower ET and sends the column as
one tower link frame in the format of section *Tower links*. It runs on the same clock, strobe
and ``bc0`` as the instances. The arithmetic is in *Algorithm specification*, "Tower
preprocessor". Names in ``CAPITALS`` below are constants of ``ery_pre_pkg`` or registers of
``ery_pre_regs_pkg``.

Ports of the preprocessor
~~~~~~~~~~~~~~~~~~~~~~~~~

Every port is synchronous to the rising edge of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``bx_strobe``, ``bc0``
     - in
     - 1
     - Crossing strobe and orbit marker, as for the instance.
   * - ``adc_valid``
     - in
     - 1
     - ADC beat valid.
   * - ``adc_sof``
     - in
     - 1
     - High on beat 0 of an ADC frame.
   * - ``adc_data``
     - in
     - 80
     - Eight 10-bit samples. Sample ``l`` is in bits ``10l+9:10l``.
   * - ``adc_error``
     - in
     - 1
     - The deserializer found an error in this beat.
   * - ``core_valid``, ``core_start``, ``core_data``
     - out
     - 1, 1, 64
     - Core tower link, to the instance that owns the column: word valid, header flag, word.
   * - ``halo_valid``, ``halo_start``, ``halo_data``
     - out
     - 1, 1, 64
     - Halo tower link, to the neighbour instance that takes the column as halo.
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - as the instance
     - APB4 slave, as in *Ports*.
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - as the instance
     -

Every input port goes straight into a flop. Every output but ``pready``, ``pslverr`` and
``prdata`` comes from flops, so in the first cycle in which ``rst_n`` is low it still carries
its value of before the reset. A link word due in that cycle is sent, a frame in progress stops
after that cycle, and from the next cycle both links are idle (valid, start and data low).
``core_data`` and ``halo_data`` are zero when their valid is low. During reset every input is
ignored and the APB port behaves as for the instance (section *Reset*). A reset clears every
pipeline, history, counter and register, the shadow and active settings included. In the first
cycle with ``rst_n`` high every port works normally.

Crossings and ADC frames
~~~~~~~~~~~~~~~~~~~~~~~~

The preprocessor keeps its own crossing phase, crossing ID and sequence with the rules of
section *Crossing timing*: phase lock on the first strobe after reset or after ``CTRL.RESYNC``,
ID lock on the first ``bc0`` at a crossing start, ``ORBIT_LENGTH``, and the strobe and ``bc0``
error counters. Crossing ``n`` starts in cycle ``S(n)``.

The ID of a crossing is counted with the ``ORBIT_LENGTH`` held in the cycle before its start, as
in the instance, so a write whose access phase is in cycle ``S(n) - 1`` applies from crossing
``n + 1``. The next ID is 0 whenever the current ID plus 1 reaches or passes ``ORBIT_LENGTH``,
so an orbit shortened below the current ID wraps at the next crossing start.

A ``bc0`` that does not come with a strobe at a crossing start (alone, or with a strobe off the
phase) never locks the ID. While the phase is locked it is counted in
``BC0_ERRORS``, except at the start of a crossing whose locked ID is 0, where the strobe is
only missing. While the phase is not locked, and in the access cycle of a resync, strobes and
``bc0`` are ignored and not counted.

``ADC_DELAY`` (0 to ``ADC_DELAY_MAX`` = 9) is taken in the cycle in which the phase locks, and
holds until the next lock. Every crossing that starts while the phase is locked expects an ADC
frame whose beat 0 is at the port in cycle ``E(n) = S(n) + ADC_DELAY`` and whose beat ``b`` is
in cycle ``E(n) + b``, ``b`` = 0 to 7. A write of ``ADC_DELAY`` therefore takes effect at the
next resync, because moving the ADC frames under traffic would cut frames at both ports.

Beat ``b`` carries eta rows ``4b`` to ``4b + 3``. Sample ``2j`` is the EM channel and sample
``2j + 1`` the hadronic channel of row ``4b + j``. Channel ``c`` = 0 to 63 is ``2r`` for the EM
and ``2r + 1`` for the hadronic channel of row ``r``, so channel ``c`` is sample ``c mod 8`` of
beat ``c div 8``.

A beat is **in order** when ``adc_valid`` is high in its cycle, with ``adc_sof`` high for beat 0
and low for beats 1 to 7. The ADC frame of crossing ``n`` is **taken** when all eight beats are
in order. ``adc_error`` marks the samples of an in-order or out-of-order beat with ``adc_valid``
high as having a **beat error**. Cycles that are not beat cycles of an expected frame are
ignored, whatever they carry.

A crossing of a new lock whose ``E`` is less than 10 cycles after the ``E`` of the last
expected frame of any earlier lock expects no frame. This happens after a resync whose new
phase starts a crossing less than 10 cycles after the last crossing start, or whose new
``ADC_DELAY`` is smaller. The last expected frame is kept through locks that expect none, so
two resyncs in quick succession never put two frames on a port at once. Such a crossing is not
expected, its frame is not taken, it sends no link frame and it counts no missing frame.

Decisions
~~~~~~~~~

The expected ADC frame of crossing ``n`` completes the **decision** of crossing ``m = n - 3``
for each of the 64 channels. The decision uses the samples of the expected frames ``n - 6`` to
``n`` of the same lock, ``s(m - 3)`` to ``s(m + 3)``, and one set of settings: the settings
with which frame ``n`` is expected (section *Settings switch*). The rules apply in this order:

1. **Bad.** The decision is bad when any of the frames ``n - 6`` to ``n`` was not taken, or
   any of its seven samples has a beat error. Frames before the first expected frame of a lock
   count as not taken, so the first six decisions of every lock are bad. A bad decision gives
   ET 0 and timing bit 0.
2. **Mask.** A decision of a masked channel that is not bad gives ET 0 and timing bit 0.
3. **Saturated pulse.** If any of the seven samples is saturated (1023), the decision takes its
   result from the saturated-pulse rule alone: ET 255 when the rule assigns a pulse to
   crossing ``m``, else 0, and timing bit 0.
4. **Normal path.** Otherwise the filter, the peak finder, the ET conversion and the timing
   test of *Algorithm specification*, "Tower preprocessor", give the ET and the timing bit.

Link frame
~~~~~~~~~~

The decisions of crossing ``m`` form one link frame in the format of section *Tower links*.
Payload word ``b + 1`` holds rows ``4b`` to ``4b + 3``: the tower of row ``r`` has the ET of
channel ``2r`` in bits 7:0 and that of channel ``2r + 1`` in bits 15:8. The header holds:

.. list-table:: Preprocessor header
   :header-rows: 1

   * - Bits
     - Content
   * - 11:0
     - Crossing ID of ``m``: the ID of crossing ``n`` held at ``S(n)``, minus 3, plus the
       ``ORBIT_LENGTH`` with which that ID was counted when the difference is negative.
   * - 20:16
     - ``LINK_CFG.CORE_ID`` on the core link, ``LINK_CFG.HALO_ID`` on the halo link.
   * - 24
     - Source error flag: set when any of the 64 decisions is bad, or when the frame's
       settings are the reset settings (no switch since reset, ``STATUS.CONFIGURED`` clear for
       that frame).
   * - 63:32
     - Timing bit of row ``r`` in bit ``32 + r``: the OR of the timing bits of channels ``2r``
       and ``2r + 1``.
   * - others
     - Zero.

The trailer holds the CRC of section *Tower links* in bits 15:0 and zero in bits 63:16. The two
links carry the same frame except for the link ID and so the CRC.

The header of the frame from ADC frame ``n`` is at both link ports in cycle
``H(n) = E(n) + 7 + PRE_HEADER_DELAY``, ``PRE_HEADER_DELAY`` = 12 cycles after beat 7 was at the
ADC port, and word ``k`` in cycle ``H(n) + k``, ``k`` = 0 to 9, with valid high for those ten
cycles and start high with the header. The latency is the same for every setting, every
decision and every error. A frame is sent for an expected crossing ``n`` when the crossing ID
was locked at ``S(n)`` (which includes the cycle of the strobe and ``bc0`` that lock it). Once
the ID is locked every crossing sends a frame, so frames follow each other every 10 cycles.
The halo link sends the frame only when ``LINK_CFG.HALO_ENABLE`` of the frame's settings is
set, and is idle otherwise.

Lag at the instance
~~~~~~~~~~~~~~~~~~~

With the preprocessor and the instance on the same strobe and ``bc0``, the header of crossing
``m`` reaches the instance at arrival offset ``a = 30 + ADC_DELAY + 7 + PRE_HEADER_DELAY + t``
cycles after ``S(m)``, with ``t`` cycles of transport. The instance locks the link at lag
``L = a div 10`` and phase ``p = a mod 10`` (section *Link lock*), and reads it when
``ALIGN_DELAY >= a + 11`` (section *Alignment and read side*).

.. list-table:: Lag at zero transport
   :header-rows: 1

   * - ``ADC_DELAY``
     - Offset ``a``
     - Lag ``L``
     - Phase ``p``
     - Least ``ALIGN_DELAY``
   * - 0
     - 49
     - 4
     - 9
     - 60
   * - 1 to 3
     - 50 to 52
     - 5
     - 0 to 2
     - 61 to 63
   * - 4 to 9
     - 53 to 58
     - 5
     - 3 to 8
     - 64 to 69, above ``ALIGN_DELAY_MAX``

The lag is at most 5, within ``LINK_LAG_MAX``. With one timing for both chips the instance's
alignment buffers absorb offsets up to 52 cycles, so ``ADC_DELAY + t`` must be at most 3. For
a larger ``ADC_DELAY`` or more transport, give the instance its ``bc0`` one crossing later than
the preprocessor (with the same strobe): its crossing IDs are then one behind, the offset is
``a - 10`` and the lag one less.

Settings
~~~~~~~~

Each channel has five signed 6-bit filter coefficients, the pedestal term ``P``, a 12-bit
gain, an 8-bit noise cut and a mask bit. The block has ``SAT_HIGH``, ``TIMING_LIMIT``,
``TIMING_MIN_ET`` and ``LINK_CFG`` (the two link IDs and the halo enable). Software writes a
shadow copy over APB. A switch loads the active copy from it, and every decision uses one
active copy. After reset both copies hold the reset values, which mask every channel and
disable the halo link, and ``STATUS.CONFIGURED`` is clear until the first switch has loaded
the active copy. A switch that changes one field needs one write, because the shadow keeps its
contents.

Settings switch
~~~~~~~~~~~~~~~

A ``CTRL.SET_ARM`` write arms a switch. With its access phase in cycle ``t``, the **boundary
crossing** ``k`` is the first crossing with crossing ID 0 that starts in cycle ``t + 1`` or
later while the ID is locked, which includes the crossing whose strobe and ``bc0`` lock the ID.
The first expected frame of a crossing that starts three or more crossing starts after ``S(k)``
(normally crossing ``k + 3``) is the **first frame of the new settings**, ``n1``. Its decision,
crossing ``m = n1 - 3`` (normally ``k``, crossing ID 0), and every later decision use the new
settings, and so does its link frame (link IDs, halo enable and the error flag of the reset
settings). The preprocessor therefore switches at the same crossing as an instance whose menu
is armed before the same orbit boundary.

``STATUS.SET_ARMED`` is set from cycle ``t + 1`` up to cycle ``S(k)``. ``STATUS.SET_IN_FLIGHT``
is set from cycle ``S(k) + 1`` up to cycle ``E(n1) + 1``, and the active copy is loaded at the
end of cycle ``E(n1) + 1``. ``STATUS.CONFIGURED`` is set from cycle ``E(n1) + 2``. A status bit
is seen by a read whose setup phase is in the cycle given.

.. list-table:: Defined outcomes where requests meet in the preprocessor
   :header-rows: 1

   * - Requests
     - Outcome
   * - Shadow write or ``SET_ARM`` whose setup phase is in a cycle in which ``SET_ARMED`` or
       ``SET_IN_FLIGHT`` is set
     - Refused with ``pslverr``. The shadow keeps its value.
   * - Shadow write whose setup phase is in cycle ``E(n1) + 2`` or later
     - Served. It reaches the active copy at the next switch only.
   * - ``COUNTER_CLEAR`` write in cycle ``t`` against an increment
     - Every counter, the rate counters included, is cleared at the end of cycle ``t``. An
       event counted in cycle ``t`` is lost, one counted in cycle ``t + 1`` or later is kept.
   * - Spy RAM read during a capture
     - Read in a cycle in which the capture writes nothing, so it completes within 12 wait
       states. It returns the word's value before the capture or the captured value.
   * - ``SPY_ARM`` while armed
     - Re-arms. A capture in progress is abandoned, and the new one starts as for any arm.
       ``SPY_DONE`` stays clear until the new capture is done. Words that the abandoned capture
       wrote keep their values until the new capture writes them, so read the spy only after
       ``SPY_DONE`` is set again.
   * - ``ORBIT_LENGTH`` write under traffic
     - Takes effect at once, as for the instance.
   * - ``ADC_DELAY`` write
     - Takes effect at the next phase lock.
   * - Resync under traffic
     - Crossings already started finish, and their frames are sent as usual. A crossing of the
       new lock that expects no frame is given under *Crossings and ADC frames*. The first six
       decisions of the new lock are bad, and no frame is sent until the ID is locked again.
   * - Reset under traffic
     - A frame in progress stops after the first cycle of the reset, whose link word is still
       sent. The shadow and active settings return to their reset
       values, so frames after the next switch are the first without the reset settings' error
       flag.

Preprocessor registers
~~~~~~~~~~~~~~~~~~~~~~

The APB4 rules of section *Configuration port* apply: word accesses, ``pstrb`` all ones on a
write, an error response to an unmapped address or a write to a read-only register, and the
reset rules of section *Reset*. A refused ``CTRL`` write, such as one with ``SET_ARM`` set
while a switch is armed or in flight, starts none of its commands. Every register transfer
completes in the cycle after its setup phase, except a spy RAM read, which completes when the
RAM has been read.

.. list-table:: Preprocessor register map
   :header-rows: 1
   :widths: 14 20 8 58

   * - Address
     - Name
     - Access
     - Content
   * - ``0x0000``
     - ``IDENT``
     - RO
     - ``0x45525950``.
   * - ``0x0004``
     - ``VERSION``
     - RO
     - ``0x00010000``, release 1.0.
   * - ``0x0008``
     - ``CTRL``
     - WO
     - Command bits, each acting when written as 1: ``RESYNC`` (0), ``SET_ARM`` (2),
       ``COUNTER_CLEAR`` (3), ``SPY_ARM`` (4). Reads zero.
   * - ``0x000C``
     - ``STATUS``
     - RO
     - ``PHASE_LOCKED`` (0), ``BCID_LOCKED`` (1), ``SET_ARMED`` (2), ``SET_IN_FLIGHT`` (3),
       ``CONFIGURED`` (4), ``SPY_ARMED`` (5), ``SPY_DONE`` (6).
   * - ``0x0014``
     - ``ORBIT_LENGTH``
     - RW
     - Bits 11:0, reset 3564, at least ``ORBIT_LENGTH_MIN`` = 16. A smaller value is refused.
   * - ``0x0018``
     - ``ADC_DELAY``
     - RW
     - Bits 3:0, reset 0, at most 9. A larger value is refused.
   * - ``0x001C``
     - ``SPY_BCID``
     - RW
     - Bits 11:0, reset 0: the crossing ID of the first ADC frame that a capture holds.
   * - ``0x0040``
     - ``MISSING_FRAMES``
     - RO
     - Expected ADC frames that were not taken.
   * - ``0x0044``
     - ``BEAT_ERRORS``
     - RO
     - Beats of expected frames with ``adc_valid`` and ``adc_error`` high.
   * - ``0x0048``
     - ``SAT_PULSES``
     - RO
     - Good, unmasked decisions that take ET 255 from the saturated-pulse rule.
   * - ``0x004C``
     - ``ERROR_FRAMES``
     - RO
     - Frames sent with the source error flag.
   * - ``0x0050``, ``0x0054``
     - ``STROBE_ERRORS``, ``BC0_ERRORS``
     - RO
     - As for the instance.
   * - ``0x0800``
     - ``SAT_HIGH``
     - RW, shadow
     - Bits 9:0, reset 0.
   * - ``0x0804``
     - ``TIMING_LIMIT``
     - RW, shadow
     - Bits 11:0, reset 0.
   * - ``0x0808``
     - ``TIMING_MIN_ET``
     - RW, shadow
     - Bits 7:0, reset 0.
   * - ``0x080C``
     - ``LINK_CFG``
     - RW, shadow
     - ``CORE_ID`` (4:0), ``HALO_ID`` (12:8), ``HALO_ENABLE`` (16). Reset 0.
   * - ``0x1000 + 16c``
     - ``COEF[c]``
     - RW, shadow
     - Coefficient ``c_i`` of channel ``c`` in bits ``6i+5:6i``, ``i`` = 0 to 4, two's
       complement. Reset 0.
   * - ``0x1004 + 16c``
     - ``PEDESTAL[c]``
     - RW, shadow
     - Pedestal term ``P`` of channel ``c``, two's complement in bits 18:0. A read returns it
       sign-extended to 32 bits. Reset 0.
   * - ``0x1008 + 16c``
     - ``CHANNEL_CFG[c]``
     - RW, shadow
     - ``GAIN`` (11:0), ``NOISE_CUT`` (23:16), ``MASK`` (31). Reset ``MASK`` set, the rest 0.
   * - ``0x2000 + 4c``
     - ``RATE[c]``
     - RO
     - Good, unmasked decisions of channel ``c`` with a nonzero ET.
   * - ``0x4000 + 16w + 4q``
     - ``SPY[w]``
     - RO
     - Spy word ``w`` = 0 to 127, part ``q`` = 0 to 2: bits ``32q+31:32q`` of the word, bits
       81:64 in part 2 with zero above.

Write bits outside the fields are ignored, and reads return them as zero, except the sign
extension of ``PEDESTAL``. Channel words at offset 12 of a channel block, and spy parts 3, are
unmapped. Counters are 32 bits and saturate at their largest value. Each event is counted in
one cycle, and a read whose setup phase is in a later cycle includes it.

.. list-table:: Cycle in which a preprocessor counter counts
   :header-rows: 1

   * - Counter
     - Counted in cycle
   * - ``STROBE_ERRORS``, ``BC0_ERRORS``
     - As for the instance.
   * - ``MISSING_FRAMES``
     - ``E(n) + 9`` of the frame not taken.
   * - ``BEAT_ERRORS``
     - ``E(n) + b + 2`` for beat ``b``.
   * - ``RATE``, ``SAT_PULSES``, ``ERROR_FRAMES``
     - ``H(n)``, the header cycle of the frame, whether it is sent or not. ``ERROR_FRAMES``
       counts only frames sent.

Spy
~~~

The spy keeps the raw ADC beats of 16 consecutive expected frames in a RAM of
``PRE_SPY_WORDS`` = 128 words of 82 bits. Word ``8f + b`` holds beat ``b`` of the ``f``-th
captured frame: bits 79:0 are ``adc_data`` in the beat's cycle if ``adc_valid`` is high and
zero otherwise, bit 80 is the beat error, and bit 81 is set when beats 0 to ``b`` of the frame
were all in order. Bit 81 of the word of beat 7 is therefore the frame's taken bit.

A ``SPY_ARM`` write with its access phase in cycle ``t`` sets ``SPY_ARMED`` from cycle ``t + 1``
and clears ``SPY_DONE``. The capture starts with the first expected frame whose crossing starts
in cycle ``t + 1`` or later and whose crossing ID equals ``SPY_BCID`` as held at its ``S(n)``,
and holds it and the next 15 expected frames, whatever their taking. ``SPY_ARMED`` clears and
``SPY_DONE`` sets in cycle ``E + 10`` of the sixteenth frame. A spy read returns zero until the
first capture since reset is done. After it, a read returns the capture, or during a later
capture the old or the new value of the word.
