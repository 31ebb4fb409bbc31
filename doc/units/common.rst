=====================================================
Common memory, synchronizer and interrupt blocks
=====================================================

1 Function
==========

Every unit keeps its per-channel state in the blocks described here. The lane
memory (``fzo_lane_mem``) holds the records that change once per frame or
multiframe. It is single-port SRAM split into two or three banks, serves one datapath
read and one writeback in every cycle, and gives idle bank cycles to the host
and to the reset initialization sweep. The count table (``fzo_cnt_table``)
holds every per-channel one-second count. The RAM wrappers (``fzo_ram_sp``,
``fzo_ram_1r1w``) keep small arrays in flops and map larger ones to ASAP7
macros. The synchronizer wrappers and the interrupt register complete the
set. Every block runs on ``clk`` alone.

2 Lane memory
=============

2.1 Parameters and ports
------------------------

The parameters are listed in the following table.

==============  =========  =======================================================
Parameter       Default    Meaning
==============  =========  =======================================================
``DEPTH``       64         Record addresses. A multiple of ``2 ** BANK_W``, at least 4
``WIDTH``       32         Bits per record
``INFLIGHT``    16         Read-modify-writes that may be outstanding at once
``INIT_VALUE``  0          Value written to every record by the sweep
``BANKS``       2          Banks, 2 or 3
``FORWARD``     0          Forward of an update in flight to a real read (2.8)
==============  =========  =======================================================

The ports are listed in the following table. ``AW`` is ``$clog2(DEPTH)`` and
``BANK_W`` is ``$clog2(BANKS)``.
Every port is synchronous to ``clk``.

==================  ===  ========  ==========================================================
Port                Dir  Width     Description
==================  ===  ========  ==========================================================
``clk``             in   1         Core clock
``rst_n``           in   1         Active-low asynchronous reset
``rd_valid_i``      in   1         Read request
``rd_rmw_i``        in   1         The read will be followed by a writeback
``rd_scrub_i``      in   1         The read is a scrub pseudo-event
``rd_addr_i``       in   AW        Record address. The low ``BANK_W`` bits select the bank
``rd_ready_o``      out  1         The read is accepted in this cycle
``rd_valid_o``      out  1         Read data valid, one cycle after acceptance
``rd_data_o``       out  WIDTH     Read data. With ``FORWARD`` combinational from ``wb_data_i``
``wb_valid_i``      in   1         Writeback of the oldest outstanding read-modify-write
``wb_addr_i``       in   AW        Writeback address
``wb_data_i``       in   WIDTH     Writeback data
``wb_drop_o``       out  1         The writeback presented in this cycle is discarded
``wb_drop_addr_o``  out  AW        Address of the discarded writeback
``host_req_i``      in   1         Host request, held until ``host_ack_o``
``host_write_i``    in   1         Host write (1) or read (0)
``host_addr_i``     in   AW        Host record address
``host_wdata_i``    in   WIDTH     Host write data
``host_ack_o``      out  1         Host request done, high for exactly one cycle
``host_rdata_o``    out  WIDTH     Host read data, valid with ``host_ack_o``
``init_busy_o``     out  1         Initialization sweep running
==================  ===  ========  ==========================================================

2.2 Reads and writebacks
------------------------

A read is accepted in a cycle in which ``rd_valid_i`` and ``rd_ready_o`` are
both high. Its data appears on ``rd_data_o`` with ``rd_valid_o`` in the next
cycle, so the read latency is one cycle. ``rd_ready_o`` is combinational from
``rd_addr_i``, ``rd_scrub_i``, ``host_req_i`` and ``host_addr_i``. After the
sweep it is high for every read that is not a scrub, so a datapath read is
never refused.

A read with ``rd_rmw_i`` set enters the in-flight queue. Its writeback must be
presented later, in the order of the reads, with the address of the oldest
entry. The writeback is accepted in the cycle in which ``wb_valid_i`` is high,
whatever the bank is doing, and the entry leaves the queue in that cycle. At
most ``INFLIGHT`` entries may be outstanding, counting a read accepted in the
same cycle as a writeback after that writeback.

The data rule is as follows. A read accepted in cycle ``t`` returns the value
of the last write to its address accepted in a cycle ``<= t``. The writes are
the sweep's ``INIT_VALUE``, every writeback that is not dropped, and every
host write, which is accepted in the cycle before its ``host_ack_o``. Writes
of one address are never accepted in the same cycle. With ``FORWARD`` set a
read of a record whose update is in flight returns that update instead
(section 2.8).

2.3 Bank rule
-------------

Record ``a`` lies in bank ``a[BANK_W-1:0]``, at bank address ``a >> BANK_W``.
Every bank is a ``fzo_ram_sp`` of ``DEPTH >> BANK_W`` records. With three
banks the bank field value 3 names no record and must not be presented. The
caller must keep three rules, and all are checked by assertions:

* Real reads accepted in consecutive cycles address different banks.
* Writebacks of real reads presented in consecutive cycles address different
  banks.
* Every address presented lies in an existing bank.

