.. ============================================================================
.. architecture.rst : units, storage, plan sequence and budgets
.. ============================================================================

=====================================
Oystercatcher-BTP Architecture
=====================================

1 Overview
==========

One instance plans the return link of one beam. In superframe ``T`` the
sequencer starts the plan for ``P = T + lead``. The plan is computed from one
snapshot of the terminals, taken in a single scan. Capacity is then granted
pass by pass, each granted burst is placed on a carrier and start unit, and
the result is left in one of two plan buffers, from which the writer emits it.
The block runs on one 400 MHz clock with one synchronous active-low reset.

The block diagram below shows the seven units and the main data flow.

.. code-block:: text

    AXI4-Lite --> oc_cmd --tables, epoch----------------------------+
                   |  ^ logon/logoff, commit check                   |
                   v  |                                              v
    ingest ---> oc_term --Es/N0--> oc_mcs          oc_seq <-- hub time
                 |  ^                |              |  start, hold, deadline,
                 |  +-scan requests--+----+         |  bank, abort
                 +--snapshots------->+--> oc_alloc <+
                                            |  ^
                                            v  | burst request / result
                                          oc_place --entries--> oc_out --> plan stream
                                                                   +----> burst lists

2 Units
=======

Each unit owns the state listed below and reaches other units only through
the SystemVerilog interfaces of section 4.

======== ========================================================= ===========================================================
Unit     State                                                     Job
======== ========================================================= ===========================================================
oc_cmd   Registers, command and response queues, two banks of      AXI4-Lite slave, command execution and checks, commit
         carrier, MODCOD and group tables, epoch, pending commit   binding, bank swap at plan start, reciprocals, counters,
                                                                   interrupt
oc_term  Terminal state and parameters                             Ingest at one message per cycle, logon and deferred
                                                                   logoff, RBDC timeout, VBDC backlog and settlement, scan
oc_mcs   Es/N0 state                                               Smoothing and hysteresis, class and MODCOD decision,
                                                                   burst counts by exact ceilings
oc_alloc Demand table, group lists, pointers                       Scan, list building, capacity passes, class hand-back
oc_place Occupancy, free-slot vectors, timelines                   Slot bases, earliest-fit search, plan entry writes
oc_seq   Superframe count, next target, deadline, buffer states    Hub time, plan start, drain and hold, abort, handoff
oc_out   Two plan buffers with metadata                            Plan stream and burst lists, late drop, buffer release
======== ========================================================= ===========================================================

3 Plan Sequence
===============

A plan runs through the steps below, one plan at a time.

1. oc_seq pulses the start with the target and the plan buffer to fill, and
   raises the hold. oc_term stops ingest and finishes the messages in its
   pipeline. oc_cmd executes the commands that were queued before the start,
   then swaps banks when a commit is due, and reports the swap done.
2. oc_seq advances the next target and starts the computation. oc_place
   computes slot bases and clears occupancy, and oc_alloc scans tid
   ``Terminals - 1`` down to 0 through oc_term and oc_mcs, writing a new
   demand entry per tid and inserting it at the head of its group's lists.
3. After the scan the hold ends. oc_alloc runs its passes and sends one burst
   request at a time to oc_place, which answers with the carrier and start or
   with no fit.
4. When the passes end, or at the deadline once the CRA pass has ended, the
   plan is finished and handed to oc_out, which emits it on both streams or
   drops it as late and reports that decision to oc_alloc. The scan of the
   next plan settles the plan's VBDC grants only when it was complete and
   emitted.

4 Interfaces
============

The units are joined by the interfaces below. Widths and record types come
from ``oc_pkg``.

================= ======================== ================================================
Interface         Between                  Carries
================= ======================== ================================================
oc_tables_if      oc_cmd to the others     Active bank tables, reciprocals, epoch, configuration
oc_commit_if      oc_cmd and oc_seq        Next target, swap request and swap done
oc_termcmd_if     oc_cmd and oc_term       Logon and logoff with result codes, sweep done
oc_esn0_if        oc_term to oc_mcs        Es/N0 reports and logon initialisation
oc_scan_if        oc_alloc, oc_term,       Scan requests with settlement, snapshots,
                  oc_mcs                   demand records
oc_burst_if       oc_alloc and oc_place    Burst requests, placement results and the
                                           classes with a free slot
oc_planwr_if      oc_place to oc_out       Plan metadata and entry writes by slot index
oc_plan_ctrl_if   oc_seq and the others    Start, hold, drain, compute, abort, done, buffers,
                                           emission decisions
