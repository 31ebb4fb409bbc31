# Faizabad-OHP

Faizabad-OHP is an STS-192/STM-64 SONET/SDH overhead processor IP in
SystemVerilog for a packet-optical line card. It sits between the optical
module's SERDES gearbox and the cross-connect. The receive direction finds
the frame, terminates the section and line overhead, interprets the
high-order pointers of 192 STS-1 slots and the low-order pointers of up to
5,376 tributaries, monitors every high-order path and tributary and retimes
the payload onto a 32-bit drop telecom bus. The transmit direction takes the
add telecom bus, passes or replaces the source pointers, generates path and
transport overhead and scrambles the line. SONET or SDH rules are selected at
run time. The target is ASAP7 at 384 MHz with one core clock.

## Block diagram

```
                 +-----------------------------------------------------------------------------------+
 line_rx_data -->| fzo_rx_frm -> fzo_rx_soh -> fzo_rx_hpi -> fzo_rx_lpi -> fzo_rx_hpm -> fzo_rx_lpm   |
 line_rx_valid   | framer        section and   HO pointer    LO pointer    HO path       LO path      |
 line_rx_los     | descrambler   line monitor  interpreter   interpreter   monitor       monitor,     |
                 |                   |                                        |         AIS-V  |      |
                 |                   v  event records                         v                v      |
                 |              +------------------------------------------------+    fzo_es        |--> drop bus
                 |              | fzo_dcpm  defect correlator, count tables,     |--> elastic store |<-- sys_fp
                 |              | consequent actions, back-reporting             |    system timing |--> aps, prot,
                 |              +------------------------------------------------+        |         |    line_sf/sd
                 |                      | REI, RDI, ERDI                         add_req   |         |
                 |                      v                                                  v         |
 line_tx_data <--| fzo_tx: add front -> HO and LO pointer interpreters on the add stream ->        |<-- add bus
                 |   LO pointer and V5 generator -> HO pointer generator -> HO POH ->                |
                 |   transport overhead, B1, B2, scrambler                                           |<-> DCC, OW add
 APB4, pclk ---->| fzo_host  APB slave, clock crossing, windows, interrupts                         |--> irq
                 +-----------------------------------------------------------------------------------+
```

## Features

- Receive framer: parallel search of all 32 bit offsets for the A1/A2
  boundary, OOF after four (SONET) or five (SDH) errored patterns, 3 ms LOF
  with SDH integration, frame-synchronous descrambling, B1 over the scrambled
  frame.
- Section and line monitor: B1, B2 per STS-1, M0/M1 REI-L, J0 in 1-, 16- and
  64-byte formats with TIM, K1/K2 with linear and ring failure of protocol
  (the channel mismatch against the transmitted K1 included), AIS-L, RDI-L,
  S1, DCC and order-wire drop ports.
- High-order pointer interpreter: one machine per STS-1 slot, NDF, LOP, AIS,
  concatenation from STS-3c to STS-192c (fixed or automatic), LOP-C, majority
  or 8-of-10 justification voting, the Telcordia rules in SONET mode, hold in
  AIS during LOS and LOF, a channel clear posted on every structure change.
- Low-order pointer interpreter: H4 multiframe and LOM per VT-structured
  path, one V1/V2 machine per tributary for up to 5,376 VT1.5/TU-11 or 4,032
  VT2/TU-12 in lane memories on SRAM, VT1.5, VT2 and VT6 groups mixed within
  one STS-1 or TUG-3, TU-3 pointers, the high-order rule set with majority or
  8-of-10 voting and the Telcordia rules, tributary marks in the stream, and
  the path overhead of the VC-3 in a TU-3.
- High-order path monitor: B3, C2 with UNEQ, PLM, VC-AIS and PDI, J1 in 16-
  (with CRC-7) and 64-byte formats with TIM in a shared trace memory, G1 REI,
  RDI and ERDI, PT or NIM and the AIS choices per path in one register, a
  scrub that applies channel clears in idle cycles. The VC-3 in a TU-3 is
  monitored in its member slot's own record beside the AU-4.
