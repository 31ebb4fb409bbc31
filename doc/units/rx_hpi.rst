==============================================
High-order pointer interpreter (fzo_rx_hpi)
==============================================

1 Function
==========

The high-order pointer interpreter runs one AU/STS pointer machine per STS-1
time slot, ``STS_NUM`` machines in all, on the aligned and descrambled stream
from the section and line monitor. Each machine collects H1 when it passes,
decides at H2 and applies the result from H3 on. From the accepted offsets the
unit marks, byte by byte, the SPE, the high-order J1, the POH column with its
row, the fixed stuff columns, the justification bytes, the pointer state, the
concatenation of the slot's group, the path index and a server-fail flag. The
data bytes and the framer's marks pass through unchanged.

The rules follow ITU-T G.707 "Network node interface for the synchronous
digital hierarchy", clause 8.1 (AU-n pointer), ITU-T G.783 "Characteristics of
synchronous digital hierarchy (SDH) equipment functional blocks", Annex C
(pointer interpretation), Telcordia GR-253-CORE "SONET Transport Systems:
Common Generic Criteria", section 3.5 (payload pointers), and ANSI T1.105
"SONET - Basic Description including Multiplex Structure, Rates and Formats"
(payload pointer clauses). The checklist rows are the AU [STS] pointer rows of
"SDH & SONET - commonalities and differences" with the Telcordia note under
them. SONET or SDH rules follow ``cfg_glob_i.sdh`` at every decision.

Every slot record is held in flops, four lane files of ``STS_NUM/4`` records
each, so the unit has no memory sweep and no host access ever waits for the
datapath. The stream has no backpressure and one output word leaves for every
input word.

2 Ports
=======

The ports are listed in the following table. Every port is synchronous to
``clk``.

==================  ===  ===================  ==================================================
Port                Dir  Type                 Description
==================  ===  ===================  ==================================================
``clk``             in   logic                Core clock
``rst_n``           in   logic                Active-low asynchronous reset
``cfg_glob_i``      in   ``fzo_cfg_glob_t``   Only ``sdh`` is used (0 SONET, 1 SDH)
``tick_i``          in   ``fzo_tick_t``       Not used
``frm_hpi_sts_i``   in   ``fzo_frm_sts_t``    Framer status, only ``los`` and ``lof`` are used
``soh_hpi_word_i``  in   ``fzo_rx_word_t``    Aligned, descrambled stream word
``hpi_lpi_word_o``  out  ``fzo_rx_word_t``    Same word with the pointer marks added
``hpi_all_clr_o``   out  ``fzo_clr_t``        Channel clear of an STS-3 group (section 5.1)
``win_req_i``       in   ``fzo_win_req_t``    Host register request
``win_rsp_o``       out  ``fzo_win_rsp_t``    Host register response
``init_busy_o``     out  logic                Always 0, because every record is reset directly
``irq_o``           out  logic                OR of the unmasked change bits
==================  ===  ===================  ==================================================

The only parameter is ``STS_NUM`` (48 or 192). ``G = STS_NUM/3`` is the number
of STS-3 groups (16 or 64).

3 Slots, groups and paths
=========================

3.1 Input
---------

The unit uses ``valid``, ``row``, ``col``, ``word_idx`` and ``data`` of the
input word, and the framer marks ``hptr`` and ``hptr_idx``. Byte ``b`` of a
word belongs to slot ``p = 4*word_idx + b`` and to lane ``b``. H1, H2 and H3
are the bytes with ``hptr`` set and ``hptr_idx`` 0, 1 and 2. Both marks are
taken from lane 0, because the framer drives the same value on every lane.
Every byte in columns 3 to 89 is a payload position. The input mark
``ho_srv_fail`` is ORed into the output mark of the same byte, so an upstream
unit may signal a server failure there. Every other input mark owned by this
unit is replaced, and the marks of the other units pass unchanged. A word with
``valid`` clear leaves exactly as it came.

3.2 Concatenation groups
------------------------

