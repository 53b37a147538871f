.. ============================================================================
.. architecture.rst : burst demodulator architecture
.. ============================================================================

======================================
Oystercatcher Burst Demodulator Design
======================================

1 Overview
==========

The burst demodulator serves the return link of one beam: up to 64 carriers
in the six symbol-rate classes of the scheduler's carrier plan. The
channelizer and matched filter sit outside the block, so every carrier arrives
filtered at two samples per symbol, stamped with its carrier, superframe and
symbol index. The burst lists of the scheduler say which slots hold a burst.
For each such burst the block searches the unique word, estimates timing,
frequency, phase and amplitude, tracks the phase on the pilot blocks, and
turns the data symbols into LLRs. The external behaviour is specified in the
interface datasheet, which decides wherever this document is less exact.

The block runs on one 400 MHz clock with one synchronous active-low reset and
is built from eight units that talk through SystemVerilog interfaces. Two
small arithmetic modules, the CORDIC and the log converter, are shared by the
UW engine and the symbol pipeline. The register block takes its AXI4-Lite
write channel from ``oc_axil_write`` and its read channel from
``oc_axil_read``, both of which the scheduler's register block uses too.

2 Units
=======

The units and the state that each owns are listed below.

=============== ================================================ ==========================================================
Unit            State                                            Job
=============== ================================================ ==========================================================
oc_demod_regs   Registers, two MODCOD banks with first-epoch     AXI4-Lite slave, bank refusal while referenced, counters,
                tags and reference counts, counters              interrupt
oc_demod_plan   Burst table of 18 superframe banks, list state   List intake and checks, slot store, lookups, LATE and
                per bank and carrier                             NO_EPOCH bursts, bank close with its sweep
oc_demod_ingest Window state and held starts of 64 carriers,     TUSER checks, window start with W latched, ring writes,
                UW-region queue                                  gaps, overruns, class-priority region queue
oc_demod_ring   Sample rings, 64 carriers by 128 beats           One write per cycle, a read port per bank, the UW engine
                                                                 winning a conflict on its carrier pair
oc_demod_uw     Candidate accumulators, estimate array           UW search over 4W + 1 candidates, detection, timing,
                                                                 frequency, phase and gain
oc_demod_track  Burst context of 64 carriers, split by writer    Fullest-ring-first selection, interpolation, gain, NCO,
                                                                 pilot loop, Es/N0
oc_demod_demap  Pipeline only                                    Max-log LLRs for QPSK, 8PSK and 16APSK
oc_demod_out    Output queue with reservations, report queue     Header, LLR and trailer beats, reports, drops
=============== ================================================ ==========================================================

The interfaces between the units are listed below.

======================= ==================== =============================================================
Interface               From, to             Carries
======================= ==================== =============================================================
oc_demod_cfg_if         regs, all            Register settings and MODCOD bank tags
oc_demod_modcod_if      demap, regs          MODCOD entry read by bank and index
oc_demod_event_if       plan, ingest, out    Counter and interrupt events
oc_demod_ref_if         plan, ingest, out    MODCOD bank references taken and released
oc_demod_lookup_if      ingest, plan         Input superframe, carrier class of a beat, slot lookups
oc_demod_side_if        plan, out            Bursts without a window (LATE, NO_EPOCH, bank close)
oc_demod_region_if      ingest, uw           UW regions in class order and their detection results
oc_demod_ring_read_if   uw or track, ring    Ring reads, two beats per request for the UW engine
oc_demod_estimate_if    uw, track            Estimates of each carrier's next burst
oc_demod_window_if      ingest, track        Stored beat counts, window ends, the pipeline's read tails
oc_demod_stream_if      track, demap, out    Header, estimate, symbol or LLR, and trailer items
======================= ==================== =============================================================

3 Data Path
===========

3.1 Lists and Lookups
---------------------

The plan unit takes each list into the bank of its superframe. Banks are
taken from a free pool and tagged with the superframe, so no division by the
bank count is needed. Records are written at base plus start over 2^class,
and the slots of a carrier that hold no record are written empty in the same
pass, so a bank never shows a record of an earlier superframe. Each bank is
one single-port macro, and list writes, lookups and the close sweep are
arbitrated on it with lookups first. Lists of different superframes use
different macros and do not meet.

A bank closes by time. When the input superframe moves past a bank's
superframe, the unit walks every present carrier of that bank from the first
slot not yet looked up to its last slot and sends every record found there to
the output as a GAP burst. The bank is then freed, and the MODCOD reference
that its superframe took is given back.

3.2 Windows and Rings
---------------------

At the beat at offset 16 - W of a slot the ingest asks for the slot's record
and latches W. A lookup can take a few cycles, so the window's first beats
are written to the ring at once and the window is dropped if the answer is a
miss. A hit reserves three output beats and takes a MODCOD reference.

Each carrier's ring is continuous. The ingest counts the beats it has stored
per carrier, and a beat goes to ring address count mod 128 in the bank of
its carrier pair and count parity. Read positions are never reset at a window
start, because the tail of one burst can still be unread when the next window
opens. A write that would reach the oldest beat still needed, either the
start of the carrier's queued UW region or the symbol pipeline's tail, is an
overrun.

When the last beat of a UW region is stored, the region enters a queue that
serves class 0 first and keeps arrival order within a class. A window cut
before that point still queues an entry marked as skipped, so the burst keeps
its place in its carrier's order. A carrier has at most one region in the
queue or the UW engine, and each queued region keeps its fields from its
push. A window can start while its carrier's last region is still queued or
searched, because it queues its own region only after that one has been
decided. A carrier's bursts alternate between two halves of the burst store,
and a window dropped by its lookup gives its half back, so a new window never
writes the half of a region that is still queued.

