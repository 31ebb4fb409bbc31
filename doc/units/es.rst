=================================================
Elastic store and pointer generator (fzo_es)
=================================================

1 Function
==========

The elastic store retimes every STS-1 time slot of the received line onto the
drop telecom bus, which runs on the system frame. It owns the system timing,
holds one byte FIFO per slot, generates the outgoing H1/H2/H3 of every group
head with its own justification decisions, inserts AIS-P on request of the
defect correlator and counts generated and detected justifications per path
for the one-second banks.

Only the high-order J1 mark (``hoj1``) drives the pointer generator. V1 marks
travel through the store as tags and low-order start marks (``lo_start``) are
not stored, so neither can change an outgoing pointer.

The unit is built from the files listed in the following table.

=========================  ==================================================
File                       Contents
=========================  ==================================================
``fzo_es_pkg.sv``          Internal types of the unit
``fzo_es.sv``              Top of the unit, register window, IRQ
``fzo_es_timing.sv``       System timing and system word position
``fzo_es_mem.sv``          FIFO memory of one lane, six entries a word
``fzo_es_wr.sv``           Write side, write pointers, structure change
``fzo_es_rd.sv``           Read side, pointer generator, J1 check
``fzo_es_drop.sv``         Drop bus formatter
``fzo_es_pm.sv``           Justification counters in count tables
=========================  ==================================================

2 Ports
=======

The ports are listed in the following table. Every port is synchronous to
``clk``.

====================  ===  ===========================  =====================================================
Port                  Dir  Type                         Description
====================  ===  ===========================  =====================================================
``clk``               in   logic                        Core clock
``rst_n``             in   logic                        Active-low asynchronous reset, released synchronously
``cfg_glob_i``        in   ``fzo_cfg_glob_t``           Global configuration (``sdh`` is not used, section 6)
``tick_i``            in   ``fzo_tick_t``               ``sec`` swaps the justification counter banks
``sys_fp_i``          in   logic                        System frame pulse
``core_busy_i``       in   logic                        Some unit of the block is still sweeping (section 9)
``es_sys_frame_o``    out  logic                        One pulse per system frame
``hpi_all_clr_i``     in   ``fzo_clr_t``                Channel clears of the pointer interpreter (4.4)
``lpm_es_word_i``     in   ``fzo_rx_word_t``            Receive stream after the path monitors
``dcpm_es_ais_i``     in   logic [191:0]                AIS-P action per slot, read at the group head
``drop_data_o``       out  logic [31:0]                 Drop bus data, byte 0 in bits 31:24
``drop_valid_o``      out  logic                        Drop word qualifier
``drop_fs_o``         out  logic                        First word of the system frame
``drop_spe_o``        out  logic [3:0]                  Byte is SPE, bit 3 for byte 0
``drop_j1_o``         out  logic [3:0]                  Byte is a high-order J1
``drop_v1_o``         out  logic [3:0]                  Byte is a V1
``add_req_o``         out  logic                        Add word request
``add_fs_req_o``      out  logic                        Request of the first add word of the frame
``win_req_i``         in   ``fzo_win_req_t``            Host window request
``win_rsp_o``         out  ``fzo_win_rsp_t``            Host window answer
``init_busy_o``       out  logic                        Initialization sweep in progress
``irq_o``             out  logic                        Interrupt, any unmasked change bit
====================  ===  ===========================  =====================================================

3 System timing
===============

3.1 Frame and word pattern
--------------------------

The system timing runs on its own cycle counter ``k`` from 0 to
``C - 1`` with ``C = 250 * STS_NUM`` (48,000 cycles in the default build and
12,000 in the 48-slot build). Cycle ``k`` carries a system word when
``(81 * k) mod 100 < 81``, so every block of 100 cycles carries 81 words and
cycle 0 always carries word 0. A frame therefore holds ``STS_NUM * 810 / 4``
words (38,880 and 9,720). Word ``w`` of the frame lies in row
``w div (STS_NUM * 90 / 4)``, column ``(w div (STS_NUM / 4)) mod 90`` and word
index ``w mod (STS_NUM / 4)`` of the column, and its byte ``l`` belongs to slot
``4 * word index + l``.

3.2 Phase from sys_fp
---------------------