Slot ``p`` belongs to STS-3 group ``g = p mod G`` as member ``m = p div G``.
A concatenation group of ``M`` STS-3 groups (``M`` = 1, 4, 16 or 64 for
STS-3c, STS-12c, STS-48c and STS-192c) consists of the STS-3 groups
``h + k*(G/M)`` for ``k`` = 0 to ``M-1``, where ``h = g mod (G/M)`` is the
head group. The group head is slot ``h``, its lowest slot. The rank of slot
``p`` in its group is ``r = k + m*M`` with ``k = g div (G/M)``, which is the
order of the slot's bytes within a column. A slot of rank 0 is the head. Every
other slot is a member. Groups larger than the line (STS-192c in the 48-slot
build) act as STS-1.

The values of the concatenation field are listed in the following table. They
are the codes of ``fzo_conc_e``.

========  =============  ========================  ============================
Code      Name           Group                     Fixed stuff ranks
========  =============  ========================  ============================
0         ``CONC_1``     STS-1 or AU-3             SPE columns 30 and 59
1         ``CONC_3C``    STS-3c or AU-4            none
2         ``CONC_12C``   STS-12c or AU-4-4c        ranks 1 to 3
3         ``CONC_48C``   STS-48c or AU-4-16c       ranks 1 to 15
4         ``CONC_192C``  STS-192c or AU-4-64c      ranks 1 to 63
========  =============  ========================  ============================

3.3 Path index
--------------

The output mark ``path`` is the slot number ``p`` for an STS-1 slot and
``STS_NUM + h`` for every slot of a concatenated group with head group ``h``.

4 Pointer interpretation
========================

4.1 Pointer word
----------------

H1 holds ``NNNN SS I D`` and H2 ``I D I D I D I D`` (bit 7 first). The offset
is the 10-bit value of H1 bits 1 to 0 and H2. Its I bits are offset bits 9, 7,
5, 3 and 1 and its D bits are offset bits 8, 6, 4, 2 and 0. SS bits are
ignored in both standards.

NDF is enabled when the four N bits differ from 1001 in at most one bit and
disabled when they differ from 0110 in at most one bit. The other six codes
make an invalid pointer. An offset is in range from 0 to 782.

4.2 Indications of a head
-------------------------

Each H1/H2 pair of a head or STS-1 slot gives exactly one indication. They are
tried in the order of the following table, and the first that matches is
taken. The active offset exists only in state NORM.

====  ===============  ===================================================================
Ord   Indication       Condition
====  ===============  ===================================================================
1     ``AIS_ind``      H1 = FFh and H2 = FFh
2     ``NDF_enable``   NDF enabled and offset in range
3     ``norm_point``   NORM, NDF disabled and offset equal to the active offset
4     ``inc_ind``      NORM, NDF disabled and increment vote true
5     ``dec_ind``      NORM, NDF disabled and decrement vote true
6     ``new_point``    NDF disabled and offset in range
7     ``inv_point``    Any other pointer
====  ===============  ===================================================================

A ``new_point`` also counts as an invalid pointer in state NORM. The
increment and decrement votes compare the received I and D bits with those of
the active offset. The vote mode is chosen by ``CTRL.VOTE`` as shown in the
following table.

=================  ============================================  ============================================
Mode               Increment                                     Decrement
=================  ============================================  ============================================
Majority (0)       3 or more I bits inverted and at most 2       3 or more D bits inverted and at most 2
                   D bits inverted                               I bits inverted
8 of 10 (1)        8 or more of the 10 bits match the pattern    8 or more of the 10 bits match the pattern
                   (I inverted, D not inverted)                  (I not inverted, D inverted)
=================  ============================================  ============================================

Both modes accept an increment or decrement with any two bit errors in the
pointer word. No minimum distance between two adjustments is enforced.

4.3 Head machine
----------------

A head runs the G.783 states NORM, AIS and LOP with the counters of the
following table. Each counter counts consecutive indications and is cleared
by any other indication.