The lane units place records by the word of their slot within the lane. With
an even number of words per column (``STS_NUM/4``), two banks are used and
the bank is bit 0 of the word, which alternates from word to word and across
column boundaries. The 12-slot build has three words per column, and no
choice of two banks alternates from the last word of one column to the first
word of the next, because consecutive event words of a lane can belong to
three STS-1s with unrelated pointers. Its lane units use three banks, and the
bank is the word itself, so consecutive words of a lane always address
different banks. A record address there is the tributary or entry index
followed by the two-bit word.

A pipeline with a fixed writeback latency keeps the second rule whenever it
keeps the first. Scrub reads and their writebacks are exempt from both rules.
The memory admits a scrub only when its bank can absorb it (section 2.5), so
a scrub may share a bank with the real reads and writebacks on either side
of it.

2.4 Writeback buffer and bypass
-------------------------------

Each bank serves one access per cycle, in the following order of priority:
the sweep, the read, the host, the oldest buffered writeback of that bank,
and the writeback presented in this cycle. A writeback that cannot be written
at once waits in its bank's buffer of two entries. Real
traffic under the bank rules holds at most one entry per bank, and each
scrub or host access adds at most one more (section 2.5), so no writeback is
ever refused.

A read compares its address, one cycle after acceptance, with the entries of
its bank's buffer. The younger matching entry replaces the RAM data. A
writeback accepted in the read's own cycle is already in the buffer then, so
the read returns it.

The buffer bounds are given in the following table. The first holds under
the bank rules alone, whatever the traffic and the host do. The second needs
the quiet-cycle assumption of section 2.6, because a bank that is busy in
every cycle cannot write back an entry that a scrub or host access pushed
into its buffer.

=============================================  ======================================================
Bound                                          Value
=============================================  ======================================================
Buffer entries per bank                        2
Writeback presented in cycle ``t`` is in RAM   By the end of cycle ``t+2K+2``, assumption of 2.6 held
=============================================  ======================================================

2.5 In-flight tracking and scrub
--------------------------------

A scrub read must have ``rd_rmw_i`` set. Each in-flight entry holds the
address, whether the read was a scrub, and a cancel flag. Two rules keep a scrub from losing a real update:

* A scrub read is refused (``rd_ready_o`` low) while any in-flight entry holds
  its address. This includes an entry whose writeback is presented in the
  same cycle.
* A real read-modify-write (``rd_rmw_i`` set, ``rd_scrub_i`` clear) accepted
  in cycle ``t`` sets the cancel flag of every in-flight scrub entry of the
  same address. An entry whose writeback is presented in cycle ``t`` is not
  cancelled, because the bypass gives its data to the read.

A writeback whose entry carries the cancel flag is discarded. ``wb_drop_o``
is high in that cycle and ``wb_drop_addr_o`` carries ``wb_addr_i``, so the
unit can send the record through its scrub again. A real read without
``rd_rmw_i`` cancels nothing. The caller must never issue a real read of an
address that has a real (not scrub) read-modify-write in flight, except for
the reads that the forward of section 2.8 serves.

A scrub also costs its bank two cycles, one for the read and one for the
writeback, and during a dense run of events (every valid word a read and a
writeback) the bank has neither to spare. A scrub of bank ``b`` therefore
starts only when its writeback is sure of a buffer entry. It is refused
while any of the following holds:

* the buffer of bank ``b`` is not empty,
* an earlier scrub of bank ``b`` has not yet presented its writeback,
* ``host_req_i`` is high for an address in bank ``b``.

The host port waits while a scrub of its bank is outstanding (section 2.6),
so a scrub and a host access never hold a buffer entry of one bank at the
same time. An admitted scrub keeps at most one entry of its bank occupied
until the bank next has a cycle with no read and no writeback. The next
scrub of that bank waits for it, so scrubs inside a dense run proceed at
the rate at which the run leaves its banks spare cycles, and no writeback
is ever lost.

The outcome where two requests meet on one record is given in the following
table.

=========================================================  ==========================================================
Meeting                                                    Outcome
=========================================================  ==========================================================
Scrub read, real update of the record in flight            Scrub refused, retried by the caller
Scrub read, scrub of the record in flight                  Scrub refused
Real update read, scrub of the record in flight            Scrub writeback dropped and reported, real update kept
Real update read in the cycle of the scrub's writeback     Read returns the scrub's data, both writes kept
Host write, read-modify-write of the record in flight      Host write first, then overwritten by the writeback
Host read, read-modify-write of the record in flight       Returns the value before the update
Host access, writeback of the record buffered or arriving  Host waits until the writeback is in the RAM
Real read, real update of the record writing back in the   Read returns that writeback, which is not written
next cycle (``FORWARD``)                                   if the read has ``rd_rmw_i`` set (section 2.8)
=========================================================  ==========================================================

2.6 Host port
-------------

The host raises ``host_req_i`` with the command and holds it until
``host_ack_o``, including the acknowledge cycle. The lane memory serves the
request in a cycle in which no accepted read uses the host's bank, no
writeback of the same address is buffered or presented, no scrub of the
host's bank is outstanding, and the bank's buffer is empty. Where the bank's
buffer holds exactly one entry, the host is also served in a cycle with
neither an accepted read nor a kept writeback, or in a cycle in which that
entry was queued in the cycle before and no writeback of the host's bank is
kept. Such a fresh entry was pushed aside by a read, and real traffic always
leaves its bank free in the next cycle, so the host delays it once without
adding a second entry. While the request is high, scrubs of its bank are
refused.
``host_ack_o`` follows in the next cycle, with ``host_rdata_o`` for a read.
The host is never served in the cycle of an
acknowledge or the cycle after it, so accesses are at least three cycles
apart. No request is served during the sweep.