A ``sys_fp_i`` pulse is in phase when it arrives in a cycle with ``k = 0``. The
handling of each pulse is given in the following table. A pulse that re-phases
the timing makes its own cycle cycle 0, so the frame in progress is cut short.

===================================================  ==========================================================
Pulse                                                Effect
===================================================  ==========================================================
First pulse after reset                              Re-phases at once and sets ``LOCKED``. Not counted.
In phase                                             No change. Clears the agreement count. Sets ``LOCKED``.
Misplaced, ``k`` differs from the last misplaced     Counted in ``SYSFP_MISPLACED``. Agreement count set to 1
pulse or agreement count 0                           with this ``k`` as the candidate phase. Clears ``LOCKED``.
Misplaced, same ``k`` as the candidate               Counted in ``SYSFP_MISPLACED``. Agreement count plus 1.
Third agreeing misplaced pulse                       Counted in ``SYSFP_MISPLACED`` and ``SYSFP_REPHASE``. The
                                                     timing re-phases. Agreement count 0. Sets ``LOCKED``.
===================================================  ==========================================================

A missing pulse changes nothing, and the timing keeps running on its own
counter. ``LOCKED`` is also cleared when cycle ``k = C / 2`` passes and no
in-phase or re-phasing pulse has arrived since the previous ``k = C / 2``.

3.3 Output timing
-----------------

The timing of the system-side outputs is given in the following table, in
cycles after the cycle ``t`` in which system cycle ``k`` runs.

======================================  =====  ===========================================
Output                                  Cycle  Note
======================================  =====  ===========================================
``add_req_o`` for word of cycle ``k``   t + 1  Low until the buses open (section 9)
``add_fs_req_o``                        t + 1  With the request of word 0
``es_sys_frame_o``                      t + 1  With ``add_fs_req_o``, also while sweeping
``drop_valid_o``, ``drop_fs_o``         t + 4  Drop word is 3 cycles after its add request
======================================  =====  ===========================================

An in-phase ``sys_fp_i`` in cycle ``t`` is therefore followed by
``add_fs_req_o`` in ``t + 1`` and ``drop_fs_o`` in ``t + 4``.

4 Elastic store
===============

4.1 Write side
--------------

A byte of the receive stream is written into its slot's FIFO when its word is
valid and ``(spe and not pj_stuff) or h3_data`` holds for its lane. Transport
overhead bytes, the H3 byte outside a decrement and the positive stuff byte are
not written. Each entry holds the byte, its ``hoj1`` mark and its V1 mark
(``vbyte`` with ``vbyte_idx = 0``).

The slot of lane ``l`` in a word is ``4 * word_idx + l``. The head of its group
depends on the ``conc`` mark of the byte, as listed in the following table. The head always lies in the same lane, except for the
largest group, whose head is slot 0.

===============  =====================  =====================
``conc``         Head, 192-slot build   Head, 48-slot build
===============  =====================  =====================
``CONC_1``       slot                   slot
``CONC_3C``      slot mod 64            slot mod 16
``CONC_12C``     slot mod 16            slot mod 4
``CONC_48C``     slot mod 4             0
``CONC_192C``    0                      slot (as ``CONC_1``)
===============  =====================  =====================

Codes 5 to 7 act as ``CONC_1``.

4.2 Shared pointers
-------------------

The FIFOs of one group share the head's write pointer, read pointer and so its
fill. Every FIFO is ``DEPTH`` bytes (parameter, default 16). Pointers carry one
wrap bit, so the fill ``wp - rp`` runs from 0 to ``DEPTH``. In every column the
head's byte comes first. A written head byte advances the group's write
pointer and is stored at the new value, and a written member byte is stored at
the group's write pointer as it then stands. The read side does the same with
the read pointer, so every member of a group reads the entries written in the
same columns as the head's.

4.3 Fill thresholds and depth budget
------------------------------------

The pointer generator samples the group fill ``S`` when the head's H1 position
passes on the read side (row 3, column 0 of the system frame). At that point
the reader is about to pause for the transport overhead, so the fill only rises
in the next three columns. The thresholds are listed in the following table.