oc_event_if       the others to oc_cmd     Counter increments and error events
================= ======================== ================================================

5 Storage
=========

Arrays over 4,096 bits sit behind the RAM wrappers ``oc_ram_1rw`` and
``oc_ram_1r1w``, which map them to the ASAP7 fakeram and fakeregfile macros in
synthesis. The platform's two-port macros are register files of at most
128 x 64 bits, so the arrays that ingest updates every cycle are packed into
64-bit rows. No array relies on its initial contents.

======================= ======== ======================== ==========================================
Array                   Owner    Size                     Stale contents excluded by
======================= ======== ======================== ==========================================
Terminal state          oc_term  8,192 records, two-port  Sweep after reset, ports held until done
Terminal parameters     oc_term  8,192 records, one-port  Written at logon
Es/N0 state             oc_mcs   8,192 records, two-port  Written at logon
Demand table            oc_alloc 8,192 entries, one-port  Every scan rewrites every entry
Timelines               oc_place 4,096 x 320, one-port    Row written at first burst before any read
Plan buffers            oc_out   2 x 4,096 entries        Valid vector cleared when handed out
Tables                  oc_cmd   2 banks in flops         Reset to zero
======================= ======== ======================== ==========================================

6 Unit Structure
================

6.1 oc_cmd
----------

The register block (``oc_cmd_regs``) decodes all twelve address bits and
answers each access two cycles after its handshake. Its write address, data
and response are held by ``oc_axil_write`` and its read address and response
by ``oc_axil_read``, both of which the demodulator's register block uses too.
Every accepted push reserves a response entry, so ``CMD_FREE`` counts the
command queue and the response queue together. The executor (``oc_cmd_exec``)
pops one command at a time, runs its checks in the order of the specification
and answers a NOP or stage command three cycles after the pop. A MODCOD stage
waits for the restoring divider (``oc_recip_div``), which takes 19 cycles, so
the stage answers 22 cycles after the pop. At a swap request the executor
takes the queue count, without a push of the same cycle, drains exactly that
many commands and then swaps. The capacity check keeps an exact running sum of
shadow slots, updated at each carrier stage.

6.2 oc_term
-----------

One five-stage pipeline serves commands, scan requests and ingest in that
order of priority and takes one operation per cycle without stalling. The
terminal state sits in a two-port array of 64-bit rows, two records a row,
and the RAM output is registered before use, which gives the two-cycle read.
The merge stage patches the row with the writes its read missed: the last
three writes and the new row of the operation directly ahead, which is taken
from the update stage before it is written. The record and its row partner
are then registered apart, so the backlog add and the limit and settlement
compares of the update stage start from a register, and consecutive messages
for one terminal or for the two terminals of a row need no stall. Logon fields
and the RBDC rate and stamp sit in two one-port arrays, which a scan reads in
its issue stage and which a LOGON or an RBDC message writes in the stage after
update. A scan request is accepted only in a cycle in which no command is
offered and no command or ingest message is in the issue, fetch, merge or
update stage. A scan in flight does not block the next scan request, so scan
requests can be accepted one per cycle, and a read of the scan never meets a
write in these arrays. During the hold no ingest message is taken and no LOGON or
LOGOFF reaches the store after the drain, so the scan runs at the allocator's
two cycles per tid and a full-size hold lasts about 16,500 cycles. Es/N0
reports and snapshots leave through eight-entry FIFOs whose space is reserved
by credits when an operation is accepted. The sweep after reset takes
``Terminals / 2`` cycles.

Ingest ready is low in every cycle in which a LOGON or LOGOFF or a scan
request is offered to the store, and while no Es/N0 credit is free. A command
is offered only after the sweep and is taken in the cycle it is offered,
because oc_mcs takes one report per cycle except while a scan runs, and no
command reaches the store then. Ingest ready is therefore low for exactly one
cycle per LOGON or LOGOFF that reaches the store. The command block answers
RANGE itself, so only commands answered OK, TID_BUSY or TID_ABSENT reach it.
The executor offers the next command only after the store has answered the
last one, so two of these cycles are at least nine cycles apart (test
logon_spacing). Outside reset, the sweep and the hold nothing else lowers ingest ready.

A VBDC message that takes the backlog over VBDC_LIMIT sets it to the limit and
reports the excess in one event. A full backlog and a full message over a
limit of 0 clip 2^25 - 2 bytes, so the event carries 25 bits (``VbdcClipW``)
and VBDC_CLIPPED counts every clipped byte. A settlement that stops at zero
reports nothing, because the bytes it could not take were counted when they
were clipped.

