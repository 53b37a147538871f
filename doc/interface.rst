.. ============================================================================
.. interface.rst : ports, registers, records and ordering rules
.. ============================================================================

=====================================
Oystercatcher-BTP Interface Datasheet
=====================================

1 Function
==========

Oystercatcher-BTP computes the return-link burst time plan of one beam of an
MF-TDMA hub. It keeps up to 8,192 logged-on terminals, a carrier plan of up to
64 carriers in six symbol-rate classes, 16 MODCOD entries and 32 operator
groups. For each superframe it computes a plan of up to 4,096 bursts a fixed
number of superframes ahead of transmission, and emits the plan as a stream of
burst records sorted by carrier and start unit, and as one list of expected
bursts per carrier.

The block has one clock (``clk``, 400 MHz) and one synchronous active-low reset
(``rst_n``). Every input is sampled and every output is driven on the rising
edge of ``clk``. All handshakes are AXI valid-ready: a transfer takes place in
a cycle where both are high, and a source never drops valid or changes data
while valid is high and ready is low.

2 Ports
=======

The ports of ``oc_top`` are listed below. The parameter ``Terminals`` (default
8,192) sets the number of terminal identifiers; a tid at or above it is out of
range.

=================== ====== ===== ===============================================
Port                Dir    Width Description
=================== ====== ===== ===============================================
clk                 in     1     Clock
rst_n               in     1     Synchronous reset, active low
s_axil_aw*          in/out       AXI4-Lite write address (addr 12 bits)
s_axil_w*           in/out       AXI4-Lite write data (32 bits, wstrb ignored)
s_axil_b*           in/out       AXI4-Lite write response
s_axil_ar*          in/out       AXI4-Lite read address (addr 12 bits)
s_axil_r*           in/out       AXI4-Lite read data (32 bits)
s_ingest_tdata      in     64    Ingest message (section 6)
s_ingest_tvalid     in     1     Ingest valid
s_ingest_tready     out    1     Ingest ready
m_plan_tdata        out    128   Plan stream beat (section 10.1)
m_plan_tvalid       out    1     Plan stream valid
m_plan_tready       in     1     Plan stream ready
m_plan_tlast        out    1     Last beat of a plan
m_list_tdata        out    64    Burst-list beat (section 10.2)
m_list_tdest        out    6     Carrier of the list
m_list_tvalid       out    1     Burst-list valid
m_list_tready       in     1     Burst-list ready
m_list_tlast        out    1     Last beat of one carrier list
hub_tick            in     1     One pulse per 64 us unit
hub_sf_sync         in     1     Marks the tick that starts unit 0
hub_sf_number       in     24    Superframe number, valid with hub_sf_sync
irq                 out    1     Interrupt, active high, level
=================== ====== ===== ===============================================

The AXI4-Lite port has no protection signals. It handles one write and one
read at a time. The write address and write data may arrive in either order,
and the write takes effect when both have been taken.

3 Time Base
===========

3.1 Superframe and Classes
--------------------------

A superframe lasts 20.48 ms and holds 320 units of 64 us. A carrier of class
``k`` (0 to 5) runs at 16/2^k Msym/s. Every burst holds 1,024 symbols, so a
burst on a class-``k`` carrier spans ``2^k`` units and starts on a multiple of
``2^k``. A class-``k`` carrier therefore has ``320 >> k`` slots, and the
enabled carriers of a plan may hold at most 4,096 slots in total. The payload
of a MODCOD entry is the number of bytes one burst carries and is the same in
every class.

Es/N0 values are signed 12-bit numbers in units of 1/16 dB. The offset of
class ``k`` is ``10 log10(2^k)`` dB rounded to 1/16 dB, as the table below
gives.

======= ===== ===== ===== ===== ===== =====
Class   0     1     2     3     4     5
======= ===== ===== ===== ===== ===== =====
Offset  0     48    96    144   193   241
======= ===== ===== ===== ===== ===== =====

3.2 Hub Time
------------

``hub_tick`` pulses once per unit. ``hub_sf_sync`` pulses in the same cycle as
the tick that starts unit 0 of superframe ``hub_sf_number``. The block counts
units 0 to 319 and the current superframe ``current_sf`` (24 bits, wrapping),
which is 0 until the first sync.
Superframe numbers are compared serially: ``a`` is at or after ``b`` when
``(a - b) mod 2^24`` is below ``2^23``.