======================  =====  ===========================================
Name                    Value  Rule
======================  =====  ===========================================
``DEPTH``               16     Entries per slot
``FILL_CENTRE``         8      Fill set by a re-centre
``FILL_LOW``            4      ``S <= 4`` asks for an increment
``FILL_HIGH``           9      ``S >= 9`` asks for a decrement
======================  =====  ===========================================

Between two samples the fill moves away from ``S`` by the amounts listed in the
following table, at the worst phase of line and system frame.

================================================================  ====  ====
Contribution                                                      Up    Down
================================================================  ====  ====
Overhead phase, the reader's three TOH columns after the sample   3     0
Incoming justification (H3 data or one stuff byte)                1     1
Outgoing justification in the current frame                       1     1
Gearbox burst at 81% occupancy, one column of jitter              1     0
Total                                                             6     2
================================================================  ====  ====

The generator adjusts at most once in four frames, so with incoming
justifications at that same rate ``S`` can pass a threshold by one byte before
it is followed. The sampled fill therefore stays in ``FILL_LOW - 1 = 3`` to
``FILL_HIGH + 1 = 10``, and the instantaneous fill in 1 to 16. A read never
finds the FIFO empty and a write never finds it over-full, so 16 bytes suffice.
A re-centre sets the fill to 8 at an arbitrary phase, which samples as 4 to 9,
so at most one adjustment follows it.

4.4 Re-centre
-------------

An overflow, an underflow, a structure change or a host clear re-centres the
whole group. The read side sets the head's read pointer to
``wp - FILL_CENTRE`` when the head's byte of the next column passes, so every
member moves at the same column boundary. The causes are listed in the
following table.

===========  ================================================================
Cause        Condition
===========  ================================================================
Overflow     A written head byte would make the fill exceed ``DEPTH``
Underflow    The head is read with a fill of 0. The re-centre acts in that read
Structure    A channel clear reaches a slot that is a group head (below)
Clear        A host write to ``CLEAR`` names a slot of the group
===========  ================================================================

A ``CLR_STS3`` clear on ``hpi_all_clr_i`` for STS-3 group ``g`` is posted as a
pending bit on each of its slots ``g``, ``g+G`` and ``g+2G`` (``G =
STS_NUM/3``). The bit is taken when the slot's byte of row 3, column 3 is
written, which is the first byte that carries the new structure marks,
because the pointer interpreter posts every clear of a frame before that
frame's H3. A slot that is then a group head asks for a structure re-centre
of its group. A member's bit is dropped, because every STS-3 group of a
concatenation changes structure together and its head is cleared as well.
Clears of the other kinds are ignored. The ``conc`` marks only give the
group map, so a structure change is applied once, through its clear.

A re-centre sets the group's ``ACQ`` flag, clears its ``NDF_PEND``, counts in
``RECENTRE_COUNT``, records the head and cause in ``RECENTRE_LAST``, sets the
cause bit in the head's slot entry and toggles the re-centre IRQ source. A
structure or clear re-centre also clears the head's AIS-P state, unless
``dcpm_es_ais_i`` of the head is sampled set in that cycle, so a group that
forms anew starts with a fresh fill and no AIS-P left from the slot's
earlier use. Its first J1 then leads to NDF as in section 5.2.

Some re-centres are silent. They move the FIFO and set ``ACQ`` but are not
counted, recorded or signalled. The silent cases are listed in the following
table.

==================================================  ================================
Case                                                Causes that are silent
==================================================  ================================
Head's current frame is AIS-P                       All
Head's ``ACQ`` or ``NDF_PEND`` set                  All but structure and clear
==================================================  ================================

The second case keeps a group that receives no payload (an upstream pointer
loss, or the time before the first payload after reset) from raising an event
every few columns. While the group is in AIS-P its FIFO is also re-centred at
every sample point.

4.5 FIFO memory
---------------