6.3 oc_mcs
----------

Es/N0 records of 48 bits are packed four to a 192-bit row. The report
pipeline takes one report per cycle through four stages: the read, the
smoothing add, the shift of the accumulator to the held scale and the
hysteresis, which writes the row four cycles after the report is accepted.
The logon record of a LOGON leaves oc_term through the same Es/N0 FIFO as the
reports, in order with them, marked by an init flag. It takes the same four
stages and the same forwarding, writes ESN0_INIT as the held value, clears the
run and the loaded flag, and writes its whole row like a report, so a report
below means either kind of entry. ESN0_INIT is sampled when oc_mcs accepts
the logon record. A report accepted one or two cycles after another of the
same terminal takes that report's accumulator from the pipeline registers. A
report accepted three or four cycles after another of the same row reads that
report's row from a two-row write history, and the hysteresis stage takes the
rows of the two reports just ahead of it from the same history. Every row
write therefore carries the newest copy of each record in the row, and
reports of one terminal or of the four terminals of a row never stall. A
report that directly follows one of its own terminal has a smoothing adder of
its own, because that feedback is the only one-cycle recurrence.

``esn0.ready`` is low from the cycle after a snapshot is presented until
eight cycles after the last one, and a lookup waits until the last report has
been written, so a snapshot always reflects every report accepted before it.
The scan path is a 15-stage pipeline that never stalls. Estimates and the 96
threshold compares, the best-MODCOD tree and the preferred class take two
stages each. The ceiling takes six: the divisor and reciprocal select, the
rate-by-reciprocal product split over two stages, the multiply back, the
remainder and the correction. A 16-entry FIFO takes the demand records, and a
snapshot is accepted only while the FIFO has room for it and for everything
in the pipeline.

6.4 oc_alloc
------------

The scan reads the old demand entry and writes the new one in alternate cycles
of the one-port table, which gives two cycles per tid. Each tid is inserted at
the head of its group's lists, and the 32 closures write all three lists at
once. An insert is compared with the group's pointers in its own cycle and
updates the cursors in the next. The CRA pass walks the table in ascending tid
order and builds each next request from the placer's response in the same
cycle. Burst targets come from a 256-entry constant table, so no divide is
needed. A terminal whose classes are all blocked writes back its remaining CRA
bursts, and the same count goes to UNPLACED_CRA in one counter event, so
demand that cannot be placed adds no cycles to the pass.

Every pass skips a class that has no free slot on any of its carriers, because
its search could only fail. The placer reports the classes with a free slot
on ``oc_burst_if`` (``free``), taken from the next state of its free-slot
vectors, and oc_alloc registers them as its full flags. A class filled by a
placement therefore reads full from the cycle after the response. A skipped
class is blocked exactly as its failed search would have blocked it, so the
plan and the counters are those of a search of every class. The CRA pass
chooses a terminal's first class when its entry is read, from the flags of
that cycle, and each fallback class from the flags of the miss. A request
made in the cycle of the response that filled its class, or chosen for a
terminal read before that response, still goes to the placer and fails there.
Because a class never regains a free slot within a plan, a stale flag can only
leave a full class unskipped, and a class is skipped only when no fit exists.

Each scan request carries the VBDC bytes that the previous plan granted to
its tid, read from the old demand entry, for oc_term to settle. They are sent
as zero unless that plan finished complete and oc_out emitted it. oc_out
toggles a registered parity bit at every plan it decides and keeps the kind
of the decision beside it. oc_alloc registers both again and compares the
parity with that of the plans it has finished, and a computation that comes
before the two agree waits in a phase of its own. The comparison is cleared
when a plan finishes, because oc_out sees the hand-off only a cycle later.
Plans are decided in hand-off order and at most one finished plan is
undecided, so one parity bit is enough. With both streams idle, oc_out
decides a plan two cycles after its hand-off, and the drain and bank swap
after the next start take at least four cycles, so at the top level the
decision is in place three cycles before the computation can begin and the
scan does not wait.

The other passes fetch one list member ahead of the visit in flight. The
member fetched is the successor of that visit, read while its search runs.
No fetch is made while the visit in flight is its own successor (a list of
one) or while a writeback is written, so a member is never read between its
load and its writeback. A member that follows a writeback is read in a later
cycle, when both the table and the cursor hold the written values. When a
list is down to two members, the unlink of one rewrites the pointer of the
other, and that pointer is forwarded into the member fetched ahead.