The first sync after reset sets ``current_sf`` to its number and the unit
count to 0, and time becomes valid. A later sync agrees when it comes with the
tick at which the count enters unit 0 and its number equals the new
``current_sf``. A sync that disagrees raises ``TIME_FAULT`` (counter and
interrupt) and is otherwise ignored. When two consecutive syncs, 320 ticks
apart, agree with each other (the second number is the first plus one) but
not with the count, the second realigns the count to its number and unit 0.
``next_target`` is kept when it lies after the new ``current_sf`` and at most
``2 x LEAD`` superframes ahead of it, and becomes ``current_sf + LEAD``
otherwise. Every sync that disagrees with the count raises ``TIME_FAULT``,
including the second sync of a realigning pair, and a sync that comes without
a tick counts as disagreeing. Keeping it means no superframe is planned twice after a small
correction, and the lead and late-skip rules of section 7.1 absorb the shift.
A pending commit stays pending across a realignment.

4 Registers
===========

4.1 Map
-------

The registers are 32 bits wide at the byte addresses below. Bits not listed
read as zero and are ignored on write. A read of an unmapped or misaligned
address, or a write to an unmapped, misaligned or read-only address, returns
SLVERR and has no effect. A read of CMD_PUSH returns 0 with OKAY. ``irq`` and
the status bits follow the events that set them by one cycle. A hub sync that
disagrees shows in IRQ_STATUS and on ``irq`` within four cycles, and a write to
IRQ_STATUS or IRQ_ENABLE acts on ``irq`` within three cycles of its handshake.

======= ============== ===== ===========================================================
Address Name           Type  Description
======= ============== ===== ===========================================================
0x000   ID             RO    0x4F434254
0x004   STATUS         RO    Block status (4.2)
0x008   IRQ_STATUS     W1C   Interrupt causes (4.3)
0x00C   IRQ_ENABLE     RW    Interrupt enables, reset 0
0x010   CMD_ARG0       RW    First command argument, reset 0
0x014   CMD_ARG1       RW    Second command argument, reset 0
0x018   CMD_PUSH       WO    [3:0] opcode, [15:8] tag; pushes a command (section 5)
0x01C   CMD_FREE       RO    [4:0] commands that can still be pushed
0x020   RESP           RO    Read pops a response: [31] valid, [15:8] tag, [7:4] opcode, [3:0] code
0x024   RESP_COUNT     RO    [4:0] responses waiting
0x030   LEAD           RW    [6:0] superframes planned ahead, 1 to 64, reset 16
0x034   MIN_LEAD       RW    [6:0] late limit, 1 to 64, reset 2
0x038   DEADLINE       RW    [23:0] cycle limit of a plan, reset 800,000
0x03C   MCS_CONFIG     RW    [7:0] margin, reset 8; [11:8] hyst_n, reset 4; [14:12] smoothing shift a, reset 2
0x040   ESN0_INIT      RW    [11:0] held Es/N0 at logon, signed 1/16 dB, reset 0
0x044   RBDC_TIMEOUT   RW    [7:0] RBDC request lifetime in superframes, reset 8
0x048   FCA_MAX        RW    [7:0] FCA bursts per terminal and plan, reset 4
0x04C   VBDC_LIMIT     RW    [23:0] backlog limit in bytes, reset 0x0FFFFF
0x050   CURRENT_SF     RO    [23:0] current superframe
0x054   NEXT_TARGET    RO    [23:0] next superframe to plan
0x058   EPOCH          RO    [7:0] epoch of the active bank
0x05C   COMMIT_SF      RO    [23:0] target of the pending commit, [31] commit pending
0x080   Counters       RO    32-bit counters, one word each (4.4)
======= ============== ===== ===========================================================

A write of LEAD or MIN_LEAD outside 1 to 64 returns SLVERR and leaves the
register unchanged. The sequencer uses ``min(MIN_LEAD, LEAD)`` as the late
limit. A ``hyst_n`` of 0 acts as 1. The configuration registers may be written
at any time. LEAD, MIN_LEAD and DEADLINE take effect at the next decision of
the sequencer that reads them, and the other fields at the next report or scan
that uses them. An ESN0 report or VBDC message taken in the 16 cycles before a
write of a field that it uses (the smoothing shift, hyst_n or VBDC_LIMIT) can
be processed with the old or the new value. A margin or RBDC_TIMEOUT written during a scan applies to the
terminals scanned after the write, so that plan can use both values.

4.2 Status
----------

The status bits are listed below.

=== ============== ======================================================
Bit Name           Meaning
=== ============== ======================================================
0   init_done      The terminal store sweep after reset has finished
1   time_valid     A hub sync has been seen since reset
2   plan_active    A plan is being computed (from its start to its end)
3   hold           Ingest is held and logon and logoff wait (7.2)
4   commit_pending A commit has been accepted and has not taken effect
=== ============== ======================================================