The wait is bounded only if the datapath leaves its bank spare cycles. A
bank that is read and written back in alternate cycles has none, and a host
request then waits for the traffic to change. The bound is stated under the
assumption that every window of ``K`` consecutive cycles contains two
consecutive quiet cycles, in which no read is accepted, no writeback is
presented and no scrub is outstanding, and it is given in the following
table. It is counted from the
first cycle of ``host_req_i`` to the cycle of ``host_ack_o``.

===========================================  ==========  ===========================================
Quantity                                     Cycles      Condition
===========================================  ==========  ===========================================
Host request to acknowledge, minimum         1           Bank idle, request after the sweep
Host request to acknowledge, maximum         2K-2        Assumption held from ``K`` cycles before the
                                                         request until the acknowledge, ``K`` >= 4
===========================================  ==========  ===========================================

A datapath whose records are read only on event bytes leaves such quiet
pairs between its bursts. Inside a burst the host waits for the burst to end.

2.7 Initialization sweep and reset
----------------------------------

``rst_n`` clears the in-flight queue, the buffers and any host request in
service. After its release the sweep writes ``INIT_VALUE`` to every bank at
one bank address per cycle, so ``init_busy_o`` is high for exactly
``DEPTH >> BANK_W`` cycles. During the sweep ``rd_ready_o`` is low and no host
request is served. A read or a host request may be presented in the first
cycle after ``init_busy_o`` falls.

2.8 Forward of an update in flight
----------------------------------

In the 12-slot build a lane carries three slots, so a record indexed by
slot, path or TU-3 can be read again three valid words after its last read.
The users read a record in cycle ``t``, use its data from ``t+1`` and present
its writeback in ``t+4``. A second read in ``t+3`` therefore finds the first
update in flight, with its writeback presented in the second read's data
cycle. With ``FORWARD`` set the memory serves such a read. The high-order and
low-order path monitors and the transmit low-order path generator set it
where their lane memory has three banks. The low-order pointer interpreter
reads a record once per frame and leaves it clear. Every unit leaves it
clear at the two-bank sizes, so the shipped builds keep the logic and the
timing of sections 2.2 to 2.7.

A real read accepted in cycle ``t`` is served by the forward when a real
update of the same record is in flight and its writeback is presented in
``t+1``. In ``t+1`` the read returns ``wb_data_i``, which wins over the RAM
and both buffer entries. When the read has ``rd_rmw_i`` set, its own
writeback will carry a newer record, so the superseded writeback is not
written. It is not reported on ``wb_drop_o``, because the unit has nothing
to redo. An update whose writeback is presented in cycle ``t`` itself
reaches the read through the buffer bypass of section 2.4 and is written.

The caller must keep two more rules, both checked by assertions:

* Every real update of the record that is in flight when a real read is
  offered presents its writeback in the read's cycle or the next. A read
  that meets an update due later is not served, and it breaks
  ``rule_real_read_not_in_flight`` as without ``FORWARD``.
* A read that meets an update due in the next cycle is followed by a
  writeback in that cycle (``rule_forward_writeback_next``).

A host read between a superseded writeback and the writeback that replaces
it returns the record as it was before the superseded update. A host write
in that interval is overwritten, as in section 2.5.

The forwarded data passes combinationally from ``wb_data_i`` to
``rd_data_o``, in place of the RAM read, so every field that the next read
uses must be final in the writeback. In both path monitors the writeback is
a register. In the transmit low-order path generator it also takes the
back-reporting answer and the BIP-2 of the byte sent in the writeback cycle.
Those fields (``bip``, ``hold`` and ``code``) pass the next byte's first
stage unchanged, except that ``code`` may replace three bits of a K4 or Z7
byte on its way to a register.

3 RAM wrappers
==============

``fzo_ram_sp`` has one port with ``en_i`` and ``write_i``. ``fzo_ram_1r1w``
has a read port and a write port, and a read of the address written in the
same cycle returns the old data. In both, read data appears in the cycle after
the read and holds until the next read. Contents are not reset.

