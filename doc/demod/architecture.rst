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
oc_demod_plan   Burst table of 18 superframe banks, looked-up    List intake and checks, slot store, lookups, LATE and
                marks, list state per bank and carrier           NO_EPOCH bursts, bank close with its sweep
oc_demod_ingest Open windows and list heads of 64 carriers,      TUSER checks, window start with W latched, ring writes,
                window pool, UW-region queue                     gaps, overruns, class-priority region queue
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
                                             and the bursts it holds
oc_demod_stream_if      track, demap, out    Header, estimate, symbol or LLR, and trailer items
======================= ==================== =============================================================

3 Data Path
===========

3.1 Lists and Lookups
---------------------

The plan unit takes each list into the bank of its superframe. Banks are
taken from a free pool and tagged with the superframe, so no division by the
bank count is needed. A carrier's slots sit at base plus start over 2^class.
Every class has an even number of slots, so every base is even and the two
slots of a table word always belong to one carrier.

Each bank is a two-port array of 2,048 words of 36 bits, each word holding
an even slot and the odd slot after it, built from 16 register files of
128 x 64. Only the list writer writes it, one word a cycle. Lookups read
open banks and the close sweep reads closing ones; a bank is not swept while
a list is written into it or a lookup of it is in flight, so the two readers
never meet on one bank, and no reader ever waits for the writer.

The list writer writes empty slots a pair a cycle, so the empty slots of a
list hold ``s_list_tready`` low for at most 160 / 2^class cycles, whatever
the lookups do. A record is written with the other entry of its pair: the
record of the even slot when this list has just written that slot, empty
otherwise. The write pointer therefore moves to the end of the pair, and the
odd slot of a pair whose even slot holds a record reads as written and empty
until its own record rewrites the pair. A LATE record is written as an empty
entry. A write reaches the table one cycle after its beat is taken, and a
lookup that reads the word being written takes the written word, so nothing
depends on what the macro returns on a collision.

A record is LATE when its carrier's last window start looked up lies at its
slot or later in the list's superframe, or in a later superframe, or when a
request of its carrier for such a slot was on offer in the cycle before. A
window start therefore counts from the cycle after its lookup is first
offered, and a record taken in the first cycle of the offer is written
before the lookup reads the table and is found.

A lookup does not write the table. Whether a slot was looked up is kept in
a second array per bank, the looked-up marks: 64 words of 64 bits, one bit
per slot, in one two-port 64 x 64 register file with a bit write mask. A
valid bit per marks word, in flops, says whether the word was written since
the bank was last freed; a word without it reads as zero. The first mark of
a word writes the whole word, every later one its own bit. No array is
cleared at reset or when a bank is freed, so a bank is usable in the first
cycle after reset.

The plan unit takes a lookup request every cycle. The stages of a request
taken in cycle t are listed below.

======= ===================================================================
Cycle   Step
======= ===================================================================
t       Request taken; the carrier's last window start looked up is read
t + 1   Open bank of the superframe found; the slot compared with that start
t + 2   Carrier's list state read; the slot's range and the write pointer
        checked
t + 3   Table word read; the slot's mark written
t + 4   Entry taken from the word
t + 5   Answer
======= ===================================================================

Lookups are answered in request order. A lookup can answer a record only
when its slot comes after its carrier's last window start looked up in that
superframe. A start at the same slot again (a skip after W was written lower
can land on the new offset 16 - W of the slot just started) or behind it
reads nothing and finds no record, because every record it could find was
found by the earlier start or is LATE. Every other lookup of a slot in range
of a present carrier sets the slot's mark, whether the slot is written yet
or not. A record whose superframe has no MODCOD bank leaves as a NO_EPOCH
burst through an eight-entry queue to the side output. A request is taken
only while that queue has room for a burst from every lookup in flight, so
lookups wait only while the side output holds NO_EPOCH bursts back.