4.3 Interrupts
--------------

``irq`` is high while any bit of ``IRQ_STATUS AND IRQ_ENABLE`` is set. Writing
1 to a bit of IRQ_STATUS clears it, except bit 5, which follows the response
queue.

=== ============= ==========================================================
Bit Name          Set when
=== ============= ==========================================================
0   DEADLINE      A plan was aborted to its CRA-only form
1   SKIPPED       A target was skipped as late
2   TIME_FAULT    A hub sync disagreed with the count
3   DROPPED       A complete plan was dropped at emission as late
4   CMD_OVERFLOW  A push was refused because CMD_FREE was 0
5   RESPONSE      The response queue is not empty (level)
6   PLAN_DONE     A plan finished computing
=== ============= ==========================================================

4.4 Counters
------------

Each counter is a 32-bit word at ``0x080 + 4 x index``. Counters wrap and are
cleared only by reset. The last two hold the figure of the most recent plan.

===== ==================== ==================================================
Index Name                 Counts
===== ==================== ==================================================
0     PLANS_DONE           Plans that finished computing
1     PLANS_CRA_ONLY       Plans aborted to their CRA-only form
2     PLANS_SKIPPED        Targets skipped as late
3     PLANS_DROPPED        Complete plans dropped at emission
4     TIME_FAULTS          Hub syncs that disagreed with the count
5     INGEST_DROPPED       Ingest messages dropped
6     VBDC_CLIPPED         VBDC bytes clipped at the backlog limit
7     VBDC_DISCARDED       VBDC backlog bytes discarded at logoff
8     NO_USABLE_CLASS      Scan records with no usable class
9     UNPLACED_CRA         CRA bursts left unplaced
10    UNPLACED_RBDC        RBDC bursts left unplaced
11    UNPLACED_VBDC        VBDC bursts left unplaced
12    UNPLACED_FCA         FCA bursts left unplaced
13    VBDC_GRANTED         VBDC bytes granted in emitted plans
14    VBDC_DROPPED         VBDC bytes granted in dropped plans
15    CMD_OVERFLOW         Pushes refused
16    LAST_PLAN_CYCLES     Cycles from start to end of the last plan
17    LAST_PLAN_RECORDS    Records in the last emitted plan
===== ==================== ==================================================

5 Commands
==========

5.1 Queue
---------

Software writes the arguments to CMD_ARG0 and CMD_ARG1 and then writes the
opcode and a tag to CMD_PUSH, which pushes the command into a 16-entry queue.
Commands execute in order and each produces one response with the same tag and
opcode. Every accepted command reserves its response entry, so execution never
waits for software. CMD_FREE is 16 minus the commands queued or executing minus
the responses not yet read. A push while CMD_FREE is 0 returns SLVERR, is
dropped, sets CMD_OVERFLOW and is counted. Reading RESP while no response waits
returns 0 and pops nothing. A push whose write handshake comes in the same
cycle as the read handshake of the RESP read that frees an entry is refused,
and one a cycle later is taken.

A command is answered within 32 cycles of the later of its push and the answer
of the command ahead of it, except that a LOGON or LOGOFF waits for the sweep
and the hold (sections 5.4 and 7.2) and is answered within 8 cycles of its
store cycle.

5.2 Opcodes
-----------

The opcodes and their argument fields are given below. The checks of each
command are made in the order listed, and the first that fails gives the
result code.

====== ============= ============================================== ============================================
Opcode Command       Arguments                                      Checks
====== ============= ============================================== ============================================
0      NOP           none                                           none
1      STAGE_CARRIER ARG0 [5:0] index, [10:8] class, [16] enable    COMMIT_PENDING; RANGE if class > 5
2      STAGE_MODCOD  ARG0 [3:0] index, [27:16] Es/N0 requirement;   COMMIT_PENDING
                     ARG1 [11:0] payload bytes
3      STAGE_GROUP   ARG0 [4:0] index, [15:8] weight;               COMMIT_PENDING; RANGE if guarantee or
                     ARG1 [12:0] guarantee, [28:16] cap             cap > 4,096
4      COMMIT        ARG0 [23:0] target superframe                  COMMIT_PENDING; COMMIT_LATE; CAPACITY
5      LOGON         ARG0 [12:0] tid, [20:16] group, [26:24]        RANGE if tid >= Terminals or class_min > 5;
                     class_min; ARG1 [15:0] CRA kbit/s,             TID_BUSY if present or leaving
                     [31:16] RBDC maximum kbit/s
