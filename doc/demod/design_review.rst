.. ============================================================================
.. design_review.rst : burst demodulator plan review findings
.. ============================================================================

=======================================
Oystercatcher Burst Demodulator Review
=======================================

1 Plan Review
=============

The plan of the burst demodulator was reviewed before its design by
reviewers who had only the requirements and the plan. They worked concrete
cases through it in ordinary operation, at limits, errors and mode changes,
and against its budgets. Each finding below gives the failing case, its
severity, the fix taken into the plan and the test or run that covers it.

==== ====================================================== ======== ====================================================== ==============================
ID   Failing case                                           Severity Fix                                                    Covered by
==== ====================================================== ======== ====================================================== ==============================
D1   Lists sent 16 superframes ahead fill two table banks   High     18 table banks, one macro each. ``s_list`` is held     list_lead, list_hold
     and stall the scheduler's plan output                           only for a list 18 or more superframes ahead
D2   A carrier silent from mid-superframe never starts the  High     Banks close by time at n + 1 with a sweep of records   silent
     window of its last slot, so its bank is never freed             never looked up (GAP), and open bursts close at n + 2
D3   Under ``m_burst`` backpressure LLRs of one burst take  High     Three beats reserved per burst at its start, LLRs      output_stall, output_drop
     the space of another burst's header or trailer                  only beyond all reservations, whole-burst drop
D4   Banks matched on the exact epoch leave none free after Medium   Banks tagged with their first epoch, serial choice of  epoch_steps, epochs
     commits in consecutive superframes                              the latest, reference counts, refused writes
D5   W lowered in mid-window ends the window early and      Medium   W latched at each window start                         window_write
     runs the next slot's beats under the old header
D6   Es/N0 from the half-symbol candidate reads ISI as      High     Es/N0 from the 112 pilots after interpolation and      esn0_sweep
     noise, about 5 dB low at 15 dB                                  derotation, in the trailer and the report
D7   A MISSED burst's unread payload overruns the ring and  Medium   The rest of a MISSED, NO_EPOCH or LATE window is not   missed, false_detect
     reports OVERRUN on every empty slot                             stored
D8   The header fields need about 72 bits                   Medium   Two header beats, three beats reserved per burst       Scoreboard, every burst of
                                                                                                                            every test
D9   51 aligned class-2 regions leave no slack for the      Medium   The UW engine wins read conflicts on its pair, and a   worst_mix_b
     last region before its ring is overwritten                      region is queued at its last beat
D10  11 class-0 and 53 class-5 carriers overflow the        High     Rings banked by carrier pair and parity, fullest ring  worst_mix_a, worst_mix_b
     class-0 rings under round-robin selection                       first, class-priority region queue
D11  Ring pointers cleared at each window start lose the    High     Continuous rings with the read position in the burst   worst_mix_a, worst_mix_b,
     unread tail of the previous burst                               context                                                overrun
D12  Three writers can hit the one context array in one     Medium   Context split by writer, per-symbol state alone in a   Track checker assertions
     cycle, and the output queue three beats in one cycle            1R1W array, one output item per cycle                  a_beat_state_hazard,
                                                                                                                            a_pilot_state_hazard and
                                                                                                                            a_nco_one_writer, full_load,
                                                                                                                            worst_mix_a, worst_mix_b
D13  Full load at 204.8 Msym/s cannot be configured on the  Medium   Target at 204.5 Msym/s, the most that the grid         full_load, worst_mix_a,
     class grid                                                      allows, plus the worst mixes                           worst_mix_b
==== ====================================================== ======== ====================================================== ==============================

The names in the last column are tests of the demodulator's top-level test
list and checker assertions bound into the design. The scoreboard compares
both header beats and the trailer of every burst bit for bit with the
reference model. The worst-mix tests also measure the occupancy of every ring
on the internal window and region buses, and fail when it exceeds the bound
of the datasheet.

2 Review of the Later Changes
=============================