==============  ===============================  =======  ==============================================
Counter         Counts                           Limit    Action at the limit
==============  ===============================  =======  ==============================================
``ais_cnt``     ``AIS_ind``                      3        NORM or LOP to AIS
``inv_cnt``     ``inv_point`` and, in NORM,      8        NORM or AIS to LOP
                ``new_point``
``ndf_cnt``     ``NDF_enable``                   8        NORM to LOP
``new_cnt``     equal ``new_point`` offsets      3        any state to NORM, offset accepted
==============  ===============================  =======  ==============================================

A ``new_point`` with an offset different from the previous ``new_point``
restarts ``new_cnt`` at 1 with the new candidate. Any indication other than
``new_point`` clears it. Every counter saturates at its limit. A concatenation
indicator received by a head is an ``inv_point``, because its offset is out
of range.

The transitions are listed in the following table. A transition that accepts
an offset clears ``inv_cnt``, ``new_cnt`` and, except for ``NDF_enable``,
``ndf_cnt``.

=======  ========================  =======  =================================================
From     Indication                To       Effect
=======  ========================  =======  =================================================
NORM     ``norm_point``            NORM     none
NORM     ``inc_ind``               NORM     offset + 1 (782 wraps to 0), increment event
NORM     ``dec_ind``               NORM     offset - 1 (0 wraps to 782), decrement event
NORM     ``NDF_enable``            NORM     offset = received offset, NDF event. The 8th
                                            consecutive one goes to LOP instead.
NORM     3rd equal ``new_point``   NORM     offset = received offset
NORM     8th ``inv_point``         LOP
NORM     3rd ``AIS_ind``           AIS
AIS      ``NDF_enable``            NORM     offset = received offset, NDF event
AIS      3rd equal ``new_point``   NORM     offset = received offset
AIS      8th ``inv_point``         LOP
LOP      3rd equal ``new_point``   NORM     offset = received offset
LOP      3rd ``AIS_ind``           AIS
=======  ========================  =======  =================================================

In LOP an ``NDF_enable`` changes nothing except that it breaks the counted
runs. The offset is kept in AIS and LOP and is used for the position marks
there (section 6).

4.4 Member machine
------------------

A member runs the concatenation states CONC, AISC and LOPC. Its pointer gives
``conc_ind`` (NDF enabled and all ten offset bits set, that is ``1001 SS 11
11111111`` with at most one N bit in error), ``AIS_ind``, or ``inv_point``
for any other value. The member uses the same counters, with runs of
``conc_ind`` counted in ``new_cnt`` and every ``inv_point`` in ``inv_cnt``.
The transitions are listed in the following table.

=======  ======================  =======
From     Indication              To
=======  ======================  =======
CONC     8th ``inv_point``       LOPC
CONC     3rd ``AIS_ind``         AISC
AISC     ``conc_ind``            CONC
AISC     8th ``inv_point``       LOPC
LOPC     3rd ``conc_ind``        CONC
LOPC     3rd ``AIS_ind``         AISC
=======  ======================  =======

4.5 SONET rules
---------------

With ``sdh = 0`` the Telcordia rules are added to both machines.

* An ``AIS_ind`` sets the server fail of its group for that pointer frame at
  once, whatever the state (section 7).
* A window counter per slot counts frames in NORM and AIS (CONC and AISC). It
  is cleared in a frame in which the count of consecutive valid pointers or of
  consecutive ``AIS_ind`` is 3 or more, and otherwise counts up. A valid
  pointer is ``NDF_enable``, ``norm_point``, ``inc_ind``, ``dec_ind`` or
  ``new_point`` for a head and ``conc_ind`` for a member. When the counter
  reaches 8 the machine goes to LOP (LOPC). This expiry takes precedence over
  every other transition of that frame, and the offset is kept.
* The window is not counted in LOP and LOPC, and it is cleared whenever the
  state changes.

Alternating AIS and normal pointers therefore give LOP at the eighth frame of
the alternation. With ``sdh = 1`` the G.783 rules apply alone. Alternating AIS
and normal pointers then never complete a counted run, so the machine keeps
its state: NORM keeps the active offset with no defect, and AIS and LOP stay
where they are.

5 Concatenation structure
=========================