6      LOGOFF        ARG0 [12:0] tid                                RANGE if tid >= Terminals; TID_ABSENT if
                                                                    absent or leaving
====== ============= ============================================== ============================================

Any other opcode returns BAD_OPCODE. The result codes are listed below.

==== ==============
Code Name
==== ==============
0    OK
1    COMMIT_LATE
2    COMMIT_PENDING
3    CAPACITY
4    RANGE
5    TID_BUSY
6    TID_ABSENT
7    BAD_OPCODE
==== ==============

5.3 Tables and Commits
----------------------

The carrier, MODCOD and group tables exist in two banks. Stage commands write
the shadow bank, and a plan reads only the active bank. All table entries
reset to zero, which disables every carrier and every MODCOD. A MODCOD with a
payload of 0 is disabled. A STAGE_MODCOD responds only when the entry and its
internal reciprocal have been written.

A COMMIT with target ``X`` is refused with COMMIT_LATE when time is valid and
``X`` is before ``next_target``, and with CAPACITY when the enabled shadow
carriers hold more than 4,096 slots. Before the first hub sync any target is
accepted. An accepted commit is pending until the first plan whose target is
at or after ``X`` starts. At that plan's start the shadow bank becomes the
active bank, the epoch (8 bits, 0 after reset, wrapping) is incremented, and
the new shadow bank is loaded with a copy of the new active bank. While a
commit is pending, stage commands and a second commit are refused with
COMMIT_PENDING.

5.4 Terminals
-------------

LOGON makes a terminal present with its group, lowest allowed class, CRA rate
and RBDC maximum, an empty VBDC backlog, no RBDC request, and a held Es/N0 of
ESN0_INIT (section 8.1). LOGOFF marks a present terminal as leaving. A leaving
terminal stays in every plan whose scan has already passed it and is removed
by the next scan, which settles its last grants, discards its remaining backlog
and counts the discarded bytes. A leaving terminal refuses a new LOGON with
TID_BUSY until that scan has removed it. Commands that reach the terminal store
wait until STATUS.init_done.

6 Ingest Messages
=================

Each 64-bit ingest message carries one report for one terminal, laid out as
below.

======= ========= ==============================================================
Bits    Field     Meaning
======= ========= ==============================================================
63:60   type      1 RBDC, 2 VBDC, 3 ESN0
59:45   reserved  Ignored
44:32   tid       Terminal
31:0    value     RBDC: [15:0] rate in kbit/s. VBDC: [23:0] bytes.
                  ESN0: [11:0] Es/N0 in signed 1/16 dB, [18:16] class measured on
======= ========= ==============================================================

An RBDC message replaces the terminal's request with its rate and stamps it
with ``current_sf``. A message taken within three cycles after the tick that
starts a superframe may be stamped with either superframe. A VBDC message adds
its bytes to the backlog; the sum is clipped at VBDC_LIMIT and the clipped
bytes are counted. An ESN0 message updates the Es/N0 state (section 8.1). A
message of another type, for a tid that is out of range, absent or leaving, or
an ESN0 message with a class above 5, is dropped and counted in INGEST_DROPPED.

``s_ingest_tready`` is low during reset, during the store sweep after reset
(until STATUS.init_done), and during the hold of each plan (section 7.2). It is
also low for exactly one cycle each time a LOGON or LOGOFF reaches the
terminal store, that is each one answered OK, TID_BUSY or TID_ABSENT, because
the command takes that cycle's slot of the store. A LOGON or LOGOFF answered
RANGE does not reach the store and does not lower it. Between two of these
cycles, ready is high for at least one cycle. Otherwise the port takes one
message per cycle, including consecutive messages for one terminal.

7 Plan Computation
==================

7.1 Start and Deadline
----------------------

One plan is computed at a time. A plan for target ``P = next_target`` starts
when time is valid, no plan is being computed, a plan buffer is free, and
``P`` is at or before ``current_sf + LEAD``. When these conditions hold and
``P`` is before ``current_sf + min_lead``, the target is skipped instead: it is counted,
SKIPPED is raised, and ``next_target`` moves on by one. At the first hub sync
``next_target`` becomes ``current_sf + LEAD``. A change of LEAD applies from
the next start: a shorter lead pauses planning until time catches up, and a
longer lead plans the missing superframes back to back.

The deadline of a plan is reached when DEADLINE cycles have passed since its
start (the value at its start is used), or when ``P`` comes to lie before
``current_sf + min_lead``, whichever is first. A plan whose deadline passes
before its FCA pass ends is aborted. The CRA pass always runs to its end, and
the plan is then finished in its CRA-only form: it holds exactly the bursts of
category CRA, DEADLINE is raised and PLANS_CRA_ONLY counts it. Bursts counted
as unplaced before the abort stay counted. The per-group pointers and
round-robin state of section 8.4 return to their values at the plan's start.
LAST_PLAN_CYCLES holds the cycles from a plan's start to its end, and the
target of the specification is 800,000 cycles for 8,192 terminals and 4,096
slots.