An array of 4,096 bits or less is built from flops. A larger one is tiled from
one macro type, chosen by a constant function of ``DEPTH`` and ``WIDTH``. The
function picks the macro with the least total cost, where each tile costs its
LEF outline grown by a 2 um placement halo on every side plus 10 um2 for its
share of the read multiplexer and wiring. The tiles are stacked in depth (the
address bits above the macro's own select a row of tiles) and placed side by
side in width, with unused high data bits tied off. The row of the last read
is registered to select the read data. The macros are listed in the following
table with their outlines from the ASAP7 platform.

=======================  ======  =====  ===============  ==============
Macro                    Depth   Width  Outline (um)     Wrapper
=======================  ======  =====  ===============  ==============
``fakeram7_64x21``       64      21     5.51 x 11.20     ``fzo_ram_sp``
``fakeram7_64x25``       64      25     13.11 x 6.00     ``fzo_ram_sp``
``fakeram7_64x28``       64      28     14.63 x 6.00     ``fzo_ram_sp``
``fakeram7_128x64``      128     64     16.72 x 21.60    ``fzo_ram_sp``
``fakeram7_256x32``      256     32     8.36 x 42.00     ``fzo_ram_sp``
``fakeram7_256x34``      256     34     8.93 x 42.00     ``fzo_ram_sp``
``fakeram7_2048x39``     2048    39     20.33 x 166.60   ``fzo_ram_sp``
``fakeram7_64x256``      64      256    33.25 x 46.80    ``fzo_ram_sp``
``fakeram7_256x256``     256     256    33.25 x 84.00    ``fzo_ram_sp``
``fakeregfile_32x46``    32      46     6.08 x 16.80     ``fzo_ram_1r1w``
``fakeregfile_64x64``    64      64     8.36 x 28.00     ``fzo_ram_1r1w``
``fakeregfile_128x64``   128     64     8.36 x 33.60     ``fzo_ram_1r1w``
=======================  ======  =====  ===============  ==============

Some resulting choices are listed in the following table. They are the
sizes run by the wrapper tests.

==================  ===================================  ==================================
Array               ``fzo_ram_sp``                       ``fzo_ram_1r1w``
==================  ===================================  ==================================
700 x 45            6 x ``fakeram7_128x64`` in depth     6 x ``fakeregfile_128x64``
96 x 300            5 x ``fakeram7_128x64`` in width     5 x ``fakeregfile_128x64``
5000 x 39           3 x ``fakeram7_2048x39`` in depth    40 x ``fakeregfile_128x64``
==================  ===================================  ==================================

The ``fakeram7`` macros have one port without a write mask. The register
files have separate read and write clocks, both tied to ``clk``, and a bit
write mask. ``fzo_ram_1r1w`` has a write mask port ``wr_mask_i`` of one bit
per data bit, which defaults to all ones when left unconnected. A write
changes only the bits set in the mask. The flop array takes it as a bit
enable, and a tiled array passes it to ``wmask_in`` of every tile in the
written row. A caller packs several entries into one word by writing the
entry's own field through the mask (elastic store specification, section
4.5), so a write never reads the word back.

``fzo_ram_1r1w`` takes a parameter ``FORCE_MACRO`` (default 0). When it is
set, the array is built from macros at any size, for a copy that needs a
read port of its own but would take a unit past its flop budget. Such an
array may pack ``PACK`` entries into one macro word, a power of two chosen
with the macro for the least total cost and the smaller pack on a tie. Entry
``a`` then lives in word ``a div PACK`` at bit ``(a mod PACK) * WIDTH``, a
write sets its own entry's bits of ``wr_mask_i`` only, and the entry select of the
last read is registered beside the tile row. A read and a write of two
entries of one word in the same cycle leave the read entry unchanged, so the
wrapper keeps its read-during-write rule. The packed sizes run by the wrapper
tests are 1,344 x 1 (32 entries a word, one ``fakeregfile_64x64``) and
336 x 4 (8 entries a word, one ``fakeregfile_64x64``). The simulation models in ``rtl/asap7`` follow
the library: read data is registered, holds while the macro is not read, and
contents start unknown. They are read by simulation only, through the file
list ``rtl/asap7/fzo_asap7_models.f``, because synthesis takes the macros from
the platform.

4 Synchronizers
===============

The synchronizer wrappers are listed in the following table.

==================  ========================================  ==========================================
Module              Crossing                                  Rule
==================  ========================================  ==========================================
``fzo_sync``        Level signal into ``clk`` through         Bits cross independently. A multi-bit
                    ``STAGES`` flops (default 2)              value must be Gray coded or held stable
                                                              until it has been sampled
``fzo_rst_sync``    Reset, asserted at once and released      One per clock domain
                    after ``STAGES`` edges of ``clk``
==================  ========================================  ==========================================

5 Interrupt register
====================

``fzo_irq_reg`` latches a change bit on every edge of its level input. A write
with ``clear_i`` clears the bits set in ``clear_mask_i``. A change in the same
cycle as its clear stays set, so no edge is lost. ``irq_o`` is the OR of the
change bits under the mask. Level history, change bits and mask reset to zero,
so a level input that is high when reset ends sets its change bit in the first
cycle.

6 Proofs and checks
===================

Every lane memory instance carries the bound checker ``fzo_lane_mem_chk``
when its file is compiled, and its concurrent assertions then run in every
simulation. The checker keeps a shadow copy of every record and a mirror of
the in-flight queue. Its caller rules and guarantees are listed in the
following table.