- Low-order path monitor: one record per tributary in lane memories, V5
  BIP-2, REI-V, RFI-V, signal label with UNEQ, PLM and VC-AIS, the extended
  label in K4, J2 with CRC-7 and TIM, RDI-V and SONET ERDI, PT or NIM, one
  record per multiframe at V3 and one per TU-3 at its H3, the tributary size
  taken from the provisioned type carried in the marks, AIS-V and TU-3 AIS
  inserted from the correlator's actions.
- Elastic store: one FIFO per slot with one fill per concatenation group,
  pointer generation with NDF and AIS-P, free-running system timing, drop
  telecom bus, generated justification counts, re-centring on channel clears.
- Defect correlator: consequent actions, SF/SD events and pins, one-second
  near-end and far-end counts in RAM-based count tables with a one-cycle bank
  swap, SDH dDEG and SONET dEXC/dDEG, interrupt tree, a tributary defect table
  in RAM with status, change bits, SF/SD, dDEG, dEXC per tributary size and
  RFI-V, the pointer defects of a TU-3 taken as its tributary's defects,
  tributary AIS actions and one-second counts, and back-reporting of REI as pending
  counts saturating at the field maximum and of RDI and ERDI levels for the
  line, every path and every tributary.
- Transmit overhead generator: add bus on the system timing, the source's
  STS, TU-3 and VT pointers interpreted with the receive rule set and passed
  with their justifications in the same frame, AIS-P and AIS-V for forced
  AIS and failed source pointers, forced unequipped with a valid BIP, H4 from
  the add V1 marks, J1, B3, C2 and G1 with REI and RDI held for each
  standard's minimum (also for the VC-3 of a TU-3), V5 with BIP-2, REI-V, RFI-V and RDI-V, J2 with its own
  CRC-7, the K4 extended label, SONET Z7 ERDI-V, an own VT pointer under
  forced unequipped (also for a TU-3, whose VC-3 path overhead is still
  written by the high-order stage, see the known issues), A1/A2, J0, B1 over the
  scrambled line, B2, K1/K2 with AIS-L and RDI-L, M0/M1 REI-L in both
  options, S1, DCC and order-wire add ports, scrambling, generated
  justification counts.
- Host: APB4 with wait states and PSLVERR, a request handshake that neither
  reset can tear, global registers, one-second snapshots.

`doc/known_issues.rst` lists what is missing, the weaknesses
left and every failing test.

## Build and test

Tools: Verilator 5 with `verilator_coverage`, Yosys with `read_slang`, slang,
SymbiYosys with Yices, Bitwuzla and ABC, ccache, Python 3 and GNU make.
`.ci/run` installs what is missing from Debian, stops with the name of any
tool that is still missing (SymbiYosys, slang and the solvers are not Debian
packages), and runs the test command:

```
make ci
```

It runs these targets on the CI list:

| Target          | What it does                                                                  |
|-----------------|-------------------------------------------------------------------------------|
| `make lint`     | Verilator `-Wall` and slang on each shipped build, waivers in `rtl/lint/`     |
| `make elab`     | Yosys elaboration of each build, no latch, loop, undriven or multiply driven net |
| `make test`     | Unit and top-level tests in Verilator, random initial state, assertions on, line and user coverage collected |
| `make coverage` | Merges the coverage files of the last `make test`, line and branch figures per RTL unit against 90%, and the hits of every cover point of the verification plan |
| `make formal`   | SymbiYosys proofs in `dv/formal/`                                             |
| `make mutants`  | Deliberate one-line RTL faults from `dv/mutants/mutants.tsv` against their tests |

The suite has two tiers. The CI list is every `dv/**/tests.list`: the unit
tests and top-level tests chosen for what they catch, among them every
mutant's killing test, one SONET and one SDH top-level test of each layer in
the 12-slot build, the walk of the register header at 12 slots, which
writes and reads back the read-write registers of eight units at the ports of
`fzo_top`, the VT1.5 full line of the 24-slot build (two-bank lane
memories under dense V2 runs, scrub and host reads) and one run of the
default build, `top_lo_fullline_192`, that measures the no-loss and latency
targets. `make regress` runs the same targets on every list, the
`dv/**/regress.list` files included, and the whole mutant table. It runs
outside CI, on a copy of the tree, after RTL changes and for a release. The
verification plan (section 3) gives the rules of each tier.