After the algorithm had been measured on the channel model, the datasheet
and the RTL were changed and checked by tests in these parts: the timing
fraction mapped through the table MU, the gain scaled by the pulse height
PULSE, the Es/N0 estimate from the pilot block sums, the reset value of KI,
and the window start on a beat that cuts the open window, with the second
region that such a cut queues. These changes were reviewed afterwards
against sections 4.1, 5.3, 5.4, 7.2, 7.3, 7.4 and 7.6 of the datasheet. The
review read the UW engine's back end and timing divider, the pilot loop and
Es/N0 stages of the symbol pipeline with its gain step, the
power-to-decibel converter, the window start and cut of the ingest, the
region queue, and the matching parts of the reference model. It did not
read the correlator, the candidate scan, the carrier choice and
interpolator of the symbol pipeline, the demapper, the output, the plan and
list units or the proofs, and it ran no synthesis, so stage lengths were
judged from the RTL alone.

Several checks found no fault. MU and PULSE were recomputed from the
raised-cosine pulse of roll-off 0.2 and agree with the datasheet, the RTL
and the model. The divider's quotient cannot exceed 32, because the
earliest maximum gives a slope of at most the curvature. The widths of the
gain product, the pilot sums S and Q2, their differences and the
power-to-decibel input hold for every pilot at full scale, and each stage
of the changed paths holds at most one multiply or one wide add. The new
findings are listed below, numbered on from the plan review, with section
numbers of the datasheet.

==== ====================================================== ======== ====================================================== ==============================
ID   Failing case                                           Severity Fix                                                    Covered by
==== ====================================================== ======== ====================================================== ==============================
D14  A burst up to a quarter symbol inside either window    High     Fixed. At an edge the fraction is taken from the inner timing_edge seeds 401 and 404,
     edge, a legal offset, takes the edge candidate (p^ = 0          neighbour's ratio to the best candidate through the    402 and 405 as controls, and
     or 4W). Its fraction is 0, so its symbols are taken up          table EDGE (7.2)                                       the edge phase of the UW unit
     to a quarter symbol off the pulse peak                                                                                 test
D15  A skip that lands on the next window start while the   Medium   Fixed. A start no longer waits for a queued region,    cut_busy, cut_sweep,
     old window's region is searched: the start is refused,          and one that finds the last window unsettled is held   held_start seeds 406, 407 and
     and the record leaves as GAP at the bank close instead          with its beats stored until that window has sent its   409
     of being searched                                               region and end (Design 3.2)
D16  A cut queues two regions of one carrier while a region Medium   Open. Prove the bound with two pushes per carrier, one gap_start runs the case, the
     of another carrier waits. The proven wait bound and             region time longer. A held start (Design 3.2) adds a   bound is not checked
     its simulation check leave this out                             case, as a window that reached its UW region during
                                                                     its hold queues it as soon as the old one is decided
D17  LOOP_GAIN is stated stable for KI of 8 and more. By    Low      Partly fixed. 7.4 states that the loop is stable for   None, worked from the rules of
     the rules of 7.4 the loop is stable from KI = 5 (KP of          KI of 5 and more at KP = 1. The register still takes   7.4
     1 or more), and the register takes KI of 0 to 4, where          KI of 0 to 4
     it is unstable
D18  MU is said to come from the noise-free metric. The     Low      Fixed. 7.2 says that MU and EDGE come from the squared The scoreboard, on the timing
     squared pulse alone gives the table, the metric of the          pulse                                                  field of every burst
     reset UW with its own interference differs at f = 4,
     10 and 22
D19  The 16-bit saturation of the pilot sum A cannot act,   Low      Open. State the bound in 7.4 and drop the saturation   None, the branch is
     because z conj(p) has components of at most 4,094, so                                                                  unreachable
     A stays within 32,752. The RTL carries a compare and a
     multiplexer that never switch
==== ====================================================== ======== ====================================================== ==============================