==================================  ======================================================================
Assertion                           Meaning
==================================  ======================================================================
``rule_no_read_in_sweep``           No read is offered while ``init_busy_o`` is high
``rule_read_banks_alternate``       A real read offered after an accepted real read uses another bank
``rule_writeback_banks_alternate``  Writebacks of real reads in consecutive cycles use different banks
``rule_read_bank_exists``           A read address lies in an existing bank
``rule_writeback_bank_exists``      A writeback address lies in an existing bank
``rule_host_bank_exists``           A host address lies in an existing bank
``rule_writeback_has_read``         A writeback has an in-flight read
``rule_writeback_in_order``         A writeback carries the address of the oldest in-flight read
``rule_inflight_limit``             No read-modify-write beyond ``INFLIGHT`` outstanding
``rule_scrub_is_rmw``               A scrub read has ``rd_rmw_i`` set
``rule_real_read_not_in_flight``    No real read of a record with a real update in flight. With
                                    ``FORWARD`` only one that writes back later than the next cycle
``rule_forward_writeback_next``     With ``FORWARD`` a writeback follows a real read that met an update
                                    due in the next cycle
``rule_host_held``                  The host request and command hold until the acknowledge
``check_sweep_length``              ``init_busy_o`` is high for exactly ``DEPTH >> BANK_W`` cycles
``check_real_ready``                ``rd_ready_o`` is high for every real read after the sweep
``check_scrub_not_in_flight``       No scrub is accepted while its record is in flight
``check_read_valid``                ``rd_valid_o`` follows every accepted read by one cycle
``check_read_data``                 Read data obeys the data rule of section 2.2 and the forward
                                    of 2.8, against a shadow copy that skips superseded writebacks
``check_read_newest``               With ``FORWARD`` read data is the newest write of the record,
                                    superseded writebacks included (simulation only)
``check_host_data``                 Host read data obeys the data rule
``check_host_ack_held``             An acknowledge answers a request raised in an earlier cycle
``check_host_ack_single``           The acknowledge lasts exactly one cycle
``check_host_not_in_sweep``         No acknowledge during the sweep
``check_host_fire_spacing``         No host access in the acknowledge cycle or the one after it
``check_drop_only_killed``          A writeback is dropped exactly when its scrub was cancelled
``check_drop_addr``                 ``wb_drop_addr_o`` equals ``wb_addr_i`` on a drop
``check_buffer_overflow``           No writeback enters a full bank buffer
``check_flight_count``              The in-flight count matches the mirror
``check_flight_queue``              The in-flight queue matches the mirror entry by entry
``check_drain_bound``               Every buffered writeback is in the RAM within the bound of 2.4
``check_host_wait_bound``           The host wait bound of 2.6, while its assumption holds
==================================  ======================================================================

The same checker is proved with SymbiYosys at ``DEPTH = 8``, ``WIDTH = 4``
and ``INFLIGHT = 4``. With ``FORMAL`` defined the caller rules become
assumptions, the inputs are otherwise free, and resets may occur at any
time after the first cycle. Scrubs may be offered in any cycle on any bank,
so every dense run of events, with scrubs and host accesses in its idle
cycles, is one of the traces covered. ``make formal`` runs every proof
through ``scripts/formal.sh`` and fails on any failed, errored or undecided
one. The three-bank proof keeps ``DEPTH = 8``, so each of its banks holds
two records and the bank field value 3 is excluded by the caller rules. The
proofs are listed in the following table.

========================  ======  ==================================  ==========================
Proof file                ``K``   Properties                          Engine and depth
========================  ======  ==================================  ==========================
``lane_mem.sby``          4       Every ``check_*`` of the table      abc pdr, unbounded
``lane_mem_k6.sby``       6       Every ``check_*`` of the table      abc pdr, unbounded
``lane_mem_three.sby``    4       Every ``check_*`` of the table,     abc pdr, unbounded
                                  ``BANKS = 3``
``lane_mem_dense.sby``    -       Scrub and host progress in a dense  smtbmc bitwuzla, bounded,
                                  run (below), and two covers         70 cycles from reset
``lane_mem_forward.sby``  4       Every ``check_*`` of the table but  abc pdr, unbounded
                                  ``check_read_newest``, three banks
                                  and ``FORWARD`` set
``lane_mem_repeat.sby``   -       A read returns the newest update    smtbmc bitwuzla, bounded,
                                  under the 12-slot rotation (below)  28 cycles from reset, and a
                                                                      cover run of depth 16
========================  ======  ==================================  ==========================

The dense-run harness (``fzo_lane_mem_dense_formal.sv``) drives a read and
a writeback of the next bank in every valid word, with a fixed writeback
latency of 4 cycles as in the path monitor. Every idle cycle offers a scrub
of a walking record address, which moves on only when the scrub is
admitted, and host requests are free. The harness assumes that within every
10 cycles an idle cycle follows a word of each bank, and that the records
the scrub and the host wait for are not read meanwhile. It checks that,
with no host request, a scrub is admitted within 30 cycles, and that a host
request is acknowledged within 30 cycles. Both properties depend on the
stream the harness builds, so they are not part of the bound checker. An
idle pattern that always follows a word of the same bank leaves a scrub of
that bank waiting for the run to end, which the first assumption excludes.
The safety properties of the dense run come from the two unbounded proofs.

