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