`make ci` starts the tests at once and runs lint and elab, and the proofs,
beside them at a lower priority. Coverage and then the mutants run when the
tests end. In the CI tier a mutant marked equivalent is decided by its proof
alone and a waived mutant is not run. The last lines give the return code of
each target and the plain `N passed, N failed` count, and `make ci` fails
when any target fails. Every script takes its parallelism from the cores the
process may use (`nproc`, or the affinity mask in Python), so `taskset` or a
smaller machine gets fewer jobs. Benches are compiled through ccache with the
cache in `build/ccache`, so a mutant's copy of a bench recompiles only the
C++ files its fault changes. An equivalence proof of a surviving mutant
(`dv/mutants/eqy/prove.sh`) is reused only when the SHA-256 hashes of every
file it reads (the script, the proof script and each source on its read
lines) equal those recorded in `dv/mutants/eqy/proved.sha256` when it last
closed. Any other proof is run again, and `prove.sh --record` writes the
hashes of a run in which every proof closed. `make synth` (ASAP7 synthesis
and timing of the whole design, or of one unit with
`make synth UNIT=fzo_rx_lpi`, from the one configuration in `syn/`) runs
outside `make ci`.

`make pnr` also runs outside `make ci`. It lays out the block unit by unit
through the stock OpenROAD flow to detailed route, from the same
configuration and constraints. The framer and the host block are laid out
in the default build. Every other unit has more than 40,000 cells at full
size and is laid out in the 12-slot build. `make pnr UNIT=fzo_host` lays
out one unit. Each routed layout is extracted and timed at both corners
with recovery and removal checked, and its figures are written to
`build/pnr/<unit>_pnr_sts<N>.txt`. The target fails on an unrouted net, a
router DRC violation, a negative slack, a missing report or a unit that
runs past four hours.

Coverage exclusions stand in `dv/coverage_exclusions.txt` and known
shortfalls in `dv/known_coverage.txt`, each with its reason. A list line
whose build options hold `nocov` builds its bench without coverage, which
the CI list does for its default-build test. Each other test
writes its coverage file beside its bench build in `build/test/`, and
`make coverage` writes the merged data, an lcov file and annotated sources
to `build/coverage/`.

`make test FILTER=regex` runs a subset of the CI list, and
`make test TIER=regress FILTER=regex` a subset of every list. The shipped
builds are `rtl/fzo.f` (default), `rtl/fzo_sts48.f`, `rtl/fzo_sts24.f`,
`rtl/fzo_sts12.f`, `rtl/fzo_lo0.f` and `rtl/fzo_dcc0.f`. The 12-slot build
is a standard STS-12/STM-4 line, in which most top-level tests that need no
full line run. The 24-slot build is a simulation size, which keeps the
tests whose layouts need more slots, and the larger-build lines of tests
that also run at 12 slots (verification plan, section 4).

## Documents

| Document                    | Contents                                         |
|-----------------------------|--------------------------------------------------|
| `doc/interface.rst`         | Ports, resets, address map, request collisions   |
| `doc/units/*.rst`           | Behaviour and registers of each unit             |
| `doc/verification.rst`      | Test plan, cover points, frame budgets           |
| `doc/design_review.rst`     | Review findings and the tests that cover them    |
| `doc/known_issues.rst`      | Missing features, failing tests, missed targets  |
| `sw/fzo_regs.h`             | Register header for software                     |

## Measured results

