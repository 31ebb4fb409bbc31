====================================================
Defect correlator and performance monitor (fzo_dcpm)
====================================================

1 Function
==========

The defect correlator collects the event records of the section and line
monitor and of both path monitors. It keeps the defect vector of the
regenerator section (RS), the multiplex section (MS) and every high-order
path, turns the defects into consequent actions (AIS-P towards the elastic
store, AIS of tributaries and TU-3s towards the low-order path monitor),
derives signal fail (SF) and signal degrade (SD) for the protection
controller, latches every change for the interrupt tree, counts one-second
performance data and keeps the RDI, ERDI and REI that the transmit
generators send back (section 11).

The defect tables are held in flops and the one-second counts in count tables
(``fzo_cnt_table``, described in the common blocks specification, section 8),
split by lane. Every table entry is written by exactly one record port, so
the unit takes one record per port in every cycle and never stalls or drops a
record. The provisioning of a path (PT or NIM, the AIS choices and ERDI)
arrives in every record, and the unit keeps no provisioning register of its
own.

Each tributary keeps its defect vector, status, change bits, detector
states, AIS action, defect class and REI tag in a tributary defect table in
RAM (section 3.4). Copies of the action and back-reporting fields are held
in small macro-built RAMs read by the two lookups (section 4.4), and the
one-second counts and defect seconds are in count tables (section 8). The
per-channel arrays that stay in flops are listed with their reasons in
section 3.5.

SONET or SDH rules follow the ``sdh`` bit of the global configuration. The
rules follow the "Regenerator Section", "Multiplex Section", "Administrative
Unit" and both "Path" sections of the SDH/SONET comparison table.

The unit is built from the files listed in the following table.

==========================  ==================================================
File                        Contents
==========================  ==================================================
``fzo_dcpm.sv``             Top of the unit, degradation wiring, interrupt summary
``fzo_dcpm_win.sv``         Host window, registers, count holding copies
``fzo_dcpm_line.sv``        RS and MS defects, line actions, SF and SD
``fzo_dcpm_path.sv``        Path defect table, actions, SF and SD, changes
``fzo_dcpm_prot.sv``        Protection change events
``fzo_dcpm_pm.sv``          One-second count tables and dDEG sweep
``fzo_dcpm_ber.sv``         SONET dEXC and dDEG window detectors
``fzo_dcpm_degm.sv``        SDH dDEG from one-second counts
``fzo_dcpm_back.sv``        Line and path REI counts, back-reporting lookups
``fzo_dcpm_trib.sv``        Tributary actions, lookups, timers, host access
``fzo_dcpm_trib_lane.sv``   Tributary defect table of one lane
``fzo_dcpm_trib_back.sv``   Tributary action and back-reporting RAMs of a lane
``fzo_dcpm_trib_find.sv``   Lowest tributary with a masked change
``fzo_dcpm_pkg.sv``         Window rules and persistence steps, shared
==========================  ==================================================

2 Ports
=======

The ports are listed in the following table. Every port is synchronous to
``clk``.

==========================  ===  ======================  =================================================
Port                        Dir  Type                    Description
==========================  ===  ======================  =================================================
``clk``                     in   logic                   Core clock
``rst_n``                   in   logic                   Active-low asynchronous core reset
``cfg_glob_i``              in   ``fzo_cfg_glob_t``      Only ``sdh`` is used (0 SONET, 1 SDH)
``tick_i``                  in   ``fzo_tick_t``          ``sys_frame`` ages paths, ``sec`` swaps the banks
``hpi_all_clr_i``           in   ``fzo_clr_t``           Channel clears of the high-order pointer unit
``lpi_all_clr_i``           in   ``fzo_clr_t``           Channel clears of the low-order pointer unit
``soh_dcpm_event_i``        in   ``fzo_event_t``         RS and MS records
``hpm_dcpm_event_i``        in   ``fzo_event_t [4]``     Path records, one port per lane
``lpm_dcpm_event_i``        in   ``fzo_event_t [4]``     Tributary records, one port per lane
``dcpm_es_ais_o``           out  logic [191:0]           AIS-P action per slot
``lpm_dcpm_ais_trib_i``     in   ``fzo_trib_t [4]``      Tributary AIS lookup, one per lane
``dcpm_lpm_ais_o``          out  logic [3:0]             Tributary AIS action, section 4.4
``dcpm_lpm_tu3_ais_o``      out  logic [191:0]           AIS-P action of path ``p`` for a TU-3
``dcpm_tx_line_rei_o``      out  logic [10:0]            Pending REI-L count, section 11
``dcpm_tx_line_rdi_o``      out  logic                   RDI-L level
``tx_dcpm_line_take_i``     in   logic                   REI-L field sent, clears the count
``tx_dcpm_line_rei_max_i``  in   logic [10:0]            Largest REI-L count of the field
``tx_dcpm_path_req_i``      in   ``fzo_back_req_t [4]``  Path back-reporting lookup per lane
``dcpm_tx_path_rsp_o``      out  ``fzo_back_rsp_t [4]``  Answer, ``BACK_LAT`` cycles later
``tx_dcpm_trib_req_i``      in   ``fzo_back_req_t [4]``  Tributary back-reporting lookup
``dcpm_tx_trib_rsp_o``      out  ``fzo_back_rsp_t [4]``  Answer, ``BACK_LAT`` cycles later
``dcpm_prot_o``             out  ``fzo_prot_t``          SF and SD change events
``dcpm_line_sf_o``          out  logic                   MS signal fail, level
``dcpm_line_sd_o``          out  logic                   MS signal degrade, level
``win_req_i``               in   ``fzo_win_req_t``       Host window request
``win_rsp_o``               out  ``fzo_win_rsp_t``       Host window response
``init_busy_o``             out  logic                   Count tables sweeping after reset (section 10)
``irq_o``                   out  logic                   Interrupt, level
==========================  ===  ======================  =================================================

3 Records
=========

3.1 Acceptance
--------------

A record is accepted when ``valid`` is set and its port, layer and channel
match a row of the following table. Every other record is ignored. Each
accepted record is applied in the cycle after it was on the input, so the
worst burst (a record on every path port and on the section port in every
cycle) loses nothing. Two records never write one table entry in the same
cycle, because a path lives in exactly one lane.

========================  =============  ===============================================
Port                      ``layer``      ``chan``
========================  =============  ===============================================
``soh_dcpm_event_i``      ``LAYER_RS``   0
``soh_dcpm_event_i``      ``LAYER_MS``   0
``hpm_dcpm_event_i[l]``   ``LAYER_HP``   Below ``P = STS_NUM * 4 / 3``, and ``chan mod 4``
                                         equal to ``l``
``lpm_dcpm_event_i[l]``   ``LAYER_LP``   Below ``T = STS_NUM * 28``, and the slot
                                         ``chan div 28`` with ``slot mod 4`` equal to ``l``
========================  =============  ===============================================

The path numbering is that of the event layers in the interface
specification. Record ``p < STS_NUM`` is the path of slot ``p`` and record
``STS_NUM + g`` the concatenated path whose head is slot ``g``. Both forms have
their lane in ``chan mod 4``, because ``STS_NUM`` is a multiple of 4. A
tributary lives in the lane of its slot, at entry ``(slot div 4) * 28 +
(chan mod 28)`` of that lane's tributary table, so every lane holds ``T / 4``
tributaries.