A bank closes by time. When the input superframe moves past a bank's
superframe, the unit walks every present carrier of that bank from the
first slot not yet looked up to its last slot, one slot a cycle; the first
slot not looked up moves on only while lookups of the carrier come slot
after slot. Each read takes the entry and its mark, and every record whose
mark is clear leaves as a GAP burst. The bank is then freed, the valid bits
of its marks are cleared, and the MODCOD reference that its superframe took
is given back.

3.2 Windows and Rings
---------------------

At the beat at offset 16 - W of a slot the ingest starts the slot's window.
It latches W, gives the window an entry of the window pool and queues the
slot's lookup with the entry's number. A lookup takes at least five cycles,
so the window's first beats are written to the ring at once. A window start
never waits for earlier windows of its carrier. The lookup queue holds 64
requests and the plan unit takes one every cycle. Starts come at most one a
cycle, one per beat, so a request waits in the queue only while the plan
unit holds lookups for its NO_EPOCH queue, and a lookup is otherwise
answered six cycles after its start beat. A start that finds the queue full,
which only NO_EPOCH bursts held by the side output can bring about, is not
made: its beats are not stored and its record leaves with GAP at the bank
close.

Each carrier's ring is continuous. The ingest counts the beats it has stored
per carrier, and a beat goes to ring address count mod 128 in the bank of
its carrier pair and count parity. Read positions are never reset at a window
start, because the tail of one burst can still be unread when the next window
opens. A beat finds the ring full, and is an overrun, when the stored count
is 128 or more past the carrier's oldest needed count.

The oldest needed count of a carrier is the first of these that applies:

1. The symbol pipeline's tail, while the pipeline holds a burst of the
   carrier, from the take of its estimate to the take of its window end.
2. The base of the carrier's UW region, while the region is in the queue or
   the UW engine, or its estimate waits for the pipeline.
3. The base of the first window in the carrier's list, while the list holds
   a window.
4. A count at or below the base of the carrier's oldest window whose lookup
   is unanswered.
5. The stored count.

Each term is older than those after it. The pipeline takes a carrier's
estimates in slot order, a region is queued only after the pipeline has
taken the estimate before it, and lookups are answered in start order, so
every unanswered window is newer than every answered one. The engine's
result clears the region's busy flag and sets the estimate's valid bit on
the same edge, and the take of the estimate clears that bit on the edge at
which the pipeline starts to hold the burst, so the terms follow each other
without a gap. The count never moves back, so the full test takes it from a
register a cycle old, which only makes the test more careful.

The fourth term is kept per carrier. It is set to the new window's base at a
start that finds none of the carrier's windows unanswered. Each lookup
request carries its window's base, so an answer that leaves later windows
unanswered sets the term to the answered window's base. A window end sent
while windows of the carrier wait for their answers sets it to that end,
where the next window starts; without this rule the count would fall back
from the pipeline's tail to the base of a kept window once the pipeline is
done with it, if the next window's answer comes late. Until the first window
of a list is loaded into the head flops, the list term uses the window's own
base, taken from its lookup request when it joins an empty list, or the end
of the head before it.

A carrier has at most one open window, whose state sits in flops. The window
ends at a skip, at a beat of a later superframe, at a full ring, at its last
beat (offset 976 + W), when its UW is not detected, or by the superframe
sweep. A skip that lands on offset 16 - W of a later slot ends the open
window with GAP and starts the next one with the same beat (a cut). The
window's fields stay in the open-window flops until the next start of its
carrier. That start copies them into the head flops when the window is the
head, or writes them into the window's pool entry while the window still
holds it (its lookup is unanswered, or it waits in the list behind the
head). A window that has given its entry back writes nothing.