Each STS-3 group has a mode (automatic or fixed) and a fixed structure in its
``CONC`` register. The structure of group ``g`` is the fixed value in fixed
mode and the determined value in automatic mode. After reset every group is
automatic.

In automatic mode each slot keeps a persistent concatenation indicator. It is
set after 3 consecutive ``conc_ind`` and cleared after 3 consecutive valid
head pointers (``NDF_enable`` or NDF disabled with an offset in range).
``AIS_ind`` and invalid pointers break both runs and leave the indicator as it
is, so a member that loses its indicator to errors stays a member and goes to
LOPC. The determined structure of group ``g`` is the largest ``M`` for which
the group at head ``h = g mod (G/M)`` is complete: the indicator of slot ``h``
is clear, the indicators of members 1 and 2 of every STS-3 group of the group
are set, and the indicator of member 0 of every other STS-3 group is set.
``CONC_3C`` is found with members 1 and 2 set and member 0 clear. Otherwise
the group is ``CONC_1``. In fixed mode a structure that the build does not
support (codes 5 to 7, or ``CONC_192C`` in the 48-slot build) acts as
``CONC_1``, and the register still reads back as written. Every STS-3 group
of one concatenation group should carry the same structure. If they differ,
each slot follows the structure of its own STS-3 group.

The structure of every group is sampled once per frame, when the input word of
row 3, column 0, word 0 arrives. The decisions of that frame and the SPE marks
from H3 on use it. The marks ``conc``, ``conc_member`` and ``path`` and the
server fail switch to it later, at position 0 (section 6.3), so that a group's
server fail is always read under the structure that collected it. A slot that
changes between head and member is cleared before its H2 of that frame is
interpreted: a new head starts in LOP and a new member in LOPC, with every
counter at 0 and the window cleared. The offset and the persistent indicator
are kept. A change of the group size alone does not clear a slot.

5.1 Channel clears
------------------

At every structure sample the unit compares the new structure of each STS-3
group with the one it replaces. The comparison uses the structure in effect,
after the fixed or automatic choice and after an unsupported fixed value has
been reduced to ``CONC_1``. Every STS-3 group whose structure changed gets
exactly one pulse on ``hpi_all_clr_o`` with the fields of the following
table. Groups whose structure did not change get none, and nothing else
posts a clear.

=========  ===============================================================
Field      Value
=========  ===============================================================
``valid``  1 for one cycle per changed STS-3 group
``kind``   ``CLR_STS3``
``slot``   Number ``g`` of the STS-3 group, which is its head slot
``group``  0
=========  ===============================================================

At most one clear leaves per cycle, in increasing order of ``g``. The first
leaves 2 cycles after the cycle in which the sampling word enters the unit
and the last ``G + 1`` cycles after it. Every clear of a frame therefore
leaves before the first H3 of that frame leaves the unit and before the
marks ``conc``, ``conc_member`` and ``path`` switch at position 0. When an
STS-12c forms from four STS-3 groups, for example, the four groups each get
one clear. A consumer applies the clear to every record of the STS-3 group
(its slots ``g``, ``g+G`` and ``g+2G`` and the path records keyed by them).

6 SPE position marks
====================

6.1 Pointer frame
-----------------