An accepted record replaces the stored defect vector of its channel. The path
table keeps bits 0 to 13 of the vector (``DEF_HP_AIS`` to ``DEF_HP_INIT``), the
RS entry bits 0 to 4 and the MS entry bits 0 to 2. A path record also replaces
the stored provisioning (``prov``) of its path, which the actions of sections
4 and 5 use. A record marked ``scrub`` is handled as any other.

3.2 Path presence
-----------------

A path record is only sent while the path exists in the received structure,
so a slot that becomes a member of a concatenated group stops reporting and
its last vector would stay. Every path therefore carries a ``present`` flag
and an age count of 0 to 3. An accepted record sets ``present`` and clears the
age in the cycle in which it is applied. A ``tick_i.sys_frame`` pulse
increments the age of every path that has no record applied in that cycle,
but only while the stored RS vector shows neither LOS nor LOF. A pulse that
finds the age at 3 clears ``present`` and the stored defect vector, and the
defects cleared in this way set their change bits. A path is therefore dropped after four system frame pulses
without a record in a live line. After reset no path is present.

A path that is not present gives no AIS-P, no SF or SD and no defect second.

The ageing stays although the path monitor's scrub sends every path of the
structure at least once per frame, so it never drops a live path. A channel
clear and the last records of the old structure can cross in the path
monitor's pipeline, and a record of a path that has just left the structure
can then arrive after its clear and make it present again. No record follows
for such a path, so the ageing drops it four frames later. The ageing also
covers a path monitor without the scrub, whose records stop under LOS, and
that is why it is frozen while the RS vector shows LOS or LOF.

The path table (defect vector, provisioning, presence, age, status and
change bits of ``P`` paths) is held in flops, for the reasons given in
section 3.5.

3.3 Channel clears
------------------

A clear on ``hpi_all_clr_i`` or ``lpi_all_clr_i`` returns the paths of the
following table to their initial state. Both ports may carry a clear in the
same cycle. ``G`` is ``STS_NUM / 3``.