The rotation harness (``fzo_lane_mem_repeat_formal.sv``) builds the traffic
of a 12-slot lane around a three-bank memory with ``FORWARD`` set. Valid
words walk the three banks in turn, and a word with an event reads record
``{row, word}`` with two free rows, so one record can be read in every third
cycle. The update stages have the path monitors' latency (data one cycle
after the read, writeback four cycles after it), and every real update
either counts the record up or clears it to zero. Idle cycles may offer a
scrub of any record, which writes the record back unchanged, and host reads
of any record are free. A model outside the memory applies every real
update in read order, and the proof asserts that each real or scrub read
returns the model's record (``check_read_newest``), so a read returns the
newest update whether it comes from the RAM, the buffer or the forward. The
cover run reaches a read whose record's writeback is presented in its data
cycle. The caller rules of the bound checker are not assumed there, because
the harness builds its stream to keep them. The property is proved to 28
cycles from reset, in which one record can be read about eight times. An
unbounded run with abc pdr was still open at its budget, with four-bit and
with two-bit records, so the unbounded guarantee of the forward comes from
``lane_mem_forward``, whose checker shadow follows the same rule.

The results on this machine, which was shared with other jobs, are given
in the following table. Process time is the solver's own time.

========================  ==================================  ==============  ==============
Proof                     Result                              Process time    Wall time
========================  ==================================  ==============  ==============
``lane_mem``              Pass, every property unbounded      4 min           14 min
``lane_mem_k6``           Pass, every property unbounded      13 min          32 min
``lane_mem_three``        Pass, every property unbounded      2.3 min         6.6 min
``lane_mem_dense`` bmc    Pass to 70 cycles                   1.5 min         3.6 min
``lane_mem_dense`` cover  Both covers reached in 10 cycles    1 s             3 s
========================  ==================================  ==============  ==============

The drain and host bounds were first found at ``K = 4``, ``K = 6`` and
``K = 8`` on a design without scrub admission, where the drain bound was
five cycles. The admission rule lets a scrub or host access keep one entry
in a busy bank until the bank has a spare cycle, so the drain bound is now
stated and proved under the quiet-cycle assumption, as ``2K+2``. A run at
``K = 8`` proved every property but ``check_host_wait_bound``, which was
still open after 18 minutes of solver time, so the second proof runs at
``K = 6``, where it closes.

The sequence in which the younger buffer entry's bypass matters (a scrub's
writeback kept in the cycle of a real read of its record, while the bank
buffer already holds an entry) was taken from a proof counterexample on a
design without that bypass. Random traffic rarely reaches it, so the unit
test ``common_lane_mem_replay`` replays it. The admission rule of section 2.5
refuses some of the sequence's scrubs and delays its host requests, so the
replay presents each writeback for the oldest read actually accepted and
holds each host request until its acknowledge.

7 Unit tests
============

The unit tests in ``dv/unit/common`` are listed in the following table. The
lane memory bench keeps its own record model and in-flight queue, checks
every read, acknowledge and drop as it happens, and reads every record back
through the host port at the end. The checker is compiled into every lane
memory bench.

==================================  ==============================================================
Test                                Content
==================================  ==============================================================
``common_lane_mem_random``          Line-rate stream (81% valid words), events, scrubs, host
                                    accesses, 40,000 cycles at the default size
``common_lane_mem_random_small``    The same at ``DEPTH = 8``, so records collide often
``common_lane_mem_random_tiled``    The same at ``DEPTH = 1024``, ``WIDTH = 40`` (macro banks)
``common_lane_mem_races``           Scrub offered on a record under real update until its
                                    writeback cycle (refused), and a scrub cancelled by a real
                                    update (dropped, real update kept), at two sizes
``common_lane_mem_saturated``       Read bursts with a continuous host request, host wait checked
                                    against the bound of 2.6, at two sizes
``common_lane_mem_adversarial``     One bank read and written back in alternate cycles, host
                                    requests to that bank, at two sizes
``common_lane_mem_sweep_tiled``     Sweep length and every record's initial value, macro banks
``common_lane_mem_reset``           Three resets in mid-traffic, a read and a host request in
                                    the first cycle after each sweep, at two sizes
``common_lane_mem_replay``          The proof-derived sequence of section 6
``common_lane_mem_dense``           Every valid word an event (81% valid, writeback latency 4),
                                    a scrub offered in every idle cycle, first on one bank only
                                    and then on both, host accesses. Every record must be
                                    scrubbed and the host served during the run. Also at
                                    latency 5 and at ``DEPTH = 8``
``common_lane_mem_*_three``         The random (also at ``DEPTH = 8``), races, saturated, reset
                                    and dense tests with ``BANKS = 3``, the word-rotating bank
                                    order of the 12-slot build. The dense run is also made at
                                    writeback latency 3, where every writeback meets a read of
                                    its own bank
``common_ram_flops``                Both wrappers against an array model, flop build. In every
                                    ``fzo_ram_1r1w`` test half of the writes have a full mask,
                                    a quarter one random field and a quarter random bits
``common_ram_tiled``                700 x 45, tiled in depth
``common_ram_tiled_wide``           96 x 300, tiled in width
``common_ram_tiled_deep``           5000 x 39, tiled in depth with large macros
``common_ram_packed_1``             1,344 x 1 with ``FORCE_MACRO``, 32 entries a macro word
``common_ram_packed_4``             336 x 4 with ``FORCE_MACRO``, 8 entries a macro word
``common_ram_masked_60``            128 x 60, one tile, the shape of the packed elastic store FIFO
==================================  ==============================================================