The figures below were measured on this machine kind (8 cores, 23 GB).
Requirement targets are given beside them. `make ci` figures come from
`.ci/run` on a clean clone with an empty `HOME`, and `make regress` figures
from one run of the full regression, each with its commit.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Receive latency, line input to drop bus, excluding elastic-store fill | at most 96 cycles | 31 cycles in the default build (`top_lo_fullline_192`, at 5827642), and 31 cycles in the 48-slot and default builds (`top_latency_48`, `top_latency_192`, at e0d7f66) | `make ci`, `make regress` |
| Full line, every pointer justifying once every four frames | no byte lost or duplicated | 0 lost and 0 duplicated of 2,582,716 payload bytes in 20 frames, 432 drop-side adjustments (`top_fullline_noloss`, at e0d7f66) | `make regress` |
| Full line, every STS-1 with 28 VT1.5, STS pointers justifying every four frames, VT pointers moving | no tributary byte lost or duplicated | 0 of 716,793 tributary bytes lost or duplicated in 28 frames, 1,344 VT and 816 STS drop adjustments (`top_lo_fullline_192`, at 5827642). 0 of 2,394,174 tributary bytes in 40 frames, 5,376 VT justifications (`top_lo_fullline_noloss`, at e0d7f66). Bytes are counted from the end of each tributary's AIS-V of acquisition | `make ci`, `make regress` |
| Every tributary pointer justifying at the highest rate, 28 VT1.5 on every STS-1 of the 48-slot build | no pointer event missed or invented | none missed or invented, unit bench | `make regress` (`lpi_maxrate_vt15`, `lpi_maxrate_vt15_ho_just`) |
| Defects declared and cleared in the model's frame | every defect, directed suite | every receive top-level test of the RS, MS and HO path layers passes except the STS-12c of the 24-slot build, which lies in two lanes (`top_conc_lanes_*_24`, known failing), and so do the low-order pointer, monitor, AIS-V, count, reprovisioning, error-rate, dEXC and dDEG, J2 and interrupt-walk tests (`top_lo_*`) | `make regress` |
| Test suite | all pass | CI list: 92 tests passed (at 06d4d81). Full regression at 2f4bdeb: 583 of 587 tests passed and the four known failing (`dv/known_failing.txt`) failed. `top_regs_header_12` was added after it, so the lists hold 588 tests | `make ci`, `make regress` |
| Coverage of the RTL | 90 % of lines and of branches in every unit, every cover point of the plan | CI list: 97.9 % of 7,148 lines and 95.7 % of 3,002 branches, every unit at 92.9 % or more, 61 of 62 cover points reached and C29 listed as a known shortfall of the CI tier (at 06d4d81). Full regression at 2f4bdeb: 99.0 % of 7,148 lines and 98.2 % of 3,002 branches, every unit at 97.0 % or more, all 62 cover points reached | `make coverage` |
| Proofs | every proof decided | 28 of 28 passed within their budget in `make ci` held to two cores (at 06d4d81, `lane_mem_k6` 291 CPU-s) and in `make regress` held to five cores (at 2f4bdeb, `lane_mem_k6` 416 CPU-s). Two proofs are left out of the target because they do not close within their budget on this machine (`dv/formal/left_out.txt`, known issues, section 3). In `make regress` at af095d2, held to four cores beside other builds, `lane_mem_k6` was undecided at its budget (602 CPU-s) | `make formal` |
| Deliberate one-line faults | killed, or proved equivalent, at most two waived | 24 of 30 killed, 4 proved equivalent (6, 12, 14, 15) and 2 waived (20, 21). The CI tier decides the equivalent rows by their proofs and does not run the waived ones, the full regression runs every row. All 30 rows were killed, equivalent or waived in the CI tier at 06d4d81 (932 s of CPU) and in the regress tier at 2f4bdeb (3,935 s of CPU) | `make mutants` |
| 384 MHz on ASAP7 | every path meets the clock | whole design before placement, worst setup slack +19 ps at WC and worst hold slack +8 ps at BC, at commit 469e79d, with `pclk` at 10 ns. No unit has passed `make pnr` yet | `make synth` |
| CI run time | at most 60 minutes held to two cores, half an hour on 8 cores | both met at the last runs, 8 cores missed by a minute at 5dd7db4. 55 minutes held to two cores (`taskset -c 0,1 bash .ci/run`, clean clone, empty HOME, at 06d4d81, with `make regress` running on five other cores for its first 49 minutes): test target 40 minutes (92 tests in 1,721 s and 22 builds in 2,256 s of CPU), then coverage and the mutants, with lint, elab and the proofs beside. 52 minutes at 81cd7bd beside a regression on six cores, 56 minutes at 5827642 on a machine without other load. On all 8 cores (`bash .ci/run`, clean clone, empty HOME): 24 minutes at 4c18ee4 on an idle machine, test target 19 minutes; 31 minutes at 5dd7db4, test target 25 minutes, a minute past the half hour; 25 minutes at a62424b. | `.ci/run` |
| Full regression run time | none | 99 minutes held to five cores (`taskset -c 3-7 make regress` on a clone of 2f4bdeb, with 12-slot builds and then a two-core `.ci/run` on the other cores): 587 tests in 17,728 s and 65 builds in 5,219 s of CPU, then coverage and the whole mutant table, with lint, elab and the proofs beside the tests. 76 minutes held to six cores at ebb2f78. 109 minutes on an otherwise idle machine at e0d7f66, with 518 tests | `make regress` |