==================  ========================  ================================================
Port                ``kind``                  Paths cleared
==================  ========================  ================================================
``hpi_all_clr_i``   ``CLR_STS3``, slot ``g``  ``g``, ``g + G`` and ``g + 2 G`` (the own paths of
                                              the group's slots) and ``STS_NUM + g``, for
                                              ``g < G``
``lpi_all_clr_i``   ``CLR_TUG3``, slot ``s``  ``s`` (the slot's own path), for ``s < STS_NUM``
``lpi_all_clr_i``   ``CLR_VTG``               None
==================  ========================  ================================================

The same clears return the tributaries of the following table to their
initial state, with the same timing and the same rule for a record that
meets its clear.

==================  ================================  ============================================
Port                ``kind``                          Tributaries cleared
==================  ================================  ============================================
``hpi_all_clr_i``   ``CLR_STS3``, slot ``g``          Every tributary of slots ``g``, ``g + G`` and
                                                      ``g + 2 G``, for ``g < G``
``lpi_all_clr_i``   ``CLR_TUG3``, slot ``s``          ``s * 28`` to ``s * 28 + 27``, for
                                                      ``s < STS_NUM``
``lpi_all_clr_i``   ``CLR_VTG``, slot ``s``, group    ``s * 28 + 4 k`` to ``s * 28 + 4 k + 3``,
                    ``k``                             for ``s < STS_NUM`` and ``k < 7``
==================  ================================  ============================================

A clear on the inputs in cycle *n* is applied in cycle *n* + 1, as a record is.
It clears ``present``, the defect vector, the age and the stored provisioning,
and restarts the path's SONET window detectors and its SDH dDEG count. The
path then gives no AIS-P, SF, SD or defect second until its next record. The
defects cleared set their change bits, and an SF or SD that falls is sent on
``dcpm_prot_o``. The counts and defect seconds of the running second are
kept, because they describe the signal before the clear. A record of a
cleared path on the inputs in the same cycle as the clear is dropped, because
it can still belong to the old structure. A record one cycle later is
accepted.

3.4 Tributary defect table
--------------------------

Every lane holds the defect state of its ``T / 4`` tributaries in one
one-read, one-write RAM (``fzo_ram_1r1w``), at the lane entry of section 3.1.
One read-modify-write is started in every cycle. A record takes the cycle in
which it leaves the intake register, a host access to TRIB_STATUS or
TRIB_CHANGE takes a cycle without a record, and a sweep takes a cycle
without either, in one cycle of four. The entry is read in the cycle of the
start (stage 0) and updated in two stages. Stage 1 applies the pending
clear, the second close, the block close (window sum) and the record.
Stage 2 judges the closed windows and derives SF, SD, the status, the change
bits and the protection event, and writes the word back. Each stage holds at
most about two 16-bit adder delays.

Stage 1 owns every field of the word except the detector states, the status
bits, the change bits and the values last sent, which stage 2 owns. Visits of
one entry in consecutive cycles are resolved without a stall by two bypasses.
A visit in stage 1 takes the stage-1 fields from the stage-2 register when
the visit ahead of it in stage 2 is of the same entry, and that visit's
stage-2 fields from the word written by it one cycle later. Otherwise the
word written in the previous cycle replaces the RAM data when it is of the
same entry, because the RAM returns the old word for a read in the cycle of
the write. Every lane therefore takes a record in every cycle, and the 1,344
records of one lane at four a cycle (all tributaries of a full line with
equal V pointers) are applied without a stall. ``make synth UNIT=fzo_dcpm
STS_NUM=192`` gives a worst setup slack of +72 ps at the slow corner and a
worst hold slack of +18 ps at the fast corner at 384 MHz, with the lookup
RAMs of section 4.4 in packed macros. The worst path runs from the read
data of the report RAM to the write data of the take-tag RAMs. The table is
sized in the following table.

=====================  ==================  ====================
Item                   48-slot build       Default build
=====================  ==================  ====================
Entries per lane       336                 1,344
Bits per entry         128                 128
RAM per lane           43,008 bits         172,032 bits
ASAP7 tiles per lane   6 of 128 x 64       22 of 128 x 64
Flops per lane         2 x 336             2 x 1,344
=====================  ==================  ====================

An entry holds the defect vector (``DEF_LP_AIS`` to ``DEF_LP_INIT``), the
provisioning and tributary type (``lo_type``) of the last record,
``present``, the status and change bits of section 7.1, the values last sent
on ``dcpm_prot_o``, the RFI state, the near-end count and dDEG state of the
running second, the two window detectors of section 6.1, and the AIS
action, class and REI tag of section 4.4.

Two per-entry bits per lane stay in flops, because an operation reads or
writes many entries of them in one cycle. A clear sets the pending clear bit
of 4, 28 or 84 entries at once, and the interrupt search of section 7.2
reads every leaf bit in every cycle. Every other per-tributary field is
read and written one entry at a time and is held in RAM.

A visit applies, in this order: a pending clear, the close of a second that
has ended since the entry's last visit (section 6.2, RFI of section 11.2 and
age expiry), the close of a window block that has ended (section 6.1), the
record, and then derives SF, SD, the status and the change bits. A record on
the input in cycle *n* is in the table from cycle *n* + 3. A record accepted
by section 3.1 sets ``present``, replaces the defect vector, the
provisioning, the tributary type and the action fields and adds to the
running counts. While the tables sweep after reset, records are not
applied.

A channel clear sets the pending bits of every tributary it hits (section
3.3) in the cycle after it is on the input, and the next visit of each entry
returns it to its initial state before anything else. A record in the same
cycle as the clear of its tributary is dropped. The defect vector, the
provisioning, ``present``, the RFI state and the detector states are
cleared, and the change bits of every status bit that was set are set. The
near-end count of the running second and the values last sent are kept.

The sweep visits every entry of a lane in turn, so every entry is visited
at least once in ``T`` cycles plus the cycles taken by records and host
accesses of the lane (5,376 and 1,344 cycles in the two builds without
records). The sweep applies pending clears, closes seconds and blocks,
takes a change of ``sdh`` or of IRQ_MASK_LP into the status and the leaf
bit, and sends protection events (section 5). Seconds and blocks are
numbered by one parity bit each, so a visit per second and per block is
needed, and both are far longer than the sweep period.

A tributary that stops sending records is dropped as a path is. A second
that ends without a record of a present tributary, while the stored RS
vector shows neither LOS nor LOF at its close, clears ``present``, the
defect vector and RFI, and the change bits of the defects cleared are set.
The low-order path monitor sends a record of every live tributary in every
multiframe, so a live tributary is never dropped. The AIS action, class and
pending REI of section 4.4 are not aged, because a tributary outside the
structure has no bytes to replace and no back-reporting lookup.

3.5 Flop arrays
---------------

A per-channel array is held in RAM, one word per channel, unless an
operation reads or writes many of its entries in one cycle. The arrays
that stay in flops are listed in the following table with that operation.
The bit counts are for the default build (``P / 4`` = 64 paths and
``T / 4`` = 1,344 tributaries per lane).

=========================  =============  ===========  =============================================
Array                      Bits a         Bits a lane  Reason
                           channel
=========================  =============  ===========  =============================================
Path table                 53 (54 for a   3,408        Every ``tick_i.sys_frame`` pulse ages every
                           group path)                 path (section 3.2), and the AIS-P, SF and SD
                                                       of every path are read as whole vectors by
                                                       the elastic store output (section 4.5) and
                                                       the protection scan (section 5)
Path window detectors      48             3,072        The end of a block closes the block of every
                                                       path in one cycle (section 6.1)
Path SDH dDEG              5              320          dDEG of every path is read as a vector by
                                                       the path table
Path REI counts            4              256          A clear sets up to four counts in one cycle
                                                       (section 11.1)
Tributary pending clear    1              1,344        A clear marks 4, 28 or 84 entries of a lane in
                                                       one cycle (section 3.3)
Tributary leaf             1              1,344        The interrupt search reads every leaf bit in
                                                       every cycle (section 7.2)
TU-3 flags and outputs     4 a slot       192          Read as vectors by ``dcpm_lpm_tu3_ais_o`` and
                                                       by the path back-reporting class (section 4.3)
=========================  =============  ===========  =============================================

The tributary arrays and the TU-3 flags come to 2,880 bits a lane (720 in
the 48-slot build), within the 4,096 bits that a lane may hold in flops. The
path arrays add about 7,000 bits a lane. They are not moved to RAM, because the ageing and
the block ends would then need a sweep of every path per frame and the
vector outputs a copy in flops.

4 Consequent actions
====================

4.1 Line AIS
------------

The line AIS action is set while the stored RS vector shows LOS, LOF, or TIM
together with ``DEF_RS_TIM_AIS``, or the stored MS vector shows AIS-L. It
gives AIS-P on every slot.

4.2 Path AIS-P
--------------

The AIS-P action of a present path is the OR of the defects in the following
table that are enabled for it. The provisioning of the path's last record
(``fzo_prov_t``) selects path termination (PT) or non-intrusive monitor
(``nim``), and chooses for TIM, UNEQ and PLM (``tim_ais``, ``uneq_ais``,
``plm_ais``) the default of the standard (``AIS_MODE_DEFAULT`` or
``AIS_MODE_DEFAULT_ALT``), never (``AIS_MODE_NEVER``) or always
(``AIS_MODE_ALWAYS``), for a PT path only. A record with ``prov`` zero gives a
PT path with the defaults. The SONET entries marked "?" in the comparison
table are off by default.

=======================  ============  ==============  =====
Defect                   SDH default   SONET default   NIM
=======================  ============  ==============  =====
AIS, LOP, SRV, INIT      on            on              on
TIM                      on            off             off
UNEQ                     on            off             off
PLM                      on            on              off
=======================  ============  ==============  =====

LOP-C is reported by the path monitor as LOP, and the loss of concatenation
of a member reaches the group path as SRV, so both give AIS-P.

4.3 Low-order outputs
---------------------

``dcpm_lpm_tu3_ais_o[p]`` is the OR of the AIS-P action of path ``p``
(section 4.2) and the TU-3 AIS action of member slot ``p``, for
``p < STS_NUM``. The low-order path monitor uses it while path ``p`` is the
VC-3 of a TU-3. Bits ``STS_NUM`` to 191 are 0. A record or a clear on the
input in cycle *n* shows in cycle *n* + 3.

The pointer defects of a TU-3 are low-order defects. They arrive once per
frame in an LP record of tributary ``28 * p`` with ``lo_type`` ``TRIB_TU3``
and ``DEF_LP_LOP`` or ``DEF_LP_AIS``. Such a record is a tributary record
like any other (status, change bits, interrupt leaf, defect seconds, SF and
SD events), and it also sets the TU-3 AIS action of slot ``p`` to its AIS
action (section 4.4) and the TU-3 server flag of slot ``p`` when its class
is the server class. A clear of the slot (``CLR_TUG3`` of ``p``, or
``CLR_STS3`` of its group) returns both to 0, and a clear wins over a record
of the same cycle. The server flag gives path ``p`` the server class of
section 11.2, so a terminated VC-3 sends RDI in its G1 while its TU-3
pointer is lost or in AIS. The two flags and their output register are
4 x ``STS_NUM`` flops.

``dcpm_lpm_ais_o[l]`` answers the lookup of tributary
``lpm_dcpm_ais_trib_i[l]`` exactly ``BACK_LAT`` (2) cycles later with the
AIS action stored for it (section 4.4). A lookup of a tributary that is not
below ``T`` or not in lane ``l`` answers 0. A record or a clear on the input
in cycle *m* acts on a lookup made in cycle *m* + 1 or later. A tributary
with AIS is therefore replaced within a few cycles of its record, far
inside the 500 us (SONET) and 1 ms (SDH) allowed for low-order paths. The
lookup answers 0 while the tables sweep after reset.

4.4 Tributary table
-------------------

Every tributary entry holds an AIS action, a defect class and a pending REI
bit, all 0 after reset and after a clear. An accepted record replaces the
AIS action and the defect class, and adds to the pending REI as section 11
gives. The AIS action is set as for a path (section 4.2), from the record's
``DEF_LP_*`` bits and ``prov`` and the ``sdh`` bit of the cycle in which
the record is applied, with ``DEF_LP_AIS``, ``DEF_LP_LOP``, ``DEF_LP_SRV``
and ``DEF_LP_INIT`` in the first row. LOM of the high-order path reaches a
tributary as SRV. The class is that of the table in section 11.2. A change
of ``sdh`` acts on a tributary at its next record.

The AIS action, the class and the REI tag live in the defect table word of
section 3.4, and stage 1 of every visit writes them, with the RFI level of
section 11.2, to the lookup RAMs of the lane (``fzo_ram_1r1w``, ``T / 4``
entries each). The AIS RAM (1 bit) is read by the AIS lookup and the
back-reporting RAM (class, RFI level and REI tag, 4 bits) by the
back-reporting lookup, one cycle after the request, and the answer is
formed from the RAM data in the cycle after the read. A write in the cycle
of the read is kept in a register and replaces the RAM data. An entry with a
pending clear, and every entry while the tables sweep after reset, answers
as a cleared entry (no AIS, no REI, RDI or RFI, ERDI code ``001``). Every
lane takes one record, one AIS lookup and one back-reporting
lookup in every cycle.

The pending REI is the difference of two tags, so that each has a single
writer. The defect table sets its REI tag to the inverse of the take tag to
raise the REI, and a clear sets it equal to the take tag. A take that finds
the REI pending copies the REI tag into the take tag. The take tag is held
in two RAMs written by the take, one read by the back-reporting lookup and
one by stage 0 of the defect table. The defect table uses the take of the
cycle of its read (from a register) and of stage 1 (directly), and the
lookup uses the take of the cycle before (from a register), so an REI
raised in the cycle of a take is kept for the next take.

The four lookup RAMs of a lane each need a read port of their own, and
their writers differ (stage 1 writes the AIS and back-reporting RAMs, the
take writes both take-tag RAMs), so no two can share a word. They are built
from macros in every build (``fzo_ram_1r1w`` with ``FORCE_MACRO``), although
each is below 4,096 bits, because in flops they would take a lane of the
default build to 9 x 1,344 bits. The wrapper packs several entries into one
macro word and writes one entry through the bit write mask, so every RAM
takes one tile, as given in the following table.

=====================  ===========  ==================  ====================
RAM                    Entry bits   48-slot build       Default build
=====================  ===========  ==================  ====================
AIS                    1            16 a word, 32 x 46  32 a word, 64 x 64
Back-reporting         4            8 a word, 64 x 64   16 a word, 128 x 64
Take tag, lookup       1            16 a word, 32 x 46  32 a word, 64 x 64
Take tag, defect       1            16 a word, 32 x 46  32 a word, 64 x 64
table
=====================  ===========  ==================  ====================

The macros hold no reset value, and the sweep after reset writes every
entry (section 10).

4.5 Elastic store output
------------------------

``dcpm_es_ais_o[s]`` is the OR of the line AIS action and the AIS-P action of
one path, chosen as in the following table.

==============================  =============================================
Slot                            Path
==============================  =============================================
``s < STS_NUM / 3``, path       ``STS_NUM + s``, the concatenated path whose
``STS_NUM + s`` present         head is slot ``s``
Every other ``s < STS_NUM``     ``s``, the slot's own path
==============================  =============================================

Bits ``STS_NUM`` to 191 are 0.

In a group the own path of the head carries the VC-3 of a TU-3 in TUG-3 0 of
an AU-4 (high-order path monitor specification, section 4.1), whose action
is the TU-3 AIS of section 4.3 alone. The elastic store reads
the bit of a group's head only, so the bit of a member slot, which can carry
the action of the VC-3 in TUG-3 1 or 2, has no effect. A group record that
arrives after the clear of its group (section 3.2) selects the group path for
the head until the record ages out.

A record or a clear on the input in cycle *n* shows on ``dcpm_es_ais_o`` in
cycle *n* + 4, and a change of ``cfg_glob_i.sdh`` two cycles after it. The elastic store
samples the head's bit once per frame, so the action reaches the outgoing
frame well within 125 us (SONET) and 250 us (SDH).

5 Signal fail and signal degrade
================================

SF of a channel is the OR of the conditions of the following table. dEXC of
the MS channel and of a path (SONET only, section 6) adds to SF. SD of the MS
channel and of a path is its dDEG. The RS channel has no dEXC or dDEG, and its
SD stays 0. A path that is not present has SF and SD 0.

=================  ===================================================================
Channel            SF set by
=================  ===================================================================
RS                 LOS, LOF
MS                 LOS, LOF, TIM with ``DEF_RS_TIM_AIS``, AIS-L
Path, both modes   Line AIS action, AIS, LOP, SRV, INIT
Path, SDH PT       Also UNEQ, TIM, PLM
Path, SDH NIM      Also UNEQ, TIM, VC-AIS
Path, SONET PT     Also PLM
Path, SONET NIM    Also UNEQ, PDI
Tributary          As a path of the same standard and mode, without the line AIS
                   action and PDI
=================  ===================================================================

``dcpm_line_sf_o`` and ``dcpm_line_sd_o`` are the MS SF and SD. A record on
the input in cycle *n* changes them in cycle *n* + 3.

A change of SF or SD leaves on ``dcpm_prot_o``. A scan visits one channel a
cycle in the order RS (``chan`` 0), MS (``chan`` 0), then path 0 to ``P - 1``,
and wraps, so every channel is visited once every ``P + 2`` cycles. When the
visited channel's SF or SD differs from the value last sent for it, an event
with ``valid`` set, its ``layer``, ``chan`` and current ``sf`` and ``sd``
leaves in the next cycle, and that value becomes the value last sent. A burst
of changes therefore leaves at one event a cycle, and no change is lost. An
event carries the state at its sending, so a change that is undone before
its channel is visited sends nothing. An SF or SD change is sent at most
``P + 4`` cycles after it was stored. After reset every value last sent is 0.

A tributary sends its SF and SD (``layer`` ``LAYER_LP``, ``chan`` the
tributary number) from a visit of the defect table that finds them
different from the values last sent. Lane ``l`` may send in a cycle whose
number modulo 4 is ``l`` when the scan has no path event in that cycle, and
its sweep starts two cycles before, so a sweep visit can always send what
it finds unless a path event takes the cycle. The event leaves in the cycle
after stage 2 of the visit. A tributary change is therefore sent at the first granted
visit after it, within one sweep period (section 3.4) when no path event
meets the grant.

6 Degradation
=============

6.1 SONET dEXC and dDEG
-----------------------

With ``sdh`` = 0 the MS channel (B2) and every path (B3) run two window
detectors, one for dEXC and one for dDEG. Each has its own exponent *x*,
taken from BER_MS or BER_HP (section 9.1). Values below 3 count as 3 and
values above 9 as 9.

A detector counts the near-end BIP violations of its channel (``bip_err``
while ``bip_valid`` is set) in blocks of ``B`` system frames, where a frame is
a ``tick_i.sys_frame`` pulse. The block count ``C`` saturates at 1023. The
pulse that closes a block updates the window sum ``S`` to ``S - floor(S/8) +
C`` and starts a new count. A record on the input in the cycle before the
pulse, or later, counts in the new block. ``S`` then decides the defect: it
is declared when ``S`` is at least ``SET`` and cleared when ``S`` is below
``CLR``, and otherwise kept. The defect bit of the status word changes three
cycles after the pulse. All channels of a layer share the block timer, which
starts at reset. The detectors of a path with ERDI count violations too,
although its one-second counts take errored blocks (section 8.1).

``S`` settles near eight block counts, so ``B`` is chosen to make it about 64
at a bit error ratio of 10^-x. The expected count uses the BIP-8 violation
probability (1 - (1 - 2r)^m)/2 per parity bit at ratio r, with m = 783 bits
per B3 parity bit (one STS-1 SPE) and m = 801 per B2 parity bit, 8 parity
bits per STS-1. ``SET`` is half and ``CLR`` a quarter of the settled sum, and
at least 32 and 16, so a ratio of 10^-x declares and a ratio of 10^-(x+1)
clears. A concatenated path uses the B3 rules. The rules are given in the
following table as ``B`` / ``SET`` / ``CLR``.

=  =================  ================  ===============  ===============  ===============
x  B3                 B2, 12 slots      B2, 24 slots     B2, 48 slots     B2, 192 slots
=  =================  ================  ===============  ===============  ===============
3  3 / 37 / 18        1 / 153 / 76      1 / 306 / 153    1 / 613 / 306    1 / 2454 / 1227
4  14 / 32 / 16       1 / 32 / 16       1 / 56 / 28      1 / 113 / 56     1 / 454 / 227
5  129 / 32 / 16      10 / 32 / 16      5 / 32 / 16      3 / 36 / 18      1 / 48 / 24
6  1278 / 32 / 16     104 / 32 / 16     52 / 32 / 16     26 / 32 / 16     7 / 34 / 17
7  12772 / 32 / 16    1040 / 32 / 16    520 / 32 / 16    260 / 32 / 16    65 / 32 / 16
8  127715 / 32 / 16   10404 / 32 / 16   5202 / 32 / 16   2601 / 32 / 16   650 / 32 / 16
9  1277140 / 32 / 16  104037 / 32 / 16  52018 / 32 / 16  26009 / 32 / 16  6502 / 32 / 16
=  =================  ================  ===============  ===============  ===============

The detectors also run with ``sdh`` = 1, but their results are used only with
``sdh`` = 0. A change of *x* applies from the next block end and keeps ``S``.

Every tributary runs the same two detectors on its V5 BIP-2 violations (0
to 2 a VC, also with ERDI), with the rules of the following table for *x*
from BER_LP. The block length is chosen as for B3, from 2 parity bits per
multiframe of four frames, and rounded to whole multiframes. Each tributary size has its own rules and its
own block timers, shared by the tributaries of that size: a VT1.5 (TU-11)
has 416 bits per BIP-2 parity bit, a VT2 (TU-12) 560 and a VT6 (TU-2)
1,712. The size is the ``lo_type`` of the tributary's last record. A TU-3
has no V5, its VC-3 B3 is counted by the path of its slot, and it takes the
VT1.5 timers. A record that changes the stored size starts an empty block
on the timers of the new size. BIP-2 over 1,712 bits is near saturation at
10^-3, where the sum at 10^-4 still settles near 18, so the VT6 rule for
x = 3 clears below 24. The block count of a tributary saturates at 511 and
its sum is kept in 12 bits, so the word of section 3.4 fits two 64-bit tile
columns. A count above 511 only arises far above the declaring ratio, where
it changes nothing but the time the sum takes to fall below CLR after the
errors stop. A block is closed for an entry at its first visit
after the block end, so dEXC and dDEG change at most one sweep period after
the end. A record on the input in the cycle of the ``tick_i.sys_frame``
pulse or later counts in the new block.

===  ====================  ====================  ====================
x    VT1.5 B / SET / CLR   VT2 B / SET / CLR     VT6 B / SET / CLR
===  ====================  ====================  ====================
3    56 / 32 / 16          48 / 32 / 16          32 / 32 / 24
4    400 / 32 / 16         300 / 32 / 16         112 / 32 / 16
5    3864 / 32 / 16        2872 / 32 / 16        952 / 32 / 16
6    38476 / 32 / 16       28588 / 32 / 16       9360 / 32 / 16
7    384632 / 32 / 16      285732 / 32 / 16      93472 / 32 / 16
8    3846168 / 32 / 16     2857160 / 32 / 16     934596 / 32 / 16
9    38461552 / 32 / 16    28571444 / 32 / 16    9345812 / 32 / 16
===  ====================  ====================  ====================

6.2 SDH dDEG
------------

With ``sdh`` = 1 the MS channel and every path evaluate each completed
second. A second is bad when its near-end errored blocks (the NE counter of
section 8.1) reach DEGTHR. dDEG is declared after DEGM consecutive bad
seconds and cleared after DEGM consecutive good seconds. DEGTHR and DEGM come
from DEG_MS and DEG_HP. DEGM values below 2 count as 2 and above 10 as 10.
There is no dEXC in SDH mode.

The MS result is taken at the swap and shows in the status word four cycles
after ``tick_i.sec``. The path results are taken by a sweep that reads the
four lane count tables one entry a cycle, starting two cycles after
``tick_i.sec``. A path's dDEG shows at most ``P / 4 + 4`` cycles after the
tick, plus one cycle for every host counter read in that time, because a
host read takes the bank port first.

Every tributary evaluates its seconds with DEGTHR and DEGM from DEG_LP.
Its near-end errored blocks are kept in the defect table as in the NE
counter, and a second is closed at the first visit of the entry after the
swap, so a tributary's dDEG shows at most one sweep period after the tick.
A record on the input in the cycle of ``tick_i.sec`` or before counts in the
second that ends.

7 Interrupts
============

7.1 Change bits
---------------

Every channel has a status word and a change word. A change bit is set
whenever its status bit changes, and is cleared by a write of 1 to it. A
record on the input in cycle *n* sets the change bits of its defect bits in
cycle *n* + 2, and a clear whose request is taken in cycle *t* acts in cycle
*t* + 2. A change in the cycle of the clear keeps the bit set. The status and
change bits are listed in the following table.

====  ==================================  ================================
Bit   Path                                RS and MS
====  ==================================  ================================
13:0  Defect vector bits 0 to 13          RS defect bits 4:0, MS bits 2:0
14    SF                                  SF
15    SD                                  SD
16    dEXC                                dEXC (MS only)
17    dDEG                                dDEG (MS only)
====  ==================================  ================================

A change bit counts in the interrupt tree when its bit in the mask of the
layer (IRQ_MASK_RS, IRQ_MASK_MS, IRQ_MASK_HP, IRQ_MASK_LP) is set. A
tributary has the bits of a path, from its ``DEF_LP_*`` vector. Its change
bits are set at a visit of the defect table (section 3.4), and a record on
the input in cycle *n* sets them in cycle *n* + 2.

7.2 Tree
--------

Leaf word ``g`` holds bit ``i`` for path ``32 g + i``, set while that path has
a masked change bit. IRQ_SUMMARY holds bit 0 for the RS channel, bit 1 for
the MS channel and bit ``8 + g`` for a non-zero leaf word ``g`` (8 leaf words
in the default build, 2 in the 48-slot build). ``irq_o`` is set while
IRQ_SUMMARY is not zero. A change bit set in cycle *n* shows in the leaf
word in cycle *n* + 1, in IRQ_SUMMARY in cycle *n* + 2 and on ``irq_o`` in
cycle *n* + 3. Clearing works the same way.

Software finds a source with the reads of the following table.

=====  =========================  ==============================================
Read   Register                   Result
=====  =========================  ==============================================
1      Global IRQ_SUMMARY         Bit 8 shows this unit
2      IRQ_SUMMARY (000h)         RS, MS, the leaf word ``g`` of a path, or bit
                                  2 for a tributary
3      IRQ_LEAF ``g``             Path ``p = 32 g + i`` (skipped for RS and MS)
3      TRIB_NEXT (01Bh)           Tributary ``t``, the lowest with a masked change
4      PATH_CHANGE ``p``          Changed bits, then written back to clear
4      TRIB_CHANGE ``t``          Changed bits, then written back to clear
=====  =========================  ==============================================

Every tributary has one leaf bit, set while its change word has a bit
enabled in IRQ_MASK_LP. The leaf bit is rewritten at every visit of the
entry, so a change of IRQ_MASK_LP reaches every leaf within one sweep
period. TRIB_NEXT holds in bit 31 the OR of all leaf bits and in bits 12:0
the lowest tributary number whose leaf bit is set, found by a three-stage
priority tree. IRQ_SUMMARY bit 2 is bit 31 of TRIB_NEXT. A change bit set
in cycle *n* shows in TRIB_NEXT in cycle *n* + 4, in IRQ_SUMMARY in cycle
*n* + 5 and on ``irq_o`` in cycle *n* + 6, and a write to TRIB_CHANGE is
seen by any access taken after its acknowledge. Software that has cleared
one tributary reads TRIB_NEXT again for the next, so every tributary source
costs four reads.

8 One-second counts
===================

8.1 Counters
------------

The counters of a channel are listed in the following table. Errored block
and BIP counts take the record's ``bip_err`` while ``bip_valid`` is set, and
far-end counts its ``rei`` while ``rei_valid`` is set. With ``sdh`` = 1, and
in SONET mode for a path or tributary record with ``erdi_en`` set in its
``prov``, a record adds one errored block when the count is not zero.
Otherwise it adds the count. Counters are 16 bits and saturate.

==========  ===============================================================
Counter     Content
==========  ===============================================================
NE          Near-end errored blocks or BIP violations
FE          Far-end errored blocks or REI violations, MS, path and tributary
PJI         Path and tributary, the sum of ``pj_inc`` (PPJC-Det)
PJD         Path and tributary, the sum of ``pj_dec`` (NPJC-Det)
NDS         Near-end defect second, one bit
FDS         Far-end defect second, one bit
OFS         RS only, second with OOF or LOF (OFS, SEFS), one bit
==========  ===============================================================

The defect-second conditions are given in the following table.

=============  ====================================================  ===========================
Channel        NDS                                                   FDS
=============  ====================================================  ===========================
RS             LOS, LOF, and TIM in SDH                              none
MS             LOS, LOF, TIM with ``DEF_RS_TIM_AIS``, AIS-L          RDI-L
Path, SONET    Line AIS action, AIS, LOP, SRV                        RDI, RDIS, RDIC
Path, SDH      Also UNEQ and TIM, and VC-AIS when NIM                RDI, RDIS, RDIC
Tributary,     AIS, LOP, SRV                                         RDI, RDIS, RDIC
SONET
Tributary,     Also UNEQ and TIM, and VC-AIS when NIM                RDI, RDIS, RDIC
SDH
=============  ====================================================  ===========================

RS and MS defect seconds are taken from the records, which arrive in every
frame. Path defect seconds are taken by a sweep that visits one path a cycle
in the order 0 to ``P - 1``, and so one lane table in every fourth cycle,
so a path under LOS still counts them while it sends no record. A visit
counts when the stored vector meets the condition, or when an accepted
record did since the previous visit, so a defect shorter than the sweep
period is counted too. The visit of path ``p`` counts in the second during
which it is made, at most ``P`` cycles after the defect.

Tributary counts and defect seconds are taken from every accepted tributary
record, a scrub record included. The low-order path monitor sends a record
of every tributary in every multiframe, also under AIS, LOP and LOM, so no
sweep is needed.

8.2 Second boundary
-------------------

Every counter is held in a count table, which swaps in the cycle after
``tick_i.sec``. A record on the input in the cycle of ``tick_i.sec`` or before
counts in the second that ends. A PM0 read whose request is taken in the
cycle of ``tick_i.sec`` or before returns the second before the one that
ends, and a read taken later returns the second that has just ended. The
count tables used are listed in the following table.

==================  =====  ============  ===========================================
Table               Lanes  Entries each  Counters
==================  =====  ============  ===========================================
Path counts         4      ``P / 4``     NE, FE, PJI, PJD, 16 bits each
Path defect         4      ``P / 4``     NDS, FDS, one bit each
seconds
Line counts         1      2             NE, FE, 16 bits each (entry 0 RS, 1 MS)
Line defect         1      2             NDS, FDS, OFS, one bit each
seconds
Tributary counts    4      ``T / 4``     NE, FE, PJI, PJD, 16 bits each
Tributary defect    4      ``T / 4``     NDS, FDS, one bit each
seconds
==================  =====  ============  ===========================================

The tributary tables keep one entry a word of the 128 by 64 register file.
The 66-bit word of the counts cannot share a 64-bit macro word, and the 4-bit
word of the defect seconds is not packed through the write mask, because a
count table reads, adds and writes back its entries in a pipeline with its
own proof (common blocks specification, section 8) that a packed word would
change.

Path ``p`` lives in lane ``p mod 4`` at entry ``p div 4``. A count table gives
every entry without an increment in a second a zero for it only when the
second leaves each lane ``P / 4`` cycles without an increment (common blocks
specification, section 8.3). The records of one frame take at most a few
hundred cycles, so any second of the internal timing or of ``pm_1s`` longer
than a frame meets the rule. A tributary lives at the lane entry given in
section 3.1, and the tributary records of one multiframe leave far more than
``T / 4`` idle cycles in each lane.

9 Host window
=============

9.1 Map
-------

The unit's window is selected by PADDR[23:20] = 8. Registers and tables are
listed in the following table as word offsets. Any other offset answers with
``err`` set and has no effect. Writes to read-only words are ignored without
error. Byte strobes are ignored.

==========================  ===========  ======  ==================================
Offset                      Name         Access  Content
==========================  ===========  ======  ==================================
000h                        IRQ_SUMMARY  RO      Section 7.2
001h                        IRQ_MASK_RS  RW      Bits 17:0, reset 0
002h                        IRQ_MASK_MS  RW      Bits 17:0, reset 0
003h                        IRQ_MASK_HP  RW      Bits 17:0, reset 0
004h                        RS_STATUS    RO      Bits 17:0 of section 7.1
005h                        MS_STATUS    RO      Bits 17:0, bit 18 line AIS action
006h                        RS_CHANGE    W1C     Change bits of the RS channel
007h                        MS_CHANGE    W1C     Change bits of the MS channel
008h                        BER_MS       RW      dEXC x in 3:0, dDEG x in 7:4, reset 63h
009h                        BER_HP       RW      As BER_MS for every path
00Ah                        DEG_MS       RW      DEGTHR in 15:0, DEGM in 19:16, reset 70960h
00Bh                        DEG_HP       RW      As DEG_MS for every path
010h + ``g``                IRQ_LEAF     RO      Leaf word ``g``
018h                        IRQ_MASK_LP  RW      Bits 17:0, reset 0
019h                        BER_LP       RW      As BER_MS for every tributary
01Ah                        DEG_LP       RW      DEGTHR in 15:0, DEGM in 19:16, reset 70258h
01Bh                        TRIB_NEXT    RO      Section 7.2
020h                        RS_PM0       RO      NE in bits 15:0
021h                        RS_PM1       RO      NDS bit 0, OFS bit 2
024h                        MS_PM0       RO      NE in bits 15:0, FE in bits 31:16
025h                        MS_PM1       RO      NDS bit 0, FDS bit 1
1000h + ``p``               PATH_STATUS  RO      Section 9.2
1400h + ``p``               PATH_CHANGE  W1C     Change bits of path ``p``
2000h + 4 ``p``             PATH_PM0     RO      NE in bits 15:0, FE in bits 31:16
2000h + 4 ``p`` + 1         PATH_PM1     RO      PJI in bits 15:0, PJD in bits 31:16
2000h + 4 ``p`` + 2         PATH_PM2     RO      NDS bit 0, FDS bit 1
8000h + ``t``               TRIB_STATUS  RO      Section 9.2
C000h + ``t``               TRIB_CHANGE  W1C     Change bits of tributary ``t``
20000h + 4 ``t``            TRIB_PM0     RO      NE in bits 15:0, FE in bits 31:16
20000h + 4 ``t`` + 1        TRIB_PM1     RO      PJI in bits 15:0, PJD in bits 31:16
20000h + 4 ``t`` + 2        TRIB_PM2     RO      NDS bit 0, FDS bit 1
==========================  ===========  ======  ==================================

``p`` runs from 0 to ``P - 1`` and ``g`` from 0 to ``P / 32 - 1``. A read of
RS_PM0, MS_PM0 or PATH_PM0 takes every counter of the channel in one cycle
into a holding copy (one copy for the paths, one for RS and MS), and a read
of PM1 or PM2 returns the copy taken by the latest PM0 read. Software reads
PM0 first, so the words of one channel always belong to one second.
PATH_PM3 (offset 4 ``p`` + 3) reads 0. TRIB_PM0 to TRIB_PM2 of tributary
``t`` below ``T`` work as the path words, with a holding copy of their own,
and TRIB_PM3 reads 0. Unused bits read 0.

9.2 Path status
---------------

PATH_STATUS holds bits 17:0 of section 7.1, the path AIS-P action in bit 18,
``present`` in bit 19 and the stored provisioning in bits 27:20. Bits 31:28
read 0. The provisioning fields are listed in the following table. They are
set by the path's last record and cleared by reset and by a channel clear.
TRIB_STATUS holds the same fields for a tributary, with its RFI level of
section 11.2 in bit 18 in place of the AIS-P action. Its provisioning is not
cleared by an age expiry.

=====  ============  =====================================================
Bits   Field         Meaning
=====  ============  =====================================================
20     ``nim``       0 PT, 1 NIM
22:21  ``tim_ais``   AIS-P on TIM, 0 or 3 default, 1 never, 2 always
24:23  ``uneq_ais``  AIS-P on UNEQ, as ``tim_ais``
26:25  ``plm_ais``   AIS-P on PLM, as ``tim_ais``
27     ``erdi_en``   ERDI enabled, errored-block counts in SONET mode
=====  ============  =====================================================

9.3 Path provisioning
---------------------

The path monitor's path configuration is the only register that provisions a
path, and the path monitor copies it into every record it sends. The word
offsets 1800h to 1BFFh, which held a path configuration copy in the
correlator, answer with ``err`` set and have no effect.

9.4 Access timing
-----------------

A request is taken in the first cycle in which ``req`` is high and no request
is being served. ``ack`` is high for exactly one cycle, three cycles after
that first cycle. A write takes effect two cycles after it is taken.

A read of TRIB_STATUS and a read or write of TRIB_CHANGE are served by a
visit of the tributary's defect table entry. The visit starts in the first
cycle from two cycles after the take in which the lane has no record, and
``ack`` follows three cycles after that start, so five cycles after the take
on a quiet lane. The wait is the run of consecutive records on the lane's
port, at most ``T / 4`` cycles in a full run of V3 records (1,349 cycles to
``ack`` in the default build), inside the host block's 4,096-cycle bound. A
write to TRIB_STATUS is ignored and answered three cycles after its take.

9.5 Requests that meet
----------------------

The outcome where a host access and the datapath meet on one resource is
given in the following table.

=====================================  ==============================================
Case                                   Outcome
=====================================  ==============================================
Change bit set in its clear cycle      The bit stays set
Record and age expiry in one cycle     The record wins, the path stays present
PM0 read around ``tick_i.sec``         Section 8.2
Host counter read during the dDEG      The host read goes first, the sweep waits
sweep                                  one cycle
Clear and record of the same path on   The clear wins and the record is dropped
the inputs in one cycle
Clear and age expiry in one cycle      The clear wins
Tributary change bit set in the visit  The bit stays set
that clears it
TRIB_PM0 read around ``tick_i.sec``    As PM0, section 8.2
=====================================  ==============================================

11 Back-reporting
=================

11.1 REI counts
---------------

REI is kept as a pending count per channel. Every received block adds its
error count to the count of its channel, the count saturates at the maximum
of the transmitted field, and a transmitted field sends the count and
clears it. The channels are listed in the following table.

=================  ===============================  =============================  ============================
Channel            Record that adds                 Increment                      Saturates at
=================  ===============================  =============================  ============================
Line (REI-L)       MS record with ``bip_valid``     ``bip_err`` (B2 violations)    ``tx_dcpm_line_rei_max_i``
Path (REI-P)       HP record of a PT path with      ``bip_err`` (B3 violations)    8
                   ``bip_valid``
Tributary (REI-V)  LP record of a PT tributary      1 when ``bip_err`` is not 0    1
                   with ``bip_valid``
=================  ===============================  =============================  ============================

A record of a NIM path or tributary adds nothing. A record dropped by a
clear adds nothing, and a clear sets the count of every channel it hits
to 0. The path counts (4 bits) are flop arrays per lane, and the tributary
counts are the tag pair of section 4.4.

``dcpm_tx_line_rei_o`` shows the line count. A take
(``tx_dcpm_line_take_i`` high in cycle *n*) sends the value shown in cycle
*n*, and the count shown in cycle *n* + 1 holds only what was added in cycle
*n*. An MS record on the input in cycle *m* adds to the count shown from
cycle *m* + 2, so a record of cycle *n* - 1 meets the take and is kept. The
count is set to ``tx_dcpm_line_rei_max_i`` in the cycle after it is found
above it, which also covers a lowered maximum.

A path or tributary lookup on ``tx_dcpm_path_req_i[l]`` or
``tx_dcpm_trib_req_i[l]`` is answered on the response port of its lane
exactly ``BACK_LAT`` (2) cycles after the request. A request in cycle *n*
answers with the count after every record on the inputs up to cycle
*n* - 1. A record of cycle *n* or later is not in that answer. A request
with ``take`` set clears the count it answers with, and a record of cycle
*n* then starts the new count. A request without ``take`` changes nothing.
A path request on lane ``l`` must name a path below ``P`` with ``p mod 4``
equal to ``l``, and a tributary request a tributary of lane ``l`` below
``T``. Any other request is answered with every field 0 and has no effect.

11.2 RDI and ERDI levels
------------------------

RDI and ERDI are raw levels. The transmit generator holds the RDI minimum.
A path that is not present, a NIM path or tributary and a cleared
tributary send no RDI and the ERDI code ``001``. The defects of a PT channel
fall into the classes of the following table, taken from the
consequent-action rows of both "Path" sections of the SDH/SONET comparison
table.

==============  ==============================================  ==========
Class           High-order path or tributary defects            ERDI code
==============  ==============================================  ==========
Server          Line AIS action (paths only), AIS, LOP, SRV,    ``101``
                INIT
Connectivity    UNEQ, TIM                                       ``110``
Payload         PLM                                             ``010``
None            None of the above                               ``001``
==============  ==============================================  ==========

The ERDI code is that of the first class that applies, in the order of the
table. ``rdi`` is set in SDH for the server and connectivity classes, and
in SONET for the server class only. VC-AIS and PDI give no RDI, and ``rfi``
of a path is always 0. ``dcpm_tx_line_rdi_o`` is the line AIS action of
section 4.1.

RFI of a tributary is the failure form of its RDI. A second is bad when a
record in it, or the stored vector at its close, gives ``rdi`` by the rule
above. RFI is declared at the close of the third bad second in a row and
cleared at the close of the tenth second in a row that is not bad, which
gives the 2.5 s declaration and 10 s clearing of a failure to the nearest
second. A clear or an age expiry sets RFI to 0. The answer carries ``rfi``
for every tributary, and the V5 bit 4 that carries it exists only in a
VT1.5 (TU-11). A change of RFI at a visit in cycle *m* is seen by a lookup
made in cycle *m* + 1 or later.

11.3 Timing
-----------

The delays from an input to the back-reporting outputs are given in the
following table. A record acts on a lookup made in the given cycle or
later.

=====================================  ==============================================
Input in cycle *m*                     Seen by
=====================================  ==============================================
RS or MS record                        ``dcpm_tx_line_rdi_o`` from cycle *m* + 4
MS record                              ``dcpm_tx_line_rei_o`` from cycle *m* + 2
HP record or clear, REI                Path lookup in cycle *m* + 1
HP record or clear, RDI and ERDI       Path lookup in cycle *m* + 2
LP record or clear, every field        Tributary lookup in cycle *m* + 1
TU-3 LP record or clear, RDI and ERDI  Path lookup in cycle *m* + 2
=====================================  ==============================================

10 Reset
========

A core reset clears every table, mask, change bit, detector, block timer and
value last sent, and sets BER_MS, BER_HP, DEG_MS and DEG_HP to their reset
values. No path is present and no action is raised until records arrive.
The count tables then sweep their RAMs for ``P / 4`` cycles (16 in the
48-slot build, 64 in the default build), and ``init_busy_o`` is high until
the tributary tables have swept as well.
During the sweep records are applied to the defect tables as usual but add
nothing to the counts, and counter reads return 0. The host block answers
every access with PSLVERR during the sweep. The unit's own window answers
every request after reset like any other.

The tributary count tables and defect tables sweep for ``T / 4`` cycles
after reset (336 in the 48-slot build, 1,344 in the default build), and
``init_busy_o`` stays high until they end, so it is high for ``T / 4``
cycles in all. Until it ends, tributary records are not applied, add
nothing to the counts, the tributary lookups answer as for a cleared
entry and TRIB_PM reads return 0. Every defect table word is written to 0, and the second and block
numbers start at 0, so no word relies on the RAM contents at power-up.

12 Verification
===============

The unit testbench ``dv/unit/dcpm`` drives records directly and compares the
outputs with a model written from this specification. Its tests are listed
in the following table. Each runs in the 48-slot build, and the tests marked
192 also in the default build.

================  ====================================================================
Test              Content
================  ====================================================================
actions (192)     Random defect vectors and provisioning in the records in both standards,
                  AIS-P, SF, status
ais_timing        Record to ``dcpm_es_ais_o`` latency, set and clear
burst (192)       Every port carries a record in every cycle for a frame, ERDI on random
                  paths, AIS against the model every cycle, status and one-second
                  counts afterwards
irq (192)         Change, mask, clear in the change cycle, the search reads
sfsd (192)        LOS and its clearing with every path present, one event a cycle
pm_swap           PM0 reads at offsets 0 to 4 around the tick
aging             Presence after four frame pulses, frozen under LOS
reset             Core reset in mid-traffic, reads in the first cycle after it and after
                  the count-table sweep
regs              Map, reset values, errors, the removed path configuration region
ber (192)         SONET dEXC and dDEG of four paths, two with ERDI, and the MS channel at
                  set ratios
degm              SDH dDEG of two paths and the MS channel
ds                Defect seconds of RS, MS and a path, every path defect in both
                  standards and modes
clear (192)       STS-3 group, TUG-3 and VT group clears, a record meeting its clear,
                  a record after it, SDH dDEG restarted by a clear
back_line         REI-L increments, takes, an increment meeting a take, saturation at
                  255, 1,536 and a lowered maximum, RDI-L timing for every line AIS
                  cause
back_path         Random path records, lookups and clears on every lane in both
                  standards, takes meeting records of the same path, REI-P
                  saturation, RDI and ERDI classes, TU-3 AIS, line AIS as server
trib_actions      Random tributary records, AIS and back-reporting lookups on every
                  lane in both standards, records and lookups of other lanes and out
                  of range, VT group, TUG-3 and STS-3 group clears
trib_pm (192)     Tributary counts and defect seconds of every tributary (every
                  seventh in the default build) after random records in both
                  standards, PM0 reads taken at offsets 0 to 4 around the tick,
                  TRIB_PM3 and the end of the table
trib_full (192)   Four records a cycle for 1,344 cycles in both standards, a lookup
                  with or without take on every lane in every cycle, then every
                  tributary read back and taken and every one-second count read
trib_state (192)  Every tributary at four records a cycle with a status read
                  waiting behind the run, random records and clears, in both
                  standards with and without NIM (in the default build SDH with
                  PT and SONET with random provisioning), then every status and
                  change word (every seventh in the default build), the last SF
                  and SD event of every tributary, and the interrupt walk
trib_seconds      SDH dDEG over twelve seconds around DEGTHR, RFI in each standard
                  over sixteen seconds of AIS, UNEQ and clean seconds with lookups,
                  age expiry
trib_ber          SONET dEXC and dDEG of four VT1.5 tributaries at 10^-3 then 10^-5,
                  status after every block. Two have ERDI and both BIP-2 bits wrong
                  in 3 of 14 VCs, which declares dEXC on violations only, and a
                  second ends after the errors with NE read back
trib_ber_vt2      As trib_ber for VT2 records, the block length computed in the
                  bench from 560 bits per BIP-2 parity bit
trib_ber_vt6      As trib_ber for VT6 records, 1,712 bits per BIP-2 parity bit
trib_tu3 (192)    TU-3 pointer records (LOP, AIS, none, LOP) on one slot of every
                  lane with AIS and back-reporting lookups, status, change bits,
                  SF events, the interrupt walk, defect seconds, TU-3 AIS, RDI and
                  ERDI of the slot's path, and a TUG-3 clear
head_tu3 (192)    An AU-4 with VC-3 records in its head and third slots: VC-3
                  defects and TU-3 pointer AIS give TU-3 AIS only, AU-4 AIS, the
                  head as an STS-1 after an STS-3 group clear, the AU-4 path
                  arriving over a head path in AIS and ageing out, line AIS, the
                  elastic store bits checked in every cycle of each record's latency
================  ====================================================================

The tributary tests compare with a model of sections 3.4, 6, 7 and 11.2
kept in the bench. Every tributary event on ``dcpm_prot_o`` must differ
from the last one of its tributary, and after the idle time of two sweep
periods the last event of every tributary must equal the model's SF and
SD. The interrupt walk starts at ``irq_o``, reads IRQ_SUMMARY, TRIB_NEXT and
TRIB_CHANGE, checks each against the model and writes the change word back,
so every source is reached in four reads.

The back-reporting tests compare every lookup answer and ``dcpm_lpm_ais_o``
in every cycle with a model written from sections 4.4 and 11. The checker
also asserts that REI-L never exceeds the maximum of the cycle before, that
no answer is given without a request and that REI-P and REI-V stay within
their fields.

The checker ``fzo_dcpm_chk`` asserts that every accepted record is in its
table two cycles later unless a clear of its path met it, that every cleared
path is back at its initial state two cycles after the clear, the window
handshake and the protection event range. It also keeps, for every entry of
every tributary table, a copy of the fields that records and clears write,
built from the issue rules of section 3.4, and asserts that every visit is
written back two cycles after its start with every earlier record and clear
of its entry in it. The proof ``dcpm_trib`` of ``make formal`` shows the
same for one entry of a table built for 8 slots (verification plan, section
7.5). Every count table carries its own
checker (common blocks specification, section 8.7). Its shadow model is kept
only for tables of up to 128 entries per lane, so the tributary count tables
are checked against the bench model alone.
