.. ============================================================================
.. design_review.rst : faults found in the plan and their fixes
.. ============================================================================

=============
Design Review
=============

1 Findings
==========

The plan of units, storage and rules was checked by working concrete cases
through it. The table below lists each fault that was shown with a failing
case, its severity, the fix taken into the design and the specification, and
the test or run that covers it. Tests are named as in the test lists of the
regression, and a unit named alone stands for its unit testbench.

===== ================================================ ======== ================================================ ==============================
ID    Failing case                                     Severity Fix                                              Test or run
===== ================================================ ======== ================================================ ==============================
R1    A terminal's last burst covers unit 319 of plan  High     The demand entry keeps a unit-319 bit for CRA    edge, edge_guard
      P and plan P+1 places it at unit 0 on another             bursts and one for all bursts. The next plan,
      carrier, leaving no unit to retune.                       when it directly follows, starts the timeline
                                                                with unit 0 marked.
R2    One corrupted hub sync realigns the count, the   High     A disagreeing sync raises TIME_FAULT and is      time_fault, time_jump, oc_seq unit
      next good one realigns it back, and planning              ignored. Two consecutive syncs that agree with
      stops for about a day.                                    each other realign the count.
R3    Output backpressure holds both plan buffers and  High     A target nearer than min_lead is skipped at its  stall, oc_seq unit
      a plan starts and finishes inside its own                 turn, and the deadline is also reached when the
      superframe.                                               target comes within min_lead.
R4    The last class-2 carrier is disabled, the        High     A class is usable only with an enabled carrier   usable_class
      preferred class is still 2 and the CRA is lost            in the plan's bank, and the preferred class is
      while class 1 has room.                                   chosen among usable classes.
R5    Smoothing by right shift stops short of a steady Medium   The smoothed value is an accumulator updated by  esn0, esn0_rules, oc_mcs unit; make synth
      report, and smoothing plus hysteresis for                 one three-input add, and the smoothing and the
      back-to-back reports is a 3.1 ns loop.                    hysteresis sit in successive stages.
R6    The terminal and Es/N0 stores as 8,192-deep      High     Only fields that ingest reads and writes sit in  esn0_rules, oc_term and oc_mcs units; make synth
      two-port arrays need 192 register-file macros.            two-port RAM, packed into 64-bit rows; logon
                                                                fields and RBDC rate and stamp use one-port RAM.
R7    Appending each tid at its list tail rewrites     Medium   The scan runs from the highest tid down and      demand_full (hold and scan cycles), oc_alloc unit
      another row per list and quadruples the scan.             inserts at list heads; closures follow the scan.
R8    Holding every command during the scan drops      Medium   Only logon and logoff wait during the scan, and  cmd_queue
      commands with SLVERR during a logon burst.                the hold window is stated in the specification.
R9    A weight-0 group with demand above its           High     A weight-0 group takes no part in the weighted   weight_zero, oc_alloc unit
      guarantee keeps the weighted pass from ending.            and FCA passes, and a round that changes
                                                                nothing ends the pass.
R10   A faded terminal gets no bursts, so it sends no  High     Payload 0 disables a MODCOD, and a terminal with esn0_rules, usable_class
      reports and never recovers.                               no usable class is served at the most robust
                                                                choice and counted.
R11   A MODCOD stage followed at once by a commit      High     A MODCOD stage completes only when its           stage_commit, oc_cmd unit
      swaps banks before the reciprocal is written.             reciprocal is written, so the drain covers it.
R12   The guard keeps a terminal to every other slot   Medium   No change; the limit is stated in the            edge_guard
      of a carrier, so a class-5 CRA of 6 bursts gets           specification and CRA tests are sized to it.
      5.
S1    Seven reports just above H and one outlier       Medium   H rises to the minimum smoothed value of the run esn0_rules, oc_mcs unit
      raise H to the outlier's level after N reports.           of reports above it, not to the latest value.
S2    Weighted round robin restarts at group 0 in      High     Each weighted pass keeps its start group and the deficit_carry, deficit_guarantee, oc_alloc unit
      every plan and starves the higher groups.                 deficits across plans, restored on abort.
S3    Realignment moves next_target back and plans     High     next_target is kept on realignment when it lies  time_jump, oc_seq unit
      superframes twice, or forward and leaves them             within twice the lead, so the lead and late-skip
      out.                                                      rules absorb the shift.
S4    An expired RBDC request becomes live again when  Medium   The terminal state keeps an RBDC-live bit, which oc_term unit (24-bit wrap)
      the superframe number wraps after 95 hours.               the scan clears at expiry and a request sets.
S5    No rule says when a late complete plan is        Medium   A plan whose superframe has begun before its     stall, oc_out unit
      dropped, so designs disagree on its VBDC.                 first beat is dropped on both streams and its
                                                                VBDC bytes are counted as dropped.
S6    A full response queue stalls the command queue   High     Each accepted command reserves its response      smoke, cmd_queue, oc_cmd unit
      and the drain, so planning stops.                         entry, and CMD_FREE counts both queues.
===== ================================================ ======== ================================================ ==============================
