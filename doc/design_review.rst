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
S5    No rule says when a late complete plan is        Medium   A plan whose superframe has begun before its     stall, vbdc_drop, oc_out and oc_alloc units
      dropped, so designs disagree on its VBDC.                 first beat is dropped on both streams and
                                                                counted. The next scan settles only an emitted
                                                                plan and waits for the decision, so the VBDC
                                                                grants of a dropped plan stay in the backlogs
                                                                and are granted again.
S6    A full response queue stalls the command queue   High     Each accepted command reserves its response      smoke, cmd_queue, oc_cmd unit
      and the drain, so planning stops.                         entry, and CMD_FREE counts both queues.
===== ================================================ ======== ================================================ ==============================

2 Review of the Timing and Accounting Changes
=============================================

The pipelining for 400 MHz, the exact clipped-byte count, the one-step count
of unplaced bursts and the stream rate bounds changed the plan, so the changed
plan was checked again from the requirements and the plan alone. The table
below lists each case that was raised, its severity as raised, the outcome and
the test or run that decides it. A case marked as no fault was worked through
the RTL and is now reached by the named directed test, and the plan text was
made exact where it left the case open.

===== ================================================ ======== ================================================ ==============================
ID    Failing case                                     Severity Outcome                                          Test or run
===== ================================================ ======== ================================================ ==============================
T1    The next list member is read ahead while the     High     No fault. No member is fetched ahead while the   oc_alloc unit (short lists)
      current member's visit is in flight, so a list            next pointer names the member in flight or a
      of one member is visited with a stale entry and           writeback is written, and an unlinked pointer is
      over-granted.                                             forwarded to the member fetched ahead.
T2    VBDC conservation counted at a plan start        Medium   Specification fault, fixed. The balance is       vbdc_limit, demand_load
      counts bytes granted by an emitted plan both as           stated with the net backlog and the shortfall
      granted and in the backlog until the next scan.           per terminal, whenever no plan waits for
                                                                emission.
T3    A plan with no enabled carrier has no list beat, High     No fault. The list stream ends such a plan at    no_carrier, oc_out unit
      so its buffer is never freed and planning stops.          its hand-off without a beat. The specification
                                                                now says so.
T4    The guarantee and weighted passes decide the     Medium   No fault. The next visit is decided in the       oc_alloc unit (group state)
      next visit from group state one cycle old and             writeback cycle from flags that already count
      over-grant past a cap, deficit or emptied list.           the response.
T5    One candidate per group of 32 slots cannot give  Medium   No fault. Each group keeps a fit at or after the oc_place unit (target in group)
      the earliest fit when the target lies inside a            target and its lowest fit, and the first group
      group.                                                    with a fit at or after the target wins.
T6    A report of a row partner overwrites the record  Medium   No fault. The logon record passes through the    oc_mcs unit (logon forwarding)
      that a LOGON initialises in the Es/N0 store.              report pipeline with the same forwarding.
T7    The stream rate bounds rest on a first-record    Medium   No fault. The plan now gives the latency chain   stream_rate, oc_out unit
      latency that the plan does not show.                      from the header to the first record, and the
                                                                bounds are reached exactly at full size.
T8    Whether scan requests count as operations in     Medium   No fault. Only commands and ingest block a scan  demand_full (16,439-cycle
      flight in oc_term decides between a 41,000-cycle          request, and the one-port reads and writes sit   hold), oc_term unit
      scan and colliding one-port accesses.                     in different stages.
T9    Ingest ready at a LOGON or LOGOFF refused with   Low      Specification made exact. Only a LOGON or LOGOFF ingest_ready
      RANGE is not decided by the specification.                that reaches the store lowers ready, for one
                                                                cycle.
T10   The budget rounds one row down, omits the wait   Low      Fixed in the plan. The budget is 460,502 cycles  worst_plan (every_class)
      for the store sweep after reset and names a               with the writeback after each pass search, and
      load claimed to be impossible.                            the named load was built and took 331,947.
T11   A sentence of the emission rules was broken by   Low      Fixed.                                           None, text only
      an edit, so the drop rule was unclear.
T12   Ingest ready falls for one cycle at every LOGON  Medium   Specification fault, fixed. The command takes    ingest_ready, every top-level
      or LOGOFF, which the specification did not                the cycle's slot of the terminal store, so the   test (bound ready checker)
      allow outside reset, the sweep and the hold.              specification states the one-cycle stall.
===== ================================================ ======== ================================================ ==============================