The proofs of `make formal` (lane memory with two banks at two window
sizes and on a dense run, with three banks and with the forward, count
table, both pointer machines, path monitor filters, the low-order record
update and channel clear, one entry of the correlator's tributary table, the
elastic-store FIFO, the J2 state of the transmit low-order generator,
framer, B2, system timing, host handshake) run one at a time for every four
cores given, and at least one, each within 600 s of CPU time.

The default build (192 slots) is synthesized whole by `make synth`, with
every module above 3,000 gate equivalents kept apart through mapping
(`SYNTH_HIERARCHICAL`), so ABC maps each unit's modules and lanes on their own.
The run took 108 minutes on this machine, 103 of them in Yosys with a peak
of 6.4 GB of memory. It measured the RTL of commit
469e79d. The 12-slot build's changes that came after it (lane memories with
three banks, the low-order entry numbering and the scrub of three banks)
keep the two-bank logic of the default build. Later changes do reach the
default build (known issues, section 4), and the whole design has not been
synthesized again since. The design's figures are given in the
following table, at the slow corner (WC) for setup and at the fast corner
(BC) for hold, before placement.

| Figure                        | Value                                         |
|-------------------------------|-----------------------------------------------|
| Cells                         | 2,423,113, of which 333,603 flops              |
| Macros                        | 1,496, 8,284,928 of 12,189,696 bits used (68 %) |
| Area                          | 751,408 um2                                   |
| Worst setup slack, WC         | +19 ps                                        |
| Worst hold slack, BC          | +8 ps                                         |

The worst setup path runs from the stage-4 record valid of the low-order
path monitor's lane 0 to the read address of every tile of that lane's J2
trace memory. It meets the clock only because the report leaves the nets
unbuffered, and it is listed in the known issues for the layout. The figures
of each unit in the same netlist are given in the following table, from
`syn/unit_table.py` over the netlist's statistics and a list of every
endpoint at WC. A unit's slack is that of the worst path ending in it. The
host block falls below the keep size and is mapped with the top level, so
its cells are counted in the last row, with the top's reset synchronizers.

| Unit                     | Cells     | Flops   | Macros | Macro bits used / available | Setup slack WC |
|--------------------------|-----------|---------|--------|-----------------------------|----------------|
| `fzo_rx_frm`             | 4,148     | 695     | 0      | 0 / 0                       | +1,800 ps      |
| `fzo_rx_soh`             | 53,597    | 9,588   | 0      | 0 / 0                       | +1,413 ps      |
| `fzo_rx_hpi`             | 120,893   | 20,816  | 0      | 0 / 0                       | +1,402 ps      |
| `fzo_rx_lpi`             | 249,942   | 32,879  | 136    | 440,832 / 1,114,112         | +1,029 ps      |
| `fzo_rx_hpm`             | 239,082   | 42,282  | 48     | 393,216 / 393,216           | +938 ps        |
| `fzo_rx_lpm`             | 184,649   | 19,179  | 436    | 2,983,680 / 3,620,864       | +19 ps         |
| `fzo_es`                 | 211,907   | 33,541  | 4      | 30,720 / 32,768             | +271 ps        |
| `fzo_dcpm`               | 515,439   | 51,086  | 384    | 1,506,816 / 3,031,040       | +85 ps         |
| `fzo_tx`                 | 840,406   | 122,830 | 488    | 2,929,664 / 3,997,696       | +399 ps        |
| `fzo_host` and top level | 3,050     | 707     | 0      | 0 / 0                       | +1,883 ps      |