A skip that lands on the next window's first beat cuts the open window and
starts the next one with the same beat. This needs the old window's burst to
be known and the old window to have queued its region, or not to have reached
it while no earlier region of the carrier is out. The old window's end leaves
in the next cycle, ahead of other ends, and its skipped region is queued with
it when the UW region was not reached. For that cycle the stored count shown
to the symbol pipeline leaves out the new beat, so the pipeline has the old
window's end before it can read past it.

Any other window start that finds the last window of its carrier unsettled is
held. That window is unsettled while its lookup is unanswered or while its
region or end has not been sent. This lasts until the lookup answers and the
region and end servers, which take one carrier per cycle, reach the carrier,
except when an earlier region of the carrier is still out. The old window
must then wait for that region to be decided before it queues its own. The
held start ends an open window with GAP and stores its own beats from its
first beat on. It keeps its base, W, class, superframe and slot, and notes
when its UW region is reached or its window ends. The pipeline is shown the
held start's base as the carrier's stored count, so an end that the old
window has still to send comes before the held beats. When the old window has
sent its region and end, or has been dropped, the held start is promoted. It
then takes the window state and makes its lookup, later than a window started
at once by the length of the hold. One held start is promoted per cycle, the
lowest carrier first, in a cycle without a beat at offset 16 - W.

A held start stores the same beats as a window started at once, and the
oldest beat still needed stays the old region's start or the pipeline's tail,
so holding adds nothing to a ring's occupancy.

A window start that comes while its carrier still holds one takes its place.
The earlier held start is dropped with its beats, and its record leaves with
status GAP at the bank close.

3.3 UW Engine
-------------

The engine reads a region at two beats per cycle, one from each parity bank
of the carrier pair, and adds every sample into the 4W + 1 candidates that
use it. The correlations need only additions because the UW symbols are
signs. At the end of a region the accumulators are copied into a snapshot, so
the next region starts at once while a back end computes M(p) serially over
the candidates, finds the best, tests the threshold, runs the timing
fraction through a short restoring divider, and passes two vectors through
the CORDIC for frequency, phase and magnitude. The fraction comes from a
parabola through the best candidate and its two neighbours, or at an edge of
the search from the ratio of the inner neighbour's metric to the best one,
through the same divider. The gain mantissa comes from a 128-entry table and
is scaled by the pulse height at the timing fraction. The results go into the
estimate array, which only the engine writes.

3.4 Symbol Pipeline and Demapper
--------------------------------

The symbol pipeline picks, among carriers with a burst in progress whose next
beat is stored and that are not waiting for a pilot update, the one with the
fullest ring. It reads one beat per symbol and keeps the two beats before it
in the per-symbol state, which is the only part of the context held in a
1R1W array. The interpolator applies four taps chosen once per burst, the
gain is a multiply and a shift, and the NCO derotates with a 1,024-entry sine
and cosine table. After the eighth pilot of a block the error angle goes
through the CORDIC and corrects the carrier's phase and frequency, which sit
in flops, before its next data symbol. The same pilots give the Es/N0 sums,
converted to decibels at the burst's end by the log converter.

The demapper computes the squared distance of each data symbol to every point
of its constellation and takes the minima per label bit, one symbol per
cycle. Header, estimate and trailer items pass through it with the same
latency, so the output sees one ordered stream.

3.5 Output
----------

The output queue takes one beat per cycle. A burst reserves its two header
beats and its trailer when it starts, and LLR beats enter only while the free
space exceeds the reservations, so a started burst always gets its header and
trailer. Bursts without a window come from the plan unit and are written when
their carrier has no open group. Reports of bursts that end OK go to a
64-entry queue.

4 Storage
=========

The arrays of the block are listed below.

=============== ======== =============================== ==================================
Array           Owner    Size                            Ports
=============== ======== =============================== ==================================
Burst table     plan     18 banks of 4,096 x 18 bits     One access per cycle per bank
Sample rings    ring     64 banks of 128 x 48 bits       One write and one read per bank
Estimates       uw       64 entries                      Written by the engine only
Symbol state    track    64 entries                      1R1W with forwarding
NCO state       track    64 entries in flops             Written by the pilot loop only
Window state    ingest   64 entries                      Written by the ingest only
Burst store     ingest   2 halves of 64 x 65 bits        1R1W each
Region entries  ingest   64 x 25 bits in flops           Written at push, read at pop
Output queue    out      512 x 71 bits                   1R1W
Report queue    out      64 x 64 bits                    1R1W
=============== ======== =============================== ==================================

5 Budgets
=========

The budget of each shared resource is listed below.

=============================== =====================================================
Item                            Figure
=============================== =====================================================
Input                           At most 0.512 beats per cycle, one at peak
UW engine                       About 2W + 64 beats at two per cycle, 40 cycles at W = 8
Ring reads                      Pipeline at most 0.512 per cycle, UW engine about 0.04
Symbol pipeline                 One symbol per cycle, less one cycle per header beat
Output                          At most about 0.40 beats per cycle plus headers
=============================== =====================================================

6 Worst Mixes
=============

Two carrier mixes load the rings hardest and are run by the full-load tests:
11 class-0 carriers with 53 class-5 carriers, and 51 class-2 carriers with
one class-5 carrier, with every slot full and the slot offset between classes
swept. In the first, 64 UW regions can be queued in one slot time, and the
class-0 rings fill while class-5 regions are served, so the queue serves
fast classes first and the pipeline serves the fullest ring first.