8 One-second count table
========================

8.1 Design
----------

``fzo_cnt_table`` counts events per channel over one-second intervals and
keeps the last completed second readable. It serves the correlator's path and
line counts and the elastic store's justification counts, and it is sized for
the 5,376 tributaries of the low-order layer. The table is split into lanes,
each with its own increment port and read port. Each lane holds two RAMs
behind ``fzo_ram_1r1w``, one per parity of the second, so a bank swap only
toggles which RAM counts and costs one cycle at any size.

A two-bit second number counts the swaps since reset. The RAM of parity
``sec[0]`` is the counting bank and the other RAM holds the second before. A
word contains the counters of one entry and a tag, the second number in which
it was last written. A counting-bank word whose tag is not the current second
number is stale and counts as zero, so no entry is cleared at the swap. The
increment port reads and writes only the counting bank and the read port reads
only the other bank, so neither waits for the other.

8.2 Parameters and ports
------------------------

The parameters are listed in the following table.

============  =======  ==============================================
Parameter     Default  Meaning
============  =======  ==============================================
``LANE_NUM``  4        Lanes, each with an increment and a read port
``DEPTH``     64       Entries per lane
``CNT_NUM``   4        Counters per entry
``CNT_W``     16       Bits per counter. Counters saturate
============  =======  ==============================================

The ports are listed in the following table. ``AW`` is ``$clog2(DEPTH)`` and
``BANK_W`` is ``$clog2(BANKS)``. A
channel's lane and entry are chosen by the caller.

================  ===  ===========================  =================================================
Port              Dir  Width                        Description
================  ===  ===========================  =================================================
``clk``           in   1                            Core clock
``rst_n``         in   1                            Active-low asynchronous reset
``swap_i``        in   1                            Second boundary, one cycle
``inc_valid_i``   in   ``LANE_NUM``                 Increment per lane
``inc_entry_i``   in   ``LANE_NUM`` x ``AW``        Entry of the increment
``inc_amount_i``  in   ``LANE_NUM`` x ``CNT_NUM``   Amount added to each counter
                       x ``CNT_W``
``rd_en_i``       in   ``LANE_NUM``                 Read of the last completed second
``rd_entry_i``    in   ``LANE_NUM`` x ``AW``        Entry to read
``rd_data_o``     out  ``LANE_NUM`` x ``CNT_NUM``   Counters, valid in the cycle after ``rd_en_i``
                       x ``CNT_W``                  only
``init_busy_o``   out  1                            Initialization sweep running
================  ===  ===========================  =================================================

8.3 Increments and sweep
------------------------

Every lane can take one increment in every cycle. An increment accepted in
cycle ``t`` reads its word in ``t``, and in ``t+1`` the counters are cleared
if the tag is stale, the amounts are added with saturation, and the word is
written back with the current second number. The RAM does not return a write made in
the cycle of the read, so the last written word is held and replaces the RAM
data of the same word. An increment to an entry at or above ``DEPTH`` is
ignored.

A cycle without an increment on a lane is an idle cycle, and the lane's sweep
uses it to read the next entry of the counting bank and write it back in the
next cycle, a stale word as zero with the current second number. A word
already written in this second is written back unchanged, so the macro write
enables come from flops and never from the read data. The sweep runs through
the entries in order and wraps, and it is never restarted. A second with at
least ``DEPTH`` idle cycles on every lane therefore visits every entry, so an
entry with no increment in that second reads zero for it. At line rate about
19% of the cycles are idle, far more than the 1,344 cycles that the largest
table needs in a second.

If a second is too short for a full sweep, the counts stay right for every
entry that is visited in at least one of any two seconds that lie two apart.
The read compares the tag with the second number it expects, and the two-bit
number tells a word of the second before from one written four seconds
earlier.

8.4 Second boundary and reads
-----------------------------

The outcome where the swap meets an increment or a read is given in the
following table, for ``swap_i`` high in cycle ``t``.

====================================  ================================================================
Request                               Outcome
====================================  ================================================================
Increment presented in cycle ``t``    Counts in the second that ends
Increment presented in ``t+1``        Counts in the new second
Read issued in cycle ``t``            Returns the second before the one that ends
Read issued in ``t+1`` or later       Returns the second that ended, with every increment presented up
                                      to cycle ``t``
====================================  ================================================================

An increment accepted in cycle ``t`` writes the RAM that has become readable in
``t+1``, so a read issued in ``t+1`` takes that write instead of the RAM data. A
read is never refused or delayed and always returns a complete second. The
read data is valid only in the cycle after ``rd_en_i``, because the RAM behind
it is read by the increments after the next swap.

8.5 Reset and initialization
----------------------------

After ``rst_n`` is released the table writes every word of both banks at one
entry a cycle, so ``init_busy_o`` is high for exactly ``DEPTH`` cycles. The
sweep writes zero counters with a tag of the other parity, which never equals
a second number of that bank, so a word stays stale until its first write.
Increments offered during the sweep are ignored, and reads issued during it
return zero. The second number and the swap work as usual during the sweep.

8.6 RAM mapping
---------------

Each bank is a ``fzo_ram_1r1w`` of ``DEPTH`` words of ``2 + CNT_NUM * CNT_W``
bits. The instances and their mapping are listed in the following table.