A visit that searches ends in the cycle of its last response. Its writeback
follows in the next cycle, and the next visit can be loaded and its first
request issued in that same cycle. That decision already counts the
response. The group's total and its comparisons with the guarantee limit and
the cap are registered in the response cycle with the placement included,
and so are the class full flags that come from the placer. The writeback's
own empty flag stands in for the list state until that state is registered
one cycle later. In a weighted pass, a writeback that consumes a deficit unit is checked against a deficit
above one instead of above zero. Whether the selected group's list is empty,
whether the group is below its limit and its cap, and its deficit and weight
are registered from the group and list of the cycle before, which keeps the
group multiplexers off the paths into the table ports. A guarantee pass
decides whether to serve a group from unregistered copies of the first two
and serves it in the next cycle. A weighted pass waits one cycle after it
picks a group before it raises the deficit, so serving a group costs seven
cycles beside its searches.

6.5 oc_place
------------

The placer latches the tables at the start of the computation, announces the
plan to oc_out one cycle later and computes the slot bases one carrier per
cycle, so it is ready about 65 cycles after the start. An accepted request is
registered and reads its timeline row in the next cycle (stage 0), so no path
runs from the allocator into the timeline macros. A search takes five cycles
from acceptance to response, whether it places or fails, and the next request
is accepted in the response cycle, which gives one search every five cycles.
Stage 1 reduces the timeline row over ``2^k`` units and masks it with the
class free-slot vector, which gives every start at which the burst fits, and
registers that vector twice, once as it is and once limited to the starts at
or after the target. Stage 2 picks one candidate in each group of 32 slots,
the lowest at or after the target if the group has one and otherwise its
lowest fit, and selects that candidate's occupancy column. Stage 3 takes the
first group with a fit at or after the target and, only when no group has
one, the first group with any fit. A group's pick falls back below the target
only when the group has no fit after it, and that pick is used only when no
group has one, so the result is the earliest fit of the Interface Datasheet
also when the target lies inside a group. With class 0 and target unit 10,
fits at units 4 and 20 give 20, and a fit at unit 4 alone gives 4. Stage 3
also picks the lowest free carrier, and stage 4 presents the response and
writes the occupancy and the plan entry. The
timeline marks of a placed burst are built in the next cycle from registered
bounds, and a one-entry pending write then holds the row until the port is
free. A following request for the same terminal takes the row from either of
them. Occupancy is kept in flops (320 columns of 64 carriers) with a written
vector, so nothing is cleared word by word at plan start. A class has a free
slot while any bit of its free-slot vector is set. The placer reduces the
next state of each vector, the placement of stage 4 and the plan start
included, and sends the six bits to oc_alloc, which registers them, so the
reduction and the port share one cycle and no allocator path starts at the
port.

6.6 oc_seq and oc_out
---------------------

The sequencer keeps the unit and superframe count, decides starts and skips
one cycle after the count moves, and prefers the plan buffer it did not use
last. oc_out keeps a 4,096-bit valid vector and a CRA vector per buffer, in
64-bit words, with a summary bit per non-empty word. Each stream walks them in
four registered stages: a priority encoder picks the next non-empty word from
a copy of the summary, the word is fetched, held one stage ahead, and its
slots are presented lowest first, one per cycle. A stage moves as soon as the
next one is free or being freed, so empty slots cost no output cycles, and
words with a single slot each still give a slot every cycle. The wide word
select has a cycle of its own, apart from the priority encoders and the read
grant.

Both streams read one buffer through its single port and alternate when they
read in the same cycle, so each runs at half a beat per cycle while the other
reads the same buffer, and at one beat per cycle otherwise. A stalled stream
stops reading once its four-entry FIFO is full, counting the read still in the
buffer.

A stream starts its walk and its beat sequence in the same cycle S. The
timing of the first beats with a ready sink and no other reader is listed
below.

=========== ================================================================
Cycle       Step
=========== ================================================================
S + 1       The header is loaded into the output register and the walk picks
            the first non-empty word
S + 2       The header is valid and the word is fetched
S + 3       The word is held one stage ahead
S + 4       The first slot is presented and its read is granted
S + 5       The entry returns from the buffer and enters the FIFO
S + 6       The entry leaves the FIFO and is loaded into the output register
S + 7       The first record is valid, five cycles after the header
=========== ================================================================