The plan unit answers lookups in request order, so a carrier's answers come
in slot order. A hit that reserves its output beats writes the burst record
into the burst store at the entry number and appends the window to its
carrier's list, which runs through the pool in slot order. The links are
kept in an array of their own. Any other answer (no record, a NO_EPOCH
burst, which the plan unit sends on its side path, or a burst that cannot
reserve) ends the window if it is still open and frees the entry. When that
window is still the carrier's newest and no start of the carrier comes in
the same cycle, its beats are given back by setting the stored count back to
the window's base. Otherwise they stay in the ring only until the oldest
needed count passes them, at the carrier's next lookup answer or once its
older windows are done, however late the answer comes.

Only the first window of each list, the head, deals with the units
downstream. A refill server, one carrier per cycle and lowest first, loads a
new head's fields (base, W, class, UW region reached, end count and status)
and its link from the pool into per-carrier flops. It takes no carrier that
has a beat, a lookup answer or the superframe sweep in that cycle, so a
window never becomes head in the cycle in which it ends or its list grows. While the head is the carrier's newest
window its fields are read from the open-window flops instead, so the head
follows that window's beats, and the start that ends it copies them into the
head flops. The head keeps its link in its flops, because its entry is freed
when its region leaves the queue. The head queues its UW region when the
region's last beat is stored, or queues a skipped region when the window has
ended before that beat. It does so only while its carrier has no region in
the queue or the UW engine and no estimate that the symbol pipeline has yet
to take. Once its region is queued and its window has ended, the head sends
its end (count and status). The next window of the list then becomes the
head. The region and end servers take one carrier per cycle each, lowest
first. An undetected UW ends the open window only while that window is the
one whose region was searched: a flag set when the head queues its region as
the open window, and cleared by the next start, marks it. When the result
and a cut meet in one cycle, the cut ends the old window with GAP and the new
window is not touched.

The pipeline takes a carrier's estimate only after the trailer of the burst
before it has taken that burst's end. A carrier therefore has at most one
burst in the symbol pipeline and one more window whose region is queued,
searched or waiting as an estimate, so at most two window ends wait in the
pipeline's end queue. A region at the head of the
queue never waits for its carrier's estimate to be taken. While the head's
window has ended and its end is not yet sent, the stored count shown to the
pipeline is the head's end count, so the pipeline never reads a later
window's beat before it has the end of the window it tracks.

The UW region takes the burst record from the burst store when it leaves the
queue, and the pool entry is freed then. An entry in use thus belongs to a
window whose lookup is unanswered (at most 64, since a request keeps its
place in the lookup queue until its answer, and one answer being taken) or
to a hit whose region has not left the queue. Such a hit has not written its
header, so it holds the three output beats it reserved, and there are at
most 170 of them within the 512 beats of the output queue. At most 235
entries are in use, and the pool and the burst store hold 256.
The free entries are kept as a bitmap, so the pool is ready in the first
cycle after reset.

Windows waiting in a list keep their beats in the ring through the list
term, and the pipeline's tail never passes the base of a window that the
pipeline has not taken.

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
Burst table     plan     18 banks of 2,048 x 36 bits     1R1W: lists write, lookups and the
                                                         sweep read
Looked-up marks plan     18 banks of 64 x 64 bits, and   1R1W with a bit write mask: lookups
                         64 valid flops per bank         write, the sweep reads
Sample rings    ring     64 banks of 128 x 48 bits       One write and one read per bank
Estimates       uw       64 entries                      Written by the engine only
Symbol state    track    64 entries                      1R1W with forwarding
NCO state       track    64 entries in flops             Written by the pilot loop only
Window state    ingest   64 open windows and list heads  Flops
Window pool     ingest   256 x 43 bits                   1R1W, written at the next start, read by the refill
Window links    ingest   256 x 8 bits                    1R1W, written at the answer, read by the refill
Burst store     ingest   256 x 65 bits                   1R1W, written at the answer, read at pop
Region entries  ingest   64 entries in flops             Written at push, read at pop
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
Lookups                         One per cycle against at most one window start per
                                cycle, answered six cycles after the start beat
Table writes                    One word (two slots) per cycle, never shared with reads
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