Each lane keeps the FIFOs of its slots in one ``fzo_es_mem``. An entry holds
the byte, its J1 tag and its V1 tag (10 bits). The memory takes one write and
one read in every valid cycle, and the two belong to unrelated slots, so only
the two-port register files fit. Six entries are packed into one 60-bit word
of ``fzo_ram_1r1w``. Entry ``p`` of the slot with word index ``w`` is field
``w mod 6`` (bits ``10 * (w mod 6) + 9`` to ``10 * (w mod 6)``) of RAM word
``(w div 6) * DEPTH + p``. Both parts come from constant tables indexed by
``w``, so no division is built. A write sets the write mask of its own field
only, so it never reads the word back, and the five other slots of the word
keep their entries. The field of a read is registered with the read and
selects the entry from the read data. A read and a write of two fields of one
word in the same cycle return the old word, which holds the read field
unchanged. The resulting memory per lane is given in the following table.

=====  =============  ===============  ==================================  ============
Build  Entries        RAM words        Storage per lane                    Bits in use
=====  =============  ===============  ==================================  ============
192    768            128 x 60         One ``fakeregfile_128x64`` macro    94 %
48     192            32 x 60          Flops (below the 4,096-bit limit)   100 %
=====  =============  ===============  ==================================  ============

With fewer than six slots a lane (the 12-slot build) a word holds one field
per slot. The sweep after reset still writes one entry a cycle, so its length
is unchanged by the packing.

5 Pointer generator
===================

5.1 Frame decision
------------------

Each group head has one generator. It decides once per frame, at the sample
point of section 4.3, in the order given in the following table. An increment,
decrement and NDF are all counted as adjustments, and an adjustment is allowed
only when the three frames before the current one carried none.

=====  ==============================================  ================================================
Order  Condition                                       Frame carries
=====  ==============================================  ================================================
1      ``dcpm_es_ais_i[head]`` set                     AIS-P
2      Previous frame AIS-P and ``NDF_PEND`` clear     AIS-P (waiting for the first J1 after recovery)
3      ``NDF_PEND`` set by an acquisition and ``S``    As the previous frame (AIS-P or the old pointer),
       outside 5 to 8                                  
                                                       and the FIFO is re-centred silently
4      ``NDF_PEND`` set                                New pointer ``N`` with NDF
5      ``S >= 9`` and adjustment allowed               Decrement, H3 carries data
6      ``S <= 4`` and adjustment allowed               Increment, the byte after H3 is stuff
7      Otherwise                                       Normal pointer
=====  ==============================================  ================================================

Case 3 drops a new pointer found at a poor fill. Its re-centre is silent,
since ``NDF_PEND`` is set. A re-centre at the sample point sets ``S`` to
exactly 8, so the J1 found in the next frame is announced
with the full margin of section 4.3. Without it, a pointer found just after the
first payload arrives could start at ``S = 1`` and underflow before the first
adjustment is allowed. Adjustments are not allowed while a re-centre request
is pending.

5.2 J1 check
------------

Payload positions of the drop frame are numbered ``q = ((row + 6) mod 9) * 87 +
column - 3`` for columns 3 to 89, counted from the head's H1 row, so ``q`` runs
from 0 (the byte after H3) to 782. A J1 tag read at the H3 position of a
decrement frame counts as ``q = 782``. The announced pointer ``P`` is the
pointer of the current frame after its justification. When the head reads an
entry tagged ``hoj1`` at ``q`` and either ``q`` differs from ``P`` or ``ACQ`` is
set, ``NDF_PEND`` is set with ``N = q`` and ``ACQ`` is cleared. The J1 is an
acquisition when ``ACQ`` was set, and only an acquisition can be dropped by
case 3 of section 5.1, so a J1 moved by an incoming NDF is always followed. The next frame
carries NDF with the pointer ``N``, which becomes ``P``. After a reset every
``P`` is 0 and every ``ACQ`` is set. A re-phase of the system timing (section
3.2, including the first pulse after reset) clears every ``NDF_PEND`` and sets
every ``ACQ``, because it moves every J1 on the read side.

5.3 AIS-P
---------

``dcpm_es_ais_i`` is read at the head's slot once per frame at the sample
point. A frame in AIS-P carries all ones in H1, H2, H3 and every payload
position of the head and its members, with no J1 or V1 mark. The FIFO keeps
being read at the normal payload positions. AIS-P therefore starts at most one
frame after the action is raised. After the action falls, the group stays in
AIS-P until its first J1 tag has left the FIFO, and the next frame carries NDF
with the found pointer and normal data.

6 Drop bus
==========