7.2 Snapshot and Hold
---------------------

A plan is computed from one snapshot of the terminals and tables, taken in a
single scan. Every command pushed before the start cycle and every ingest
message accepted before it is part of the snapshot, and later ones belong to
the next plan. A command counts as pushed in the cycle after its write address
and data have both been taken, so one whose handshake completes in the cycle
before the start cycle belongs to the next plan.

From the start cycle until the scan ends, ``s_ingest_tready`` is low and
STATUS.hold is set. The block first executes the commands that were queued
before the start, then makes a pending commit take effect (section 5.3), then
scans all terminals in about two cycles per terminal. After the drain, other
commands execute again, but a LOGON or LOGOFF at the head of the queue waits
until the hold ends and holds the commands behind it. For 8,192 terminals the
hold lasts about 18,000 cycles (45 us) in every plan, so the demodulators must
buffer the reports of that window, at most one message per cycle.

The scan, for every tid, settles the VBDC bytes granted by the previous plan
when that plan was finished complete (not aborted) and emitted (section 10.3),
removes a leaving terminal, and evaluates the RBDC request. The previous plan
is always decided for emission or dropping before the scan settles anything,
and the scan waits for that decision if needed.
The request is live in the plan when it has
not expired and ``(T - stamp) mod 2^24 < RBDC_TIMEOUT``, where ``T`` is
``current_sf`` at the plan's start. Its rate is then ``min(rate, rbdc_max)``.
A request found expired stays expired until the next RBDC message renews it.

8 Allocation
============

8.1 Es/N0 Tracking
------------------

The block keeps a smoothed value ``S`` and a held value ``H`` per terminal,
both referred to class 0. A report ``R`` measured at class ``k`` is referred
to class 0 by subtracting the offset of class ``k``, saturated to 12 bits.

``S`` is kept as an accumulator ``acc`` with ``a`` (MCS_CONFIG smoothing shift)
extra fraction bits. The first report after logon sets ``acc = R << a``, and
every later report sets ``acc = acc + R - (acc >>> a)``. ``S`` is ``acc >>> a``
(arithmetic shift), saturated to 12 bits. A steady report therefore gives
exactly that value of ``S`` from above or below.

After each update of ``S``, when ``S`` is not above ``H``, ``H`` becomes ``S``
at once and the run of good reports ends. Otherwise the run count is
incremented and the run minimum becomes the smaller of itself and ``S`` (the
first report of a run sets it to ``S``). When the run count reaches or passes
``hyst_n``, ``H`` becomes the run minimum and a new run begins. ``H`` thus
rises only to a level that every report of the run supported. At logon ``H`` is
ESN0_INIT and no run is open.

8.2 MODCOD and Class Decision
-----------------------------

Each terminal's class and MODCOD are decided in the scan with the plan's active
tables. The estimate for class ``k`` is ``H`` plus the offset of class ``k``,
saturated. MODCOD ``m`` is usable in class ``k`` when its payload is not 0 and
the estimate is at least its requirement plus the margin (MCS_CONFIG). Class
``k`` is usable when ``k`` is at least the terminal's class_min, some MODCOD
is usable in it, and the active bank has at least one enabled carrier of class
``k``. The MODCOD of a usable class is its usable MODCOD of largest payload,
and the preferred class maximises ``payload << (5 - k)`` over the usable
classes. Ties go to the lower index in both choices.

A present terminal with no usable class is served in the highest class from
its class_min up that has an enabled carrier, with the MODCOD of non-zero
payload and lowest requirement (ties to the lower index), and is counted in
NO_USABLE_CLASS. That class is then its only usable class. When no such class
or MODCOD exists, the terminal is counted and gets no bursts. Its
``n_cra`` and ``n_rbdc`` are 0, and it stays in its ALL list and, with a
backlog, in its VBDC list.

With ``p`` the payload of the preferred class's MODCOD, a terminal asks for
``n_cra = min(255, ceil(64 x CRA / (25 x p)))`` CRA bursts, and while its RBDC
request is live ``n_rbdc = min(255, ceil(64 x RBDC / (25 x p)))`` RBDC bursts,
where the rates are in kbit/s. VBDC demand is the settled backlog in bytes.

8.3 Passes
----------