`make synth` prints this table for the whole design. The endpoint list of
the run above was written by a second OpenSTA run of its netlist with the
same libraries and constraints. A unit alone is synthesized
by `make synth UNIT=<unit> STS_NUM=192` for a quick check, with its ports
constrained by `syn/constraint.sdc`. The last such runs of the transmit unit
and its low-order generator (`fzo_tx`, `fzo_tx_lpg`) met the clock by 564 ps
and 638 ps, after the J2 state write of the generator was registered.
These figures, and those of the whole design above, were measured with the
constraints of their commits, in which `pclk` had a period of 10 ns and the
two clocks were declared asynchronous with no path between them timed.

The constraints in `syn/constraint.sdc` give `clk` a period of 2.60 ns and
`pclk` one of 1.04 ns, the fastest APB clock of the interface
specification. Every port has a maximum and a minimum delay of 20 % and
5 % of the period of its clock. The core reset of a unit is released on
`clk` by the reset synchronizer of the top, so it is timed as an input and
its recovery and removal are checked. The asynchronous reset pins
(`presetn`, and `rst_n` of the top) are false paths. The two clocks meet
only in the host block, where the exceptions in the following table apply.
Timed against both clocks, the synthesized host block has no other path
between them.

| Paths                                                      | Exception                                  | Reason |
|------------------------------------------------------------|--------------------------------------------|--------|
| Into the first flop of the request and acknowledge synchronizers | False path                           | The second flop resolves metastability |
| Core reset into the reset pins of the synchronizer that releases the host half of the handshake | False path | The assertion is asynchronous and the release is synchronized to `pclk` |
| Command hold registers into the core's command registers (59 bits) | Maximum delay 2.60 ns, clock latency ignored, no hold check | The bus is stable for two `clk` cycles before the request leaves its synchronizer |
| Core answer into PRDATA and PSLVERR (33 bits)              | Maximum delay 1.04 ns, clock latency ignored, no hold check | The answer is stable for two `pclk` cycles before the acknowledge leaves its synchronizer |

No layout has finished `make pnr` yet. The framer and the host block were
routed in the default build from commit 291cca5, and their sign-off reports
had not been read when this was written (known issues, section 4).

The memories that use less than half of their macro bits are listed in the
following table. Every one of them is a two-port table of 1,344 entries per
lane. The register-file macros hold at most 128 words and these tables keep
one entry in each word, so such a table takes 11 tiles whatever its width up
to 64 bits. The 66-bit tributary count table takes two tiles across for each
group of 128 entries. `fzo_ram_1r1w` has a bit write-mask port, through which
the elastic store packs six 10-bit FIFO entries into one 60-bit word (one
tile per lane and 94 % of its bits, where one entry a word takes six tiles at
16 %). The
correlator's lookup RAMs are packed inside the wrapper (`FORCE_MACRO`, 1 and
4 bits wide, 33 % and 66 % of one tile each). The tables below are not
packed, and the unit specifications give the reason for each. In the one
attempt on such a lane table, the J2 state memory of the low-order generator,
the mask decode behind a record address shared by other logic missed 384 MHz
by 5,793 ps. The shapes are the wrapper parameters
as listed by `syn/ram_bits.py`, which `make synth` runs on each design it
synthesizes and which was also run by hand on `fzo_top` (1,496 macros in
all).

| Memory (per lane)                                   | Depth x width | Tiles of 128 x 64 | Bits used |
|-----------------------------------------------------|---------------|-------------------|-----------|
| `fzo_rx_lpi` and transmit interpreter, `u_v1`       | 1,344 x 9     | 11                | 13 %      |
| `fzo_rx_lpi` and transmit interpreter, `u_frame`    | 1,344 x 16    | 11                | 24 %      |
| `fzo_rx_lpm` `u_byte_table`                         | 1,344 x 14    | 11                | 21 %      |
| `fzo_rx_lpm` `u_cfg_table`                          | 1,344 x 21    | 11                | 31 %      |
| `fzo_dcpm` tributary second table, each of 2 banks  | 1,344 x 4     | 11                | 6 %       |
| `fzo_dcpm` tributary count table, each of 2 banks   | 1,344 x 66    | 22                | 49 %      |