The edge bursts of D14 were sent on six class-0 carriers at W = 8, 192
bursts per run, and the RTL matched the reference model bit for bit on
every one. Their figures, measured by ``make test-demod`` on the timing_edge
lines of the test list before and after the fix, are given below. Uniform
offsets put a share of 1 / (4W) of the bursts into the edge bands, 3 % at
W = 8.

==================== ================ ============ ================ ============== ============
Band inside the edge Burst            Timing RMS   Es/N0 mean error Bit error rate RTL
==================== ================ ============ ================ ============== ============
0.05 to 0.20 symbol  QPSK, 15 dB      0.136 symbol -4.93 dB         0.00028        before fix
0.05 to 0.20 symbol  QPSK, 15 dB      0.027 symbol -0.31 dB         0              after fix
0.30 to 0.45 symbol  QPSK, 15 dB      0.022 symbol -0.24 dB         0              after fix
0.05 to 0.20 symbol  16APSK, 15.25 dB 0.131 symbol -4.81 dB         0.0449         before fix
0.05 to 0.20 symbol  16APSK, 15.25 dB 0.026 symbol -0.31 dB         0.0085         after fix
0.30 to 0.45 symbol  16APSK, 15.25 dB 0.022 symbol -0.21 dB         0.0079         after fix
==================== ================ ============ ================ ============== ============

In cut_busy the beat after the last UW-region beat of slot 0 carries the
index of the window start of slot 1 while slot 0's region is searched, and
cut_sweep moves that cut over offsets 8 to 20 and 84 to 96 on twelve
carriers. held_start starts a window behind an unanswered lookup (seed 406)
and behind a window that cannot yet queue its skipped region (seed 407),
ends such a window by a skip (seed 409), and starts two windows in a row
behind a searched region (seed 408). The last window's burst is searched and
demapped with status OK in each of them except seed 409, where the skipped
window's burst leaves with GAP, and every burst matches the reference model
bit for bit.

The loop of D17 was taken one pilot block at a time: with Kp = 2^-KP and
g = 64 / 2^KI its error follows z^2 - (2 - Kp - g) z + (1 - Kp), which is
stable while g is below 4 - 2 Kp.

3 Review of the Held Window Start
=================================

The held window start that fixes D15 changed section 3.2 of the design, so
the changed plan was checked from the requirements, the design and the
datasheet alone, without the RTL. Its cases of a held start cut or overrun,
a bank close during a hold, the halves of the burst store, ring occupancy
with held beats and the promotion order found no fault. The findings are
listed below.

==== ====================================================== ======== ====================================================== ==============================
ID   Failing case                                           Severity Outcome                                                Covered by
==== ====================================================== ======== ====================================================== ==============================
D20  A held start looks up its slot only at its promotion,  Medium   Fixed by the window pool (section 4): every start      start_late, storm_late
     which an earlier region of the carrier can delay to             makes its lookup at its first beat
     about 2,800 cycles at W = 8, so a record taken after
     200 cycles is found instead of being LATE (5.3)
D21  A second start while a start is held drops the held    Medium   Fixed by the window pool (section 4): every window     held_start seed 408,
     one, whose record leaves with GAP at the bank close,            waits in its carrier's list in slot order              start_order, storm
     out of slot order and long after its last beat (5.3,
     6.3)
==== ====================================================== ======== ====================================================== ==============================

The held window start also let a carrier end a third window while the
pipeline still waited for the UW estimate of its first, which overflowed the
pipeline's queue of two window ends (start_ends). The window pool of section
4 replaced it.

4 Review of the Window Pool
===========================

The window pool replaced the held window start in section 3.2 of the design.
Its plan was checked from the requirements, the design and the datasheet
alone, before its RTL was written, and was fixed from the findings below.
The cases that found no fault were the end-queue bound of two per carrier,
slot order, the bound of 237 pool entries in use, the 200 cycles of
datasheet 5.3 with a full lookup queue, deadlock, the throughput of the
region, end and refill servers, an overrun at a window's first beat, the
bank close and the n + 2 sweep during long lists, and reset.