The drop bus carries a word in every system word cycle (``drop_valid_o``). The
content of a byte by position is given in the following table. The SS bits are
``10`` in both standards, since SONET receivers ignore them.

===========================  ===================================  ===============  =====
Position (per slot)          Head                                 Member           SPE
===========================  ===================================  ===============  =====
TOH other than H1, H2, H3    0x00                                 0x00             0
H1                           ``NNNN 10 PP`` (pointer bits 9:8)    ``1001 1011``    0
H2                           Pointer bits 7:0                     ``1111 1111``    0
H3, no decrement             0x00                                 0x00             0
H3, decrement                FIFO data                            FIFO data        1
Byte after H3, increment     0x00                                 0x00             0
Any other payload position   FIFO data                            FIFO data        1
===========================  ===================================  ===============  =====

``NNNN`` is ``0110`` and ``1001`` in an NDF frame. In an increment frame the
five I bits (pointer bits 9, 7, 5, 3, 1) are inverted, and in a decrement frame
the five D bits (8, 6, 4, 2, 0). In an AIS-P frame H1, H2, H3 and every payload
byte are 0xFF for head and members. ``drop_j1_o`` and ``drop_v1_o`` follow the
tags of the FIFO entry read in the byte, except in AIS-P frames.

7 Justification counts
======================

Each group head has the per-path counters listed in the following table, in
two count tables (``fzo_cnt_table``, common blocks specification, section 8),
one for generated and one for detected justifications. ``tick_i.sec`` swaps
them, so the host reads the second that has ended. An event in the cycle of
``tick_i.sec`` counts in the second that ends. A
generated justification counts in the cycle its head's H1 passes stage 2 of the
read side (two cycles before the H1 leaves on the drop bus), and a detected one
in the cycle after its head byte arrives on ``lpm_es_word_i``. The path number
of a head is its slot for ``CONC_1`` and ``STS_NUM`` plus its slot for a
concatenated group (the head of a group is the lowest slot, which is also its
STS-3 group number).

================  ======  ======================================================================
Counter           Width   Counts
================  ======  ======================================================================
``PPJC_GEN``      12      Generated increments (PJE+ in SDH)
``NPJC_GEN``      12      Generated decrements (PJE- in SDH)
``PPJC_DET``      12      Received head bytes marked ``pj_stuff`` (detected increments)
``NPJC_DET``      12      Received head bytes marked ``h3_data`` (detected decrements)
================  ======  ======================================================================

The counters saturate at 4,095. ``PJCS_GEN`` of a second is set when
``PPJC_GEN + NPJC_GEN > 0``, and ``PJCDIFF`` is
``|(PPJC_GEN - NPJC_GEN) - (PPJC_DET - NPJC_DET)|``, both computed from the
snapshot when it is read.

8 Registers and windows
=======================

8.1 Access
----------

The unit answers every window request with ``win_rsp_o.ack`` exactly two cycles
after the cycle in which ``win_req_i.req`` is first seen high. The request must
be low in the cycle after ``ack``, since a request seen then starts a new
access. An address outside the map answers with ``err`` and has no effect. Writes to read-only
words are acknowledged and ignored. Byte strobes are ignored, and every write
acts on the whole word. While ``init_busy_o`` is high the unit still answers.

8.2 Registers
-------------

The registers are listed in the following table, at word offsets in the unit's
window.

======  ===================  ======  =======  =================================================
Offset  Name                 Access  Reset    Fields
======  ===================  ======  =======  =================================================
0x000   ``STATUS``           RO      0        [0] ``LOCKED``, [1] ``INIT`` (sweep in progress)
0x001   ``SYSFP_MISPLACED``  WC      0        [15:0] misplaced pulses, saturating. Any write clears
0x002   ``SYSFP_REPHASE``    WC      0        [15:0] re-phases, saturating. Any write clears
0x003   ``RECENTRE_COUNT``   WC      0        [15:0] re-centres, saturating. Any write clears
0x004   ``RECENTRE_LAST``    RO      0        [7:0] head slot, [11:8] cause as bits 27:24 of 8.3
0x008   ``IRQ_CHANGE``       W1C     0        Change bits, section 8.5
0x009   ``IRQ_MASK``         RW      0        Mask bits, 1 enables the source on ``irq_o``
0x00C   ``CLEAR``            WO      0        [7:0] slot. The slot's group is re-centred,
                                              a slot of ``STS_NUM`` or more is ignored