=====================================  =====  =====  ====  ================================================
Table                                  Lanes  Depth  Word  Each bank
=====================================  =====  =====  ====  ================================================
Correlator paths, default build        4      64     66    2 x ``fakeregfile_64x64`` in width
Correlator paths, 48-slot build        4      16     66    Flops
Correlator path defect seconds         4      64     4     Flops
Correlator RS and MS counts            1      2      34    Flops
Correlator RS and MS defect seconds    1      2      5     Flops
Elastic store, generated and detected  4      48     26    Flops
justifications
5,376 tributaries, 4 counters          4      1,344  66    22 x ``fakeregfile_128x64``, 11 deep, 2 wide
5,376 tributaries, 2 counters          4      1,344  34    11 x ``fakeregfile_128x64`` in depth
=====================================  =====  =====  ====  ================================================

The last two rows are the sizes that the low-order layer needs. A word of 66
bits takes a second column of 64-bit tiles, so four 16-bit counters cost twice
the tiles of three.

8.7 Proof and checks
--------------------

Every count table carries the bound checker ``fzo_cnt_table_chk`` when its
file is compiled. It keeps a shadow copy of the running and the completed
second of every entry, written from the ports alone. The shadow copy, the
two assertions on reads and the sweep-room rule are left out for a table of more than 128 entries per
lane, because the simulation build then takes tens of minutes. Its assertions
are listed in the following table.

=========================  ===========================================================================
Assertion                  Meaning
=========================  ===========================================================================
``check_second_count``     A read returns exactly the completed second of section 8.4, so no
                           increment is lost, counted twice or counted in the wrong second
``check_idle_reads_zero``  An entry with no increment in the completed second reads zero
``check_init_length``      ``init_busy_o`` is high for exactly ``DEPTH`` cycles after reset
``check_init_once``        ``init_busy_o`` does not rise again before the next reset
``rule_sweep_room``        Every second has at least ``DEPTH`` idle cycles on every lane
=========================  ===========================================================================

The same checker is proved with SymbiYosys (``dv/formal/cnt/cnt.sby``) at
``LANE_NUM = 2``, ``DEPTH = 2``, ``CNT_NUM = 1`` and ``CNT_W = 2``, so four
entries in two lanes with counters that saturate at 3. With ``FORMAL``
defined ``rule_sweep_room`` becomes an assumption, every other input is free,
and resets may occur at any time after the first cycle. Simulation does not
check ``rule_sweep_room`` and checks the counts directly, so a bench may run
shorter seconds. The proof results are listed in the following table.

==============  ===========================  =================  ===================
Task            Properties                   Engine             Result
==============  ===========================  =================  ===================
``prove``       Every ``check_*`` above      abc pdr            Proved, unbounded
``cover``       A read in the cycle after a  smtbmc yices,      Reached
                swap returns a saturated     depth 24
                count on the last entry
==============  ===========================  =================  ===================

The proof fails, as it should, on a table without the forwarding of the last
write, without the forwarding of a swap-cycle write to a read, or without the
sweep. The tag compare of the read is not needed while ``rule_sweep_room``
holds, so the proof does not depend on it.

8.8 Unit tests
--------------

The unit tests of the table are listed in the following table. The bench
``dv/unit/host/tb_cnt_table.sv`` keeps its own model of both seconds, checks
every read as it returns, and counts reads in swap cycles, reads of entries
incremented in a swap cycle, reads of idle entries and saturations. The
checker is compiled into every run.

==========================  =====  =====  ========  ==============================================
Test                        Lanes  Depth  Counters  Content
==========================  =====  =====  ========  ==============================================
``host_pm_bank``            2      12     3 x 6     Random load of 60% and 95%, swaps whenever the
                                                    sweep has room, entries beyond ``DEPTH``
``host_pm_bank_pow2``       1      16     2 x 8     The same with one lane
``host_pm_bank_dense``      4      16     4 x 8     An increment on every lane in every cycle for
                                                    eight sweeps a second, swap-cycle increments
                                                    read in the next cycle
``host_pm_bank_reset``      2      12     3 x 6     Six resets in mid-traffic, reads during the
                                                    sweep and in the first cycle after it
``host_pm_bank_tiled``      4      1,344  4 x 16    The dense test at the tributary size, macro
                                                    banks
==========================  =====  =====  ========  ==============================================

9 Window split
==============

A unit whose registers belong to several sub-units splits its host window
with ``fzo_win_mux``. The top ``SEL_W`` bits of the word address select the
sub-unit, and the sub-unit sees the remaining bits with the select bits
cleared. The request of the selected sub-unit is the unit's request, and the
unit's answer is the selected sub-unit's answer, so the access timing and
bound of the sub-unit apply unchanged. A select value with no sub-unit is
answered in the cycle of the request with ``err`` set.

The parameters are listed in the following table.

===========  =======  ==================================================
Parameter    Default  Meaning
===========  =======  ==================================================
``SUB_NUM``  4        Sub-units, selected by values 0 to ``SUB_NUM - 1``
``SEL_W``    3        Select bits, word-address bits 17 down
===========  =======  ==================================================