==== ====================================================== ======== ====================================================== ==============================
ID   Failing case                                           Severity Outcome                                                Covered by
==== ====================================================== ======== ====================================================== ==============================
D22  A start wrote the old window's fields into its pool    High     Fixed. A window writes its entry only while it holds   pool_reuse
     entry after the region's pop had freed it, so another           it, which a bit per carrier tracks, and the links sit
     carrier's waiting window took foreign fields                    in an array of their own
D23  A cut of a head that was still the open window left    High     Fixed. That start copies the window into the head      pool_head_cut, start_order
     the head's end count in no flop, so the end was never           flops, so the count shown stops at its end from the
     sent or the pipeline read the next window's first               next cycle on
     beat as the old burst's
D24  With nearly every beat a window start at full grid     Medium   Fixed by the two-port burst table (section 5): the     rate_grid
     load (0.511 starts a cycle), the lookup queue fills             plan unit takes a lookup every cycle, so the queue
     after about 5,900 cycles, starts are refused and                never fills while the side output takes NO_EPOCH
     lookups pass the 200 cycles of 5.3                              bursts (D33)
D25  An undetected UW reported after its window was cut     Medium   Fixed. The result ends the open window only while a    pool_late_miss
     ended the carrier's newer open window                           flag marks it as the searched one. A cut in the same
                                                                     cycle decides
D26  An answer without a window burst did not end the       Medium   Fixed. A miss, a NO_EPOCH burst or a burst without     pool_no_record
     window, so its beats filled the ring and the next               reservation ends the open window and frees its entry
     burst overran
D27  A miss answer and a start of the same carrier in one   Medium   Fixed. The start wins and the missed window's beats    pool_meet
     cycle both wrote the stored count                               stay unused
D28  Beats of a window answered as a miss after its         Low      Fixed. Lookups are answered within six cycles, and     rate_miss, jitter_pairs,
     carrier's next start stay in the ring, so a carrier             the full test measures from the oldest beat still      jitter_fast, jitter_mix
     without bursts can overrun after 128 of them                    needed (section 5, D35)
D29  The bank close can send a record whose lookup is still Medium   No fault. Such a record leaves once, with GAP at the   close_queue
     queued in the ingest, and the lookup then finds it              close or as a window group
     again (6.3)
D30  A lookup of a slot whose list is not written that far  Medium   No fault. The record taken later leaves only as a      unwritten_slot
     can find a record of the bank's earlier superframe              LATE burst, and no earlier record appears
D31  Lookups first on the bank can hold s_list_tready low   Low      Fixed by the two-port burst table (section 5): lists   list_tready, table_small
     past the 320 / 2^class cycles per list of 6.2 while             have the write port alone and write empty slots a
     many carriers start windows in the bank being written           pair a cycle
==== ====================================================== ======== ====================================================== ==============================

The window-start storms (storm, storm_region, storm_late, storm_stall,
storm_sweep and storm_reset) cut a window in each of 10 to 30 slots after a
searched burst on twelve carriers, with output backpressure, late records,
a move of two superframes and a reset among them, and check every group
against the reference model.

5 Review of the Two-Port Burst Table
====================================

The two-port burst table replaced the single-port banks of section 3.1 of
the design, so that lookups take a request every cycle, lists have the write
port alone, and whether a slot was looked up is kept in marks beside the
table; and the ring's full test of section 3.2 now measures from the oldest
beat still needed. Its plan was checked from the requirements, the current
design, the datasheet and the failing cases alone, before its RTL was
written, and was fixed from the findings below. The cases that found no
fault were the bound of s_list_tready with lists written a pair a cycle,
pairs never spanning two carriers (every base is even), the lookup rate
against the input's start rate, stale entries across bank reuse and reset,
the 241 pool entries in use at most, and the free time of one bank closed
alone.