======  ===================  ======  =======  =================================================

Access ``WC`` reads the count, and any write clears it. A clearing write and
increments of the same counter in one cycle leave the counter at the number of
increments of that cycle (up to four re-centres of different groups can fall in
one cycle).

8.3 Slot window
---------------

Word ``0x1000 + s`` for slot ``s < STS_NUM`` holds the state of the slot and of
its group head, as listed in the following table. Writing a one to a cause bit
clears it, and the other bits ignore writes.

=======  ========  ==========================================================
Bits     Access    Field
=======  ========  ==========================================================
9:0      RO        ``P``, the head's current pointer
14:10    RO        Fill of the group, ``wp - rp`` (0 to 16 unless overflowed)
17:15    RO        ``conc`` last written for the slot
18       RO        Slot is a group head
19       RO        Head's current frame is AIS-P
20       RO        ``ACQ`` of the head
24       W1C       Re-centre cause overflow (head entries only)
25       W1C       Re-centre cause underflow
26       W1C       Re-centre cause structure change
27       W1C       Re-centre cause clear
=======  ========  ==========================================================

8.4 Justification window
------------------------

Words ``0x2000 + 4 * s + i`` for slot ``s < STS_NUM`` hold the snapshot
counters of the path headed by slot ``s``, as listed in the following table.
A slot counts only while it is a group head, so a member's words read 0
from the second after it became a member. The words are read-only.

=====  ===========================================================
``i``  Fields
=====  ===========================================================
0      [11:0] ``PPJC_GEN``
1      [11:0] ``NPJC_GEN``
2      [11:0] ``PPJC_DET``, [27:16] ``NPJC_DET``
3      [12:0] ``PJCDIFF``, [31] ``PJCS_GEN``
=====  ===========================================================

8.5 Interrupt sources
---------------------

The IRQ sources are listed in the following table. A change bit latches on any
change of its source, and event sources toggle once per event.

===  ==================  ===================================
Bit  Source              Kind
===  ==================  ===================================
0    ``LOCKED``          Level
1    Misplaced pulse     Event
2    Re-phase            Event
3    Re-centre           Event
===  ==================  ===================================

9 Reset and initialization
==========================

A reset clears the timing, every pointer, flag, counter and register. Every
read pointer is reset to ``-FILL_CENTRE``, so every group starts at a fill of 8.
After reset the unit sweeps its FIFO memory to zero for ``DEPTH * STS_NUM / 4``
cycles (768 and 192) with ``init_busy_o`` high. While sweeping, the write side
ignores the stream and the timing runs.

At the top level ``core_busy_i`` is the OR of every unit's ``init_busy_o``, and
the unit registers it once, like the host does for its PSLVERR answer. The
drop bus and the add requests stay idle until the first system frame that
starts while neither ``init_busy_o`` nor the registered ``core_busy_i`` is
high. They open with word 0 of that frame, so the first ``add_req_o`` comes
with ``add_fs_req_o`` and the first drop word three cycles later carries
``drop_fs_o``. The read side and its FIFO reads run from the end of the unit's
own sweep, so the store's fill is unchanged when the buses open. Each head announces its pointer with NDF after its first received J1, as
in section 5.1.

10 Latency
==========

A byte entering on ``lpm_es_word_i`` in cycle ``t`` is written into the FIFO
memory in cycle ``t + 1``. A read issued in cycle ``r`` leaves on the drop bus
in cycle ``r + 2``, and the earliest read of an entry is one cycle after its
write. The latency excluding the fill is therefore 4 cycles, against a share
of 24 cycles in the receive budget. The ``es_latency`` test measures it from
the ports and the FIFO memory ports and prints ``FIGURE es_latency_cycles``.

11 Verification
===============