Payload positions are numbered 0 to 782 from row 3, column 3 through row 8 and
on through rows 0 to 2 of the next frame. The positions of one such span form
the pointer frame that follows the H3 of its frame, so rows 0 to 2 of frame
``f`` belong to pointer frame ``f-1``. The offset for a slot is the accepted
offset of its group head after the decision at H2 of that frame (members use
the head's). The increment, decrement and NDF events of the head apply to all
slots of the group.

Every payload position and, in a decrement frame, the H3 byte (position -1)
has the SPE index ``i = (pos - offset) mod 783``. An SPE byte has SPE row
``i div 87`` and STS-1 column ``i mod 87``. The byte at position 0 is
positive stuff in an increment frame and carries no SPE. H3 carries SPE data
only in a decrement frame.

6.2 Marks
---------

The marks of each byte are given in the following table. A mark not listed
for a byte is 0.

==================  ===============================================================
Mark                Set on
==================  ===============================================================
``spe``             SPE bytes (section 6.1)
``hoj1``            SPE byte of the head (or STS-1) with ``i = 0``
``hopoh``           SPE bytes of the head with STS-1 column 0
``poh_row``         SPE row of a ``hopoh`` byte (0 for J1 to 8 for N1), else 0
``fstuff``          STS-1: SPE bytes with STS-1 column 29 or 58 (SPE columns 30 and
                    59 when the POH column is column 1). STS-Nc: SPE bytes with
                    STS-1 column 0 in the fixed stuff ranks of section 3.2
``h3_data``         H3 of every slot of the group in a decrement frame
``pj_stuff``        Position 0 of every slot of the group in an increment frame
``ptr_inc``         H3 of the head (or STS-1) in an increment frame
``ptr_dec``         H3 of the head (or STS-1) in a decrement frame
``ptr_ndf``         H3 of the head (or STS-1) in a frame whose pointer was
                    accepted as ``NDF_enable``
``ptr_state``       The slot's own state, on every byte
``conc``            Structure of the slot's STS-3 group, on every byte
``conc_member``     Rank is not 0, on every byte
``path``            Path index of section 3.3, on every byte
``ho_srv_fail``     Section 7, on every byte
==================  ===============================================================

Note that a decrement from offset 0 puts the J1 in H3 and a second J1 at
position 782 of the same pointer frame.

6.3 When marks change
---------------------

The marks change at the bytes given in the following table, counted in the
slot's own bytes. Between those points they hold.

=======================================  ================================================
Mark                                     First byte with the new value
=======================================  ================================================
``ptr_state``                            H3 of the deciding frame
SPE marks and the justification events   H3 of the deciding frame
``conc``, ``conc_member``, ``path``      Position 0 (row 3, column 3)
``ho_srv_fail``                          Position 0 (row 3, column 3)
=======================================  ================================================

After reset the SPE marks are defined from the first H3 of each slot on. The
other marks hold their reset values (section 10) until they first change.

7 Server fail
=============

``ho_srv_fail`` of a byte is the OR of the input mark and the server fail of
the slot's group for the current pointer frame. A group fails in a pointer
frame when any of its slots, after its decision in that frame, is in AIS, LOP,
AISC or LOPC, or, in SONET mode, received ``AIS_ind`` in that frame. An STS-1
slot is a group of one. A member in LOPC therefore puts AIS downstream on
every slot of its group. Every slot fails in a frame held for LOS or LOF
(section 7.1).

7.1 Loss of signal and loss of frame
------------------------------------

A signal with no frame carries no pointer, so the machines are held while
the framer reports LOS or LOF. The unit takes ``los`` and ``lof`` from
``frm_hpi_sts_i`` in the cycle in which the structure sampling word (row 3,
column 0, word 0) enters the unit. That word left the framer 4 cycles
earlier, the latency of the section and line monitor. When either bit is set
the frame is held, and every H2 decision of that frame is replaced as
follows:

* a head goes to AIS and a member to AISC, with every counter at 0 and the
  window cleared,
* the offset, the candidate offset and the persistent concatenation
  indicator are kept, so automatic mode keeps its structure and posts no
  clear,
* no increment, decrement or NDF event is made, and the SPE marks continue
  from the kept offset,
* the slot fails for that pointer frame, so ``ho_srv_fail`` is set on every
  byte from position 0 of the held frame to position 0 of the next frame.

This is the state a machine reaches when the section layer replaces a lost
signal by all-ones, as the standards require, but without the three frames
of ``AIS_ind``. The first frame whose sample finds both bits clear is
interpreted normally from that state. A head therefore returns to NORM on
its first ``NDF_enable`` or its third equal ``new_point``, goes to LOP after
8 ``inv_point``, and in SONET mode to LOP when the window expires. A member
returns to CONC on its first ``conc_ind``. ``ho_srv_fail`` follows the
states as in section 7, so it stays set until the group is back in NORM and
CONC. OOF alone holds nothing, because the framer keeps its alignment during
OOF and the pointers stay readable unless the frame has moved. The interrupt
change bits record the entry to AIS like any other.

8 Timing
========

The latency from ``soh_hpi_word_i`` to ``hpi_lpi_word_o`` is 5 cycles for every
word, valid or not. The unit works with a valid word in every cycle.

A decision at H2 needs the slot's H1, so H1 is stored when it passes and used
``STS_NUM/4`` valid words later. The start of the pointer frame that the
decision gives is written into the slot's own entry, and for a head also into
a head table, 4 cycles after the H2 was in stage 1. The H3 of the slot reads
its own entry in stage 1, and the H3 of a member reads the head table in stage
2. The head of an STS-192c (or STS-48c in the 48-slot build, STS-12c in the
12-slot build) has its members in all four lanes, and every member starts its
pointer frame from the head's new offset.

A lane of the 12-slot build carries 3 slots, so an H3 can follow its H2 by 3
valid words and reach stage 1 or 2 before the start is written. In that build
the write is forwarded to an H3 in stage 1 or stage 2 of the same slot, and to
a member of any lane that reads the head table in the cycle of the head's
write. The larger builds have at least 6 valid words between H2 and H3, so
they are built without the forward. The server fail of a group is
collected from the H2 decisions into a table that is sampled when row 3,
column 3, word 0 arrives, ``STS_NUM/4 + 1`` valid words after the last H2.
The decision for an H2 that arrives in cycle ``c`` reads ``cfg_glob_i.sdh`` in
cycle ``c + 3``.

9 Registers
===========

9.1 Access
----------

Addresses are word offsets in the unit's window. A request is answered with
``ack`` exactly 2 cycles after the first cycle in which ``req`` is seen high,
with ``rdata`` for a read and ``err`` set for an unmapped address. Writes to
read-only addresses are ignored and acknowledged without ``err``. Every
writable field sits in byte 0, so a write takes effect only with ``wstrb``
bit 0 set. A CTRL write applies to every H2 that arrives from the first cycle
of its request on. A CONC write joins the structure sample of every row 3,
column 0, word 0 that arrives after its ``ack`` cycle. During reset no request
is answered.

9.2 Map
-------

The registers and tables are listed in the following table.

==================  ========  ======  =====  ===============================================
Offset              Name      Access  Reset  Fields
==================  ========  ======  =====  ===============================================
0x000               CTRL      RW      0      bit 0 VOTE (0 majority, 1 eight of ten)
0x001               IRQ_CHG   W1C     0      bit 0 LOP change, bit 1 AIS change
0x002               IRQ_MASK  RW      0      mask bits for IRQ_CHG
0x003               STATUS    RO      -      bit 0 any slot in LOP or LOPC, bit 1 any slot
                                             in AIS or AISC
0x040 + g           CONC      RW      0      bits 2:0 fixed structure (``fzo_conc_e``),
                                             bit 3 FIXED (1 fixed, 0 automatic), one
                                             register per STS-3 group ``g`` < ``G``
0x1000 + p          SLOT      RO      -      record of slot ``p`` < ``STS_NUM`` (9.3)
==================  ========  ======  =====  ===============================================

9.3 Slot record
---------------

The fields of a SLOT word are listed in the following table.

=======  ==========  ==========================================================
Bits     Field       Meaning
=======  ==========  ==========================================================
9:0      OFFSET      Offset held by the machine (head or STS-1). Reset 0
12:10    STATE       State (``fzo_ptr_state_e``) coded 0 INIT, 1 NORM, 2 AIS, 3 LOP,
                     4 CONC, 5 AISC and 6 LOPC. Reset LOP
15:13    CONC        Structure used by the decisions (``fzo_conc_e``, section 5)
16       MEMBER      Slot is a member
17       CI          Persistent concatenation indicator
18       FAIL        Server fail of the slot's group in the current pointer frame
=======  ==========  ==========================================================

9.4 Interrupt
-------------

IRQ_CHG bit 0 is set whenever any slot enters or leaves the pair LOP and
LOPC, and bit 1 whenever any slot enters or leaves the pair AIS and AISC. A
move within a pair sets neither. A change in the cycle of a clear is kept.
``irq_o`` is the OR of the change bits with IRQ_MASK.

10 Reset
========

A reset clears every record to state LOP (head role), offset 0, every counter
0, indicator clear, structure ``CONC_1`` and server fail set. It clears every
register to its reset value, so every STS-3 group returns to automatic mode.
A head leaves LOP only through three equal new pointers or three
``AIS_ind``. The first word after reset is processed normally, and a host
request in the first cycle after reset is answered like any other. The state
``PTR_INIT`` is never used by this unit.

11 Verification
===============

The unit testbench (``dv/unit/hpi``) drives frames built by its own frame
builder and checks every mark of every output byte, the pass-through of the
data and of the other units' marks, the latency and the SLOT table against a
bench model written from this specification. Directed expectations written
into each scenario check the model itself at the key frames. The tests cover
both builds, both vote modes with one and two bit errors (and three in 8 of 10
mode), NDF in and out of range, eight invalid pointers and eight NDF to LOP,
three AIS to AIS and recovery, alternating AIS and normal pointers in both
modes, STS-3c, STS-12c, STS-48c and STS-192c groups in fixed and automatic
mode, a lost concatenation indicator on one member of an STS-48c, every pointer
justifying every four frames at full input rate, random traffic, core resets in
mid-traffic and the register map.

The model also predicts the channel clears of every frame from the structure
it samples, and the bench checks, at the first H3 of each frame, that every
STS-3 group received exactly the predicted number of clears (0 or 1) with
the fields of section 5.1. This check runs in every test. The tests added
for clears and for LOS and LOF are listed in the following table.

=======================  ======  ==============================================================
Test                     Build   Content
=======================  ======  ==============================================================
``hpi_restruct_auto``    192     Automatic mode, mixed groups, then one STS-192c, then 192
                                 STS-1s, with the clears of each change
``hpi_restruct_fixed``   192     The same changes written to the CONC registers
``hpi_restruct_sts48``   48      Automatic mode changes in the 48-slot build
``hpi_sigfail_sonet``    48      LOF for three frames, LOS for one, LOS and LOF together, with
                                 random bytes in the pointer positions of the held frames and
                                 moved pointers after each, machines in AIS while held and
                                 back in NORM and CONC afterwards, no clear
``hpi_sigfail_sdh``      48      The same in SDH mode
``hpi_random_hold``      48      Random traffic with one frame in ten held by LOS or LOF
=======================  ======  ==============================================================

The 12-slot build, whose H3 reaches the lane before its pointer-frame start
is written (section 8), is run by the tests in the following table. Each
fails without the start forward.

=========================  ======  ============================================================
Test                       Frames  Content
=========================  ======  ============================================================
``hpi_ndf_sts12``          16      NDF in and out of range on STS-1s
``hpi_just_sts12``         12      Every pointer justifying every four frames, up to two bit
                                   errors a pointer, majority vote
``hpi_random_sts12``       200     Random traffic, the incoming server-fail mark on 1 % of bytes
``hpi_conc_12c_sts12``     16      One fixed STS-12c spanning all four lanes, justifying
``hpi_conc_auto_sts12``    16      The same STS-12c found in automatic mode
=========================  ======  ============================================================

The offset rule is proved for one slot with SymbiYosys (``dv/formal/hpi``,
``abc pdr``, unbounded): the accepted offset changes only by an increment or
decrement that the selected vote accepts, to the received offset of an
``NDF_enable``, or to the offset of three equal consecutive NDF-disabled
in-range pointers. The same property runs as a concurrent assertion on every
slot in simulation (``dv/chk/fzo_rx_hpi_chk.sv``).
The harness instances the same classifier and machine as the lanes
(``rtl/common/fzo_ptr_class.sv`` and ``rtl/common/fzo_ptr_fsm.sv``, with
``CONC_EN`` set), which the low-order pointer interpreter shares without the
member states.