==== ====================================================== ======== ====================================================== ==============================
ID   Failing case                                           Severity Outcome                                                Covered by
==== ====================================================== ======== ====================================================== ==============================
D32  A second window start at a slot already looked up (a   High     Fixed. A lookup finds a record only when its slot      review4_repeat
     skip after WINDOW was written lower lands on the new            comes after its carrier's last window start looked
     offset 16 - W of that slot) would find its record               up in that superframe; otherwise it reads nothing
     again, since lookups no longer clear the table
D33  NO_EPOCH bursts that the side output holds back stop   High     Open. Outside the three causes this change mends;      README known issue
     lookups: a NO_EPOCH burst waits while its carrier has           lookups still wait while the NO_EPOCH queue is full
     a group open, and in a superframe without a MODCOD
     bank, storms find NO_EPOCH bursts faster than the
     output's one beat a cycle takes their three beats;
     the lookup queue then fills and starts are refused.
     A LATE record waits for the side output with
     s_list_tready low in the same way
D34  A record of a pair's second slot would rewrite the     Medium   Fixed. The writer keeps the entry as written (zero for review4_late_pair, table_pairs
     pair with a LATE record of its first slot, which the            LATE), cleared at each header, and every lookup in
     close then sent again                                           range marks its slot, written or not
D35  Giving back the beats of a window without a burst      Medium   Fixed. The full test measures from the oldest beat     jitter_pairs, jitter_fast,
     relied on the answer coming before the carrier's next           still needed (design 3.2), so such beats hold no ring  jitter_mix, rate_miss
     start, which only beats at the class rate's spacing             space once the carrier's older windows are done with
     give
D36  A beat that moves cur back to a superframe whose bank  Medium   Open. Outside the three causes this change mends       README known issue
     is closing lets a list of that superframe take a
     second bank
D37  The close of a bank waits for a list still being       Medium   Open. Outside the three causes this change mends       README known issue
     written into it and for the side output, which takes
     a burst every three cycles, so two banks closing
     together, a bank with many records never looked up or
     a list source that stops within a list can pass the
     4,400 cycles of 6.2
D38  A read-modify-write of the marks needs forwarding      Medium   Fixed. Marks are written with a bit mask and never     Plan checker model of the
     whose depth depends on the stages added for timing,             read by lookups; the first write of a word since the   marks, table_reuse
     and the cycle of the entry pick was crowded                     bank was freed writes the whole word. Each bank picks
                                                                     its entry and mark before the choice among banks
D39  A lookup that reads the word being rewritten depends   Medium   Fixed. It takes the word written                       review4_collide, plan checker
     on what the macro returns on a collision
D40  The record write ran from the list port and the        Medium   Fixed. The table write is registered a cycle after     make synth-demod
     ingest's lookup queue through the LATE test to the              the beat, and the LATE test counts the request on
     table write enable                                              offer in the cycle before
D41  The table takes 306 register-file macros (28 of 64     Medium   Open. Taken for the two ports; 83,382 um2 of macros    Not laid out
     bits unused), a placement and pin-access risk                   against 120,739 before. The demodulator is not laid
                                                                     out yet
D42  A held record could pair across lists of one carrier   Low      Fixed with D34: the held entry is cleared at each      review4_partner
     and base in two superframes                                     header
D43  The LATE test must see a start no later than that      Low      No fault. It counts the request on offer               review4_collide
     start's table read
D44  The last window start of a carrier keeps only the      Medium   Open. Found while building the table; outside the      README known issue
     8-bit superframe tag, so after 129 to 255 superframes           three causes
     without a start of the carrier its next list's
     records are LATE and its first lookup finds no record
==== ====================================================== ======== ====================================================== ==============================

The tests of this change were written from the datasheet by verifiers who
did not read the RTL: rate_grid, rate_miss and the TREADY checks of
list_tready from the three failing inputs (each failed on the single-port
table), the table tests (pairs, close, reuse, small lists during a storm,
reset), the review cases above, and the jitter tests, which storm at uneven
spacing and at twice a carrier's rate (each failed on the old full test).