The unit testbench (``dv/unit/es``) drives the stream with a model of every
group's SPE (J1 offset, justification frames, payload bytes from a hash of slot
and sequence number) on a bursty valid pattern at exactly the system word rate,
and checks the drop bus with invariants rather than a cycle model. Every drop
payload byte must equal the next input byte of its slot, shifted only at the
justification opportunities announced in H1/H2, every pointer sequence must be
legal with three quiet frames between adjustments, J1 must leave at the
announced pointer and members must carry the concatenation indication. The
assertions of ``dv/chk/fzo_es_chk.sv`` are bound in every test. The tests are
listed in the following table, all run with seed 1 in both builds where shown.

=========================  ======  ============================================================
Test                       Build   Checks
=========================  ======  ============================================================
``es_full_mixed``          192     STS-1, STS-3c, STS-12c, STS-48c, every head justifying once in
                                   four frames in its own direction, 24 frames, no byte lost
``es_full_192c``           192     One STS-192c, 24 frames
``es_full_mixed_48``       48      STS-1, STS-3c, STS-12c, 60 frames
``es_full_48c_48``         48      One STS-48c, 60 frames
``es_timing``              48      ``add_fs_req`` one cycle after ``sys_fp``, drop three cycles later
``es_core_busy``           48      ``core_busy_i`` held past the sweep for more than a frame, no add
                                   request or drop word meanwhile, both open with the next frame
``es_sysfp_*``             48      Spurious pulse, three pulses at a new phase, missing pulses
``es_ais``, ``_192``       both    AIS-P within one frame, NDF on recovery, other groups untouched
``es_overflow``, ``_192``  both    Forced overflow of a concatenated group, members stay in step
``es_conc_change``, ...    both    Three STS-1s become an STS-3c in service, one clear
``es_clear_split``, ...    both    An STS-3c in AIS-P splits into three STS-1s (two events,
                                   every slot in step, no AIS-P left), and a clear of three
                                   unchanged STS-1s re-centres each once
``es_lo_marks``, ``_192``  both    28 V1 marks and low-order start marks, no NDF, V1 tags kept
``es_pjc``                 48      Snapshot counters and PJCDIFF over two one-second swaps
``es_regs``                48      Register map, error answers, IRQ, host clear
``es_latency``, ``_192``   both    Latency excluding fill, ``FIGURE es_latency_cycles``
``es_ppm_fast_48``, slow   48      Line at +20 and -20 ppm, incoming justifications every 5 frames
``es_ndf_in``              48      J1 of one group moved upstream, NDF follows, no re-centre
``es_reset``               48      Core reset in mid-traffic, window read in the first cycle after
                                   it, every group announced again with one NDF
=========================  ======  ============================================================

The measured latency excluding the fill is 4 cycles in both builds.

The system timing has a SymbiYosys proof (``dv/formal/es``, engine abc pdr,
unbounded) at ``STS_NUM = 4``, which gives a 1,000-cycle frame with the same
logic. It proves the counter ranges, the agreement state against a history of
the pulses, and that a re-phase always follows two earlier misplaced pulses at
the same phase. The same ranges and the re-phase rule are concurrent assertions
in the checker.

The FIFO of one slot has a SymbiYosys proof (``dv/formal/es_fifo``, engine
smtbmc with yices, unbounded by k-induction) of the write side, the packed
memory of lane 0 and the read side at ``STS_NUM = 12`` and ``DEPTH = 4``
(``FILL_CENTRE = 2``), with the stream, the read positions, the AIS-P action
and every clear left free. The proof starts in reset and may reset again. For
slot 0 it proves the following properties, which the checker also holds as
concurrent assertions on slot 0 of every test at full size.

=====================  ============================================================
Property               Statement
=====================  ============================================================
Order                  After a reset or a re-centre of the group the first
                       ``FILL_CENTRE`` reads return older entries. Every later
                       read returns the oldest byte written since then and not
                       yet read, so no byte is lost, duplicated or reordered.
Read positions         The slot is read at every payload position except the
                       byte after H3 of an increment frame, at H3 only in a
                       decrement frame, and at no other overhead position.
Justification          Increment and decrement change only at the head's H1
                       decision and never occur together.
=====================  ============================================================

The other two slots of lane 0 write their own fields of the same RAM words, so
the proof also covers the write mask. A copy of ``fzo_es_mem`` that writes the
whole word fails it. The pointer generator's thresholds and the J1 check have
no proof, and the read-side stage 2 has not been timed at 384 MHz.
