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

==== ====================================================== ======== ====================================================== ==========================
ID   Failing case                                           Severity Fix                                                    Covered by
==== ====================================================== ======== ====================================================== ==========================
D1   Lists sent 16 superframes ahead fill two table banks   High     18 table banks, one macro each. ``s_list`` is held     TEST_D1
     and stall the scheduler's plan output                           only for a list 18 or more superframes ahead
D2   A carrier silent from mid-superframe never starts the  High     Banks close by time at n + 1 with a sweep of records   TEST_D2
     window of its last slot, so its bank is never freed             never looked up (GAP), and open bursts close at n + 2
D3   Under ``m_burst`` backpressure LLRs of one burst take  High     Three beats reserved per burst at its start, LLRs      TEST_D3
     the space of another burst's header or trailer                  only beyond all reservations, whole-burst drop
D4   Banks matched on the exact epoch leave none free after Medium   Banks tagged with their first epoch, serial choice of  TEST_D4
     commits in consecutive superframes                              the latest, reference counts, refused writes
D5   W lowered in mid-window ends the window early and      Medium   W latched at each window start                         TEST_D5
     runs the next slot's beats under the old header
D6   Es/N0 from the half-symbol candidate reads ISI as      High     Es/N0 from the 112 pilots after interpolation and      TEST_D6
     noise, about 5 dB low at 15 dB                                  derotation, in the trailer and the report
D7   A MISSED burst's unread payload overruns the ring and  Medium   The rest of a MISSED, NO_EPOCH or LATE window is not   TEST_D7
     reports OVERRUN on every empty slot                             stored
D8   The header fields need about 72 bits                   Medium   Two header beats, three beats reserved per burst       TEST_D8
D9   51 aligned class-2 regions leave no slack for the      Medium   The UW engine wins read conflicts on its pair, and a   TEST_D9
     last region before its ring is overwritten                      region is queued at its last beat
D10  11 class-0 and 53 class-5 carriers overflow the        High     Rings banked by carrier pair and parity, fullest ring  TEST_D10
     class-0 rings under round-robin selection                       first, class-priority region queue
D11  Ring pointers cleared at each window start lose the    High     Continuous rings with the read position in the burst   TEST_D11
     unread tail of the previous burst                               context
D12  Three writers can hit the one context array in one     Medium   Context split by writer, per-symbol state alone in a   TEST_D12
     cycle, and the output queue three beats in one cycle            1R1W array, one output item per cycle
D13  Full load at 204.8 Msym/s cannot be configured on the  Medium   Target at 204.5 Msym/s, the most that the grid         TEST_D13
     class grid                                                      allows, plus the worst mixes
==== ====================================================== ======== ====================================================== ==========================