A plan grants capacity in the passes below, in this order. Group totals count
every burst of the group's terminals in the plan, CRA included, and CRA is
never capped. A guarantee is met only from the slots that the CRA pass leaves,
so every guarantee is met only while the CRA of all groups and the guarantees
fit in the enabled slots. Each group keeps three circular lists in ascending
tid order: RBDC (terminals with ``n_rbdc > 0``), VBDC (terminals with a
backlog) and ALL (present terminals).

======================= ==================================== ================================ ===================
Pass                    Visits                               Limit per group                  Grant per visit
======================= ==================================== ================================ ===================
CRA                     Every present tid in ascending order None                             All n_cra bursts
RBDC guarantee          Groups 0 to 31, each round robin     Total up to min(guarantee, cap)  One RBDC burst
                        over its RBDC list
VBDC guarantee          The same over VBDC lists             The same                         One VBDC burst
RBDC weighted           Deficit rounds over RBDC lists       Total up to cap                  One RBDC burst
VBDC weighted           Deficit rounds over VBDC lists       Total up to cap                  One VBDC burst
FCA                     Deficit rounds over ALL lists        Total up to cap, FCA_MAX per     One FCA burst
                                                             terminal
======================= ==================================== ================================ ===================

CRA burst ``i`` of a terminal (0 to ``n_cra - 1``) targets unit
``floor(i x 320 / n_cra)``, and every other burst targets unit 0. A VBDC
burst grants ``min(p, bytes left)``, with ``p`` the payload of the MODCOD it
is placed with.

Each burst tries the terminal's preferred class first and then each higher
class that is usable and not blocked, with that class's MODCOD. A class in
which the burst finds no fit is blocked for that terminal for the rest of the
plan. A burst that fits in no class is counted as unplaced in its category.
In the CRA pass every remaining CRA burst of a terminal whose classes are all
blocked is counted as unplaced. In the other passes a terminal is unlinked
from the list being walked when its demand of that pass is met or all its
usable classes from its preferred class up are blocked. A visit to a terminal
whose usable classes were all blocked before the visit unlinks it and counts
no unplaced burst. A class with no free slot left counts as blocked without a
search. FCA_MAX is taken at the start of the computation.

8.4 Round Robin
---------------

A list is walked from its cursor. At plan start the cursor of each of a group's
lists is the first member whose tid is at or after the group's persistent
pointer for that list. A cursor carries over from the guarantee pass to the
weighted pass of the same list. When a plan finishes complete, each pointer
becomes the tid of the member that the walk moved to after the last member
granted a burst from that list (that member itself when its grant emptied the
list), and stays unchanged when none was.

A guarantee pass serves groups 0 to 31 in turn, and each group until its total
reaches ``min(guarantee, cap)`` or its list is empty. A guarantee pass goes on
when every class is full, and each member it visits then counts one unplaced
burst and is unlinked.

A weighted pass runs rounds over the groups. It starts each plan at its own
persistent start group. In a round, each group with weight above 0, a non-empty
list and a total below its cap has its deficit raised by its weight and is then
visited while its deficit is at least 1, its list is not empty and its total is
below its cap. A visit that places a burst costs one unit of deficit and a
visit that places nothing costs none. A deficit is cleared when its list
empties, in the guarantee pass of that list as well as in the weighted pass. A
list that is empty from the plan's start keeps its deficit. A deficit is a
16-bit count that saturates at 65,535. The pass ends when no group can be
served, when every class has no free slot (checked before each visit and before
a deficit is raised), or after a full round that neither places nor unlinks
anything. The start group of the next plan's pass is then the group after the
last group visited, and the deficits are kept. A group with weight 0 takes no
part in the weighted and FCA passes. The start groups and deficits of an
aborted plan return to their values at its start, like the pointers.

9 Placement
===========

A burst of class ``k`` fits at start ``s`` (a multiple of ``2^k``) when some
enabled carrier of class ``k`` is free at slot ``s`` and the terminal's
timeline marks none of units ``s`` to ``s + 2^k - 1``. The timeline of a
terminal marks every unit of its earlier bursts in the plan and one unit of
guard on each side, clipped to 0 to 319, so two bursts of one terminal, on one
carrier or on two, are always at least one unit apart. A terminal takes at
most every other slot of a carrier, and a class-5 terminal fits at most five
bursts in a superframe.

The earliest fit is the smallest start at or after the target unit at which
the burst fits, and otherwise the smallest start from unit 0, so the search
wraps once. Among the free carriers of class ``k`` at that start, the lowest
index is taken.

