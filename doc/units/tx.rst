=============================
Transmit overhead generator
=============================

The transmit overhead generator is not built yet. Its outputs are held idle
(``line_tx_valid`` low, no add or overhead-add requests). The first two sections
fix the back-reporting rules that the correlator, the generator and the reference
model must share, so that the receive side can be built against them.

1. Back-reported REI
====================

1.1 Pending counts
------------------

REI is kept in the correlator as a pending count per channel. Every received
block adds its error count to the pending count of its channel, and the count
saturates at the maximum of the transmitted field. A transmitted REI field
sends the pending count and clears it, so two blocks that fall into one
transmit period share one field and no error is ever reported twice. The
channels and their increments are given in the following table.

=================  ===============================  =============================  ============================
Channel            Record that adds                 Increment                      Saturates at
=================  ===============================  =============================  ============================
Line (REI-L)       MS record with ``bip_valid``     ``bip_err`` (B2 violations)    ``tx_dcpm_line_rei_max_i``
Path (REI-P)       HP record of a PT path with      ``bip_err`` (B3 violations)    8
                   ``bip_valid``
Tributary (REI-V)  LP record of a PT tributary      1 when ``bip_err`` is not 0    1
                   with ``bip_valid``
=================  ===============================  =============================  ============================

The line increment is the same in both standards and whatever the M0/M1
option, because the transmit side sets ``tx_dcpm_line_rei_max_i`` to the
largest value its field can carry (255 for M1 alone, 1,536 for M0/M1 at
STM-64). A record of a NIM path or tributary adds nothing. A record that is
dropped by a channel clear adds nothing, and a clear sets the pending count
of every channel it hits to 0. After reset every pending count is 0.

1.2 Line count timing
---------------------

``dcpm_tx_line_rei_o`` shows the line count at every cycle. A take
(``tx_dcpm_line_take_i`` high in cycle *n*) sends the value shown in cycle
*n*, and the count shown in cycle *n* + 1 holds only what was added in cycle
*n*. An MS record on the input in cycle *m* adds to the count shown from
cycle *m* + 2, so a record in cycle *n* - 1 meets the take and is kept.
The count never exceeds ``tx_dcpm_line_rei_max_i`` for more than one cycle,
including after that input is lowered.

1.3 Path and tributary lookups
------------------------------

The path and tributary counts are read by a lookup on
``tx_dcpm_path_req_i[l]`` or ``tx_dcpm_trib_req_i[l]``, answered on the
response port of the same lane exactly ``BACK_LAT`` (2) cycles after the
request. A request in cycle *n* answers with the count as it stands after
every record on the inputs up to cycle *n* - 1. A record on the inputs in
cycle *n* or later is not in that answer and is kept. A request with
``take`` set clears the count it answers with, and a record of cycle *n*
then starts the new count. A request without ``take`` changes nothing.

A path request on lane ``l`` must carry a path number ``p`` below
``STS_NUM * 4 / 3`` with ``p mod 4`` equal to ``l``. A tributary request
on lane ``l`` must carry a tributary ``t`` below ``STS_NUM * 28`` whose
slot ``t div 28`` has ``slot mod 4`` equal to ``l``. Any other request is
answered with every field 0 and has no effect.

2. Back-reported RDI, ERDI and RFI
==================================

2.1 Levels
----------

RDI and ERDI are raw levels derived from the stored defect vector of the
channel. The transmit generator holds each RDI for the minimum duration of
section 2.3. A channel that is not present (section 3.2 of the correlator
specification), or a NIM path or tributary, sends no RDI and the ERDI code
``001``. For a PT channel the defects fall into the classes of the
following table, taken from the consequent-action rows of the SDH/SONET
comparison table (sections "Path" and "VC-2/12/11 [VT-6/2/1.5]").

==============  ==============================================  ==========
Class           High-order path or tributary defects            ERDI code
==============  ==============================================  ==========
Server          Line AIS action (paths only), AIS, LOP, SRV,     ``101``
                INIT
Connectivity    UNEQ, TIM                                        ``110``
Payload         PLM                                              ``010``
None            None of the above                                ``001``
==============  ==============================================  ==========

The ERDI code is that of the first class that applies, in the order of the
table. ``rdi`` is set in SDH for the server and connectivity classes and in
SONET for the server class only. LOM of the high-order path reaches the
tributaries as SRV. VC-AIS and PDI give no RDI. RDI-L
(``dcpm_tx_line_rdi_o``) is the line AIS action of the correlator (LOS,
LOF, TIM with ``DEF_RS_TIM_AIS``, or AIS-L). ``rfi`` is 0 in this release.

2.2 Update timing
-----------------

The delays from an input to the back-reporting outputs are given in the
following table. A record acts on a lookup when the request is made in the
given cycle or later.

===================================  ==============================================
Input in cycle *m*                   Seen by
===================================  ==============================================
MS record or RS record               ``dcpm_tx_line_rdi_o`` from cycle *m* + 4
MS record                            ``dcpm_tx_line_rei_o`` from cycle *m* + 2
HP record, REI                       Path request in cycle *m* + 1
HP record or clear, RDI and ERDI     Path request in cycle *m* + 2
LP record or clear, every field      Tributary request in cycle *m* + 1
===================================  ==============================================

2.3 RDI minimum durations
-------------------------

The minimum time for which RDI is sent after a defect that lasted less is
given in the following table. Low-order minimums count transmitted V5 bytes
of the tributary, because a V5 byte leaves only once every four frames.

=====================  ==================  ==================
Layer                  SDH                 SONET
=====================  ==================  ==================
Line (K2 bits 6-8)     1 frame             20 frames
High-order path (G1)   1 frame             20 frames
TU-3 path (G1)         1 frame             20 frames
Low-order path (V5)    1 V5 byte           20 V5 bytes
=====================  ==================  ==================