A read waits at most one cycle for the other stream, so with a ready sink the
first record leaves at most six cycles after the header and each later record
at most two cycles after the one before it. Record k then leaves at most
6 + 2k cycles after the header, which gives 2R + 4 for the plan stream. In the
lists every header beat but the first can add one cycle, which gives
2R + C + 3. When the other sink holds TREADY low throughout, the other stream
makes only the four reads that fill its FIFO, and each delays a read of this
stream by one cycle. Record k then leaves at most 9 + k cycles after the
header, which gives R + 8 for the plan stream and R + C + 7 for the lists.
These are the bounds in section 10.4 of the Interface Datasheet. On full-size
plans of 4,090 records on 64 carriers the unit testbench reaches the two plan
bounds and the tighter list bound exactly (8,184, 4,098 and 4,161 cycles),
and the lists take 8,183 cycles against 8,247 with both sinks ready.

A plan without an enabled carrier (C = 0), which is every plan from reset
until a commit enables a carrier and every plan after a commit that disables
all carriers, has no record and no burst list. The list stream finds no
enabled carrier in cycle S and finishes the plan without a beat, and the plan
stream finishes it when its header is loaded. The buffer is therefore released
as soon as the header is registered, whatever the list sink does, and planning
continues.

The largest bound, 8,247 cycles, is about a thousandth of a superframe. A plan
that is emitted had its first beat before its superframe began, so with ready
sinks each stream is free again early in that superframe, at least a
superframe before the next plan can be dropped as late. A second copy of the
buffer is therefore not needed. A buffer is released when the last beat of
each stream has been registered.

7 Budgets
=========

The table below bounds the worst case of a full plan of 8,192 terminals and
4,096 slots by the cycle costs of the RTL, against the specification's limit
of 800,000 cycles from the start. Each row bounds its own step, and no load
reaches every row at once. The bound counts 4,090 slots, the most that enabled
carriers can hold, because every carrier holds a multiple of ten slots.

================================= ======= =====================================================
Step                              Cycles  Derivation
================================= ======= =====================================================
Drain and bank swap               4,500   At most 16 queued commands are drained, the slowest a
                                          MODCOD stage of 22 cycles, before the swap. A plan
                                          started during the store sweep after reset can also
                                          wait up to the 4,096 cycles of the sweep (Terminals /
                                          2 rows), because a queued LOGON runs only after it.
Slot bases                        0       The 64 carriers take one cycle each while the scan
                                          runs.
Scan and list closures            16,500  Each tid takes two cycles of the demand table, plus the
                                          fill of the snapshot pipeline.
CRA walk without searches         16,400  A tid that issues no search costs at most its read and
                                          its writeback, the walk takes four cycles to fill and
                                          drain, and the rest is hidden behind the searches.
Searches that place               20,500  At most 4,090 bursts are placed, each search taking
                                          five cycles.
Searches that fail                124,800 A failed search blocks its class for the terminal, and
                                          a class without a free slot is skipped. A search can
                                          then fail only for a terminal that holds a burst (at
                                          most 4,090) or is seeded at unit 0 (at most 64), or
                                          for one of at most three CRA requests per class that
                                          were chosen before the class filled. That gives at
                                          most 6 x 4,154 + 18 failures, at five cycles each.
Visits without a search           73,800  A member is unlinked at most once per list, and such a
                                          visit takes three cycles, for 3 x 8,192 visits.
Writebacks after a search         53,300  A visit of the later passes that searches ends one
                                          cycle after its last response, in its writeback, and
                                          the next request follows in that cycle at the
                                          earliest. At most 4,090 such visits place and
                                          24,942 end on a failed search.
Weighted rounds of one burst      29,302  Serving a group costs seven cycles beside its
                                          searches, once per placed burst or emptied list, for
                                          7 x (4,090 + 3 x 32) cycles.
Group and pass changes            400     Each guarantee pass takes four cycles per group, and
                                          every pass two cycles to start and end.
Total                             315,302
================================= ======= =====================================================

The failed searches are the largest row, and they need terminals that hold
bursts and find every free slot of a class blocked by their own guard. The
every_class load of the top-level test worst_plan gives every terminal all
six classes and more CRA bursts than the 4,090 slots on 19 carriers hold.
Once the slots are taken, every later terminal finds each class full and
costs only its read and its writeback in the CRA pass. Both guarantee passes
then visit and unlink every member of the RBDC and VBDC lists without a
search, and the weighted passes find every class full. At full size that
load measured 103,471 cycles, and the first load of worst_plan, which floods
class 5 on 64 carriers, measured 149,512.

At 400 MHz a cycle is 2.5 ns, and at the slow corner a 32-bit add takes about
1.1 ns and a 16 x 16 multiply about 1.5 ns. The wide reductions of the search,
the carrier column select, the MODCOD maximum per class, the reciprocal
multiplies and the read-modify-write forwarding of the two ingest pipelines
are split into pipeline stages.