The guard also spans the superframe boundary. When the plan for ``P`` directly
follows the previous computed plan ``P - 1`` and that plan placed a burst of
the terminal covering unit 319, the terminal's timeline in ``P`` starts with
unit 0 marked. When plan ``P - 1`` was finished in its CRA-only form, only its
CRA bursts count.

Every carrier's slots are numbered from its slot base, the number of slots of
the enabled carriers of lower index. A burst at start ``s`` on carrier ``c``
occupies slot ``base[c] + s / 2^k``, so slot order is carrier order and then
start order.

10 Output Streams
=================

10.1 Plan Stream
----------------

Every finished plan is emitted on the plan stream as one packet: a header beat
followed by one record beat per burst in slot order, so the records are sorted
by carrier and then by start. TLAST marks the last beat, which is the header
when the plan has no burst. A CRA-only plan carries only its CRA bursts. The
header beat is laid out as below.

======= ========= ===========================================
Bits    Field     Meaning
======= ========= ===========================================
127:124 kind      1
119:96  sf        Target superframe
95:88   epoch     Epoch of the tables used
80      cra_only  Plan was finished in its CRA-only form
76:64   records   Number of record beats that follow
63:0    enabled   Enabled carriers of the plan, bit per carrier
======= ========= ===========================================

The record beat is laid out as below. Reserved bits are 0.

======= ========== ===========================================
Bits    Field      Meaning
======= ========== ===========================================
127:124 kind       2
119:96  sf         Target superframe
95:88   epoch      Epoch of the tables used
76:64   tid        Terminal
61:56   carrier    Carrier
48:40   start      Start unit
34:32   class      Class of the carrier
27:24   modcod     MODCOD index
17:16   category   0 CRA, 1 RBDC, 2 VBDC, 3 FCA
11:0    vbdc_bytes Bytes granted by a VBDC burst, else 0
======= ========== ===========================================

10.2 Burst-List Stream
----------------------

For every plan emitted, the burst-list stream carries one list for each
enabled carrier of the plan, in carrier order. A list is a header beat followed
by one record per burst of that carrier in start order, with ``m_list_tdest``
set to the carrier on every beat and TLAST on the last beat of the list. A
carrier without a burst sends its header alone. The lists of a CRA-only plan
carry only its CRA bursts, and their headers count only those. The list header beat is laid
out as below.

===== ========== ==============================
Bits  Field      Meaning
===== ========== ==============================
63:60 kind       1
55:32 sf         Target superframe
31:24 epoch      Epoch
18:16 class      Class of the carrier
8:0   records    Record beats that follow
===== ========== ==============================

The list record beat is laid out as below. Reserved bits are 0.

===== ========== ==============================
Bits  Field      Meaning
===== ========== ==============================
63:60 kind       2
44:32 tid        Terminal
24:16 start      Start unit
11:8  modcod     MODCOD index
1:0   category   Burst category
===== ========== ==============================

10.3 Emission Order and Late Plans
----------------------------------

Plans are emitted in target order on both streams, and the two streams take
backpressure independently. The block holds two plan buffers. A stream has
finished a plan from the first cycle in which it offers the plan's last beat,
whether or not the sink has taken it. A buffer is freed when both streams have
finished its plan, and a plan can start only into a free buffer, so output
backpressure can delay planning until targets are skipped as late.

Each plan is decided, to be emitted or dropped, by the first stream that has
finished every plan before it. When the plan has been handed off by then, the
decision is taken in the cycle after that stream first offers the last beat of
the plan before, and otherwise four cycles before that stream first offers the
plan's first header beat. When ``current_sf`` is at or after the plan's target
in that cycle, the plan is dropped on both streams, counted in PLANS_DROPPED
with its VBDC bytes in VBDC_DROPPED, and DROPPED is raised. Otherwise the plan
is emitted whole on both streams, however late the sinks take its beats. A
dropped plan is never settled, so its VBDC grants stay in the live backlogs of
their terminals and later plans grant those bytes again. A terminal that
leaves at a scan after a dropped plan has its whole backlog discarded and
counted in VBDC_DISCARDED, the dropped grants included. A plan is always
decided before the scan of the next plan settles anything.

Clipping applies to the live backlog, which still holds bytes granted by an
emitted plan that no scan has settled yet. When VBDC_LIMIT is lowered below
such a backlog, settlement stops at zero, and the bytes that it cannot take
are counted both as granted and as clipped. VBDC conservation reads as below,
modulo 2^32, whenever no plan is waiting for emission.

.. code-block:: text

    bytes in + shortfall = VBDC_GRANTED + VBDC_DISCARDED + VBDC_CLIPPED
                           + net backlog

For each terminal, let U be the bytes granted to it by plans already emitted
and not yet settled, and B its live backlog. The net backlog is the sum of
max(0, B - U) over the terminals. The shortfall is the sum of the bytes that
settlements found missing so far plus the sum of max(0, U - B). VBDC_DROPPED
has no term in the identity, because the bytes of a dropped plan return to
the backlog.

10.4 Stream Rates
-----------------

Both streams read a plan from the same buffer, which gives one entry per cycle
between them, and they take turns in the cycles in which both read. A stream
whose sink holds TREADY high therefore ends every plan within the bounds
below. R is the records field of the plan header and C the number of enabled
carriers of the plan. A bound counts the cycles from the transfer of the
plan's first beat on that stream (the plan header, or the header of the first
list) to the transfer of its last beat on that stream, and holds whatever the
other sink does. The tighter bound applies when the other sink holds TREADY
low from before either stream transfers a beat of the plan until the bounded
stream has ended it.

The bounds are given below, with their values for the largest plan that the
class grid allows (4,090 records on all 64 carriers).

========== ======================== ============== ============
Stream     Other sink               Bound (cycles) Largest plan
========== ======================== ============== ============
Plan       Any                      2R + 4         8,184
Plan       TREADY low throughout    R + 8          4,098
Burst list Any                      2R + C + 3     8,247
Burst list TREADY low throughout    R + C + 7      4,161
========== ======================== ============== ============

A plan without records is a header alone on the plan stream. A plan without
an enabled carrier (C = 0) sends no beat on the burst-list stream, which has
ended that plan at the plan's hand-off, so its buffer is freed when the plan
stream has ended it. The largest bound
is about a thousandth of a superframe, so with both sinks ready a stream
has ended the previous plan long before the next plan's superframe begins, and
the shared buffer does not make a plan late.

11 Ordering Outcomes
====================

The outcomes below hold wherever two activities meet on one piece of state.

====================================================== ==========================================================
Case                                                   Outcome
====================================================== ==========================================================
Ingest before a plan's start cycle                     In that plan's snapshot
Ingest in or after the start cycle                     In the next plan's snapshot
Command whose handshake completes two or more cycles   In that plan's snapshot
before the start cycle
Command whose handshake completes in the cycle before  In the next plan's snapshot
the start cycle, or later
Commit whose handshake completes in the cycle before   Checked against ``P + 1``; a target of ``P`` is COMMIT_LATE
the start cycle of plan ``P``, or in it
LOGON or LOGOFF during the hold                        Waits until the hold ends, then executes in order
Other commands during the hold                         Execute after the drain, before the scan ends
Logoff while a plan computes                           Terminal stays in that plan and leaves at the next scan
Ingest for a leaving terminal                          Dropped and counted
Two ingest messages for one terminal in consecutive    Both applied, in order
cycles
VBDC granted in a plan                                 Settled by the next scan when the plan finished complete
                                                       and was emitted
VBDC granted in an aborted plan                        Never settled (a CRA-only plan holds no VBDC burst)
VBDC granted in a plan dropped as late                 Never settled. The bytes stay in the backlog and are
                                                       granted again (10.3)
Next scan before the previous plan is decided          Waits for the decision to emit or drop that plan (7.2)
RBDC renewal in the superframe its request expires     The renewal's stamp decides; the request is live again
Realignment of the time count                          Section 3.2; pending commits stay pending
LEAD written while a plan computes                     Applies from the next start
ESN0_INIT written while a LOGON is queued or executing The LOGON takes the old or the new value (the order is
                                                       free). A LOGON pushed after the write takes the new one
Ingest message and a write of MCS_CONFIG or VBDC_LIMIT  The message takes the old or the new value of the fields
up to 16 cycles after it                               that it uses
Plans completed while output is stalled                Emitted in target order, or dropped as late (10.3)
====================================================== ==========================================================

12 Reset
========

The block has one clock domain, so ``rst_n`` resets all of it. The reset is
synchronous: from the first rising edge of ``clk`` at which ``rst_n`` is low,
and for as long as it stays low, every ready and valid output is low and
``irq`` is low, so no transfer is accepted on any port. Before that first edge
the outputs are undefined. After reset the registers hold their reset values,
the tables are zero, time is not valid, and the terminal store sweeps every
record to absent. The AXI4-Lite port accepts transfers from the first cycle
after reset. Commands that need the terminal store wait in the queue until the
sweep ends, and ``s_ingest_tready`` stays low until then. The sweep takes
about ``Terminals / 2`` cycles. A plan in progress, a plan waiting for
emission and every pending commit are lost at reset, and the output streams
restart with a new plan.
