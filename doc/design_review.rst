Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan.
They worked concrete cases through it and reported faults they could show.
A second review of the plan and the requirements added DR-13 to DR-18.
A later change put the egress unit's release and credit-return lanes behind a
register stage, so the eligibility vector reflects one clock less, and its
review added DR-19 and DR-20, which replace the timing of DR-4.
The plan of the egress scheduler was reviewed in the same way before its
design work, which added DR-21 to DR-25.
DR-21 is a fault of the engine's egress unit that the scheduler's review
found, and its fix belongs to that unit.
The table keeps each failing case, its severity, the fix and the test or run
that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR-1
     - A pause timer at 400G loaded with a time of 1 at phase 0.9 yields two
       quanta in its first clock, steps over zero and expires 7 clocks late
       (59 clocks at 50G for phase 0.99).
     - high
     - The timer keeps a signed remaining count and expires below zero, or
       at zero with the phase at or above the phase at load.
     - ``pfc_rx_storm`` at 50G, 100G and 400G with both phases and random
       ones, ``pfc_rx_directed``
   * - DR-2
     - An XON frame is taken, a PG of the same port enters headroom one
       clock later, and a 200-clock gap would hold its XOFF until headroom
       overflows.
     - high
     - The gap holds only refresh and XON frames. A newly XOFF PG sets
       send-XOFF, which no gap holds.
     - ``pfc_xoff_after_xon``, ``pfc_xoff_after_refresh``
   * - DR-3
     - A credit return of one priority repaid another priority's borrow
       from the shared credit, which later raised a false error and lost
       reserved credit.
     - high
     - Each priority counts its own borrow, and a return repays that first.
     - ``egr_credit``
   * - DR-4
     - An eligibility threshold of one largest packet let three 63-cell
       releases in one clock overrun a reserved credit of 63.
     - high
     - The threshold covers every release that the vector does not yet
       reflect, three 63-cell packets with the same-clock credit path and six
       (378 cells) with the egress register stage.
     - ``egr_credit``, ``egr_contract``
   * - DR-5
     - A commit moved a PG holding 200 shared cells to another pool, its
       drains left the new pool, and the old pool stayed 200 high.
     - high
     - A PG follows a new pool only when its committed shared count is zero
       and no admission for it is in flight.
     - ``commit_mid_burst``
   * - DR-6
     - A port disabled by a mode change left its queued cells stranded and
       the ingress PG refreshing XOFF for ever.
     - high
     - A disabled egress port flushes its non-empty queues, releases are
       processed on every port, and a disabled port raises no PFC request.
     - releases and requests: ``rel_drain_underflow``, ``pfc_port_reenable``;
       flush: ``egr_mode_change``
   * - DR-7
     - At alpha 1/128 with F 20,000, S 10 and n 63 the exact test admits, but
       a 12-bit saturated room refused it.
     - high
     - Rooms are signed and exact over the whole correction range in both
       directions, candidate rooms are precomputed, and release credits
       arrive registered.
     - ``adm_alpha_sweep``; ``make synth`` names the resolve loop
   * - DR-8
     - The 128-to-1 reads, pool select, alpha shift and forwarding did not
       fit one clock.
     - high
     - The reads move to A1, where the indices are known at the port, and
       A2 forwards two committed groups.
     - ``make synth``
   * - DR-9
     - A quantum constant of 0.2035 at 50G ended a 65,535-quanta pause 78
       clocks early.
     - medium
     - The reset values are exact fractions rounded up at 24 fraction bits.
     - quantum tick checked every clock by the scoreboard through the
       refresh timing; ``pfc_rx_storm``, a full 65,535-quanta pause at each
       speed
   * - DR-10
     - 12-bit statistics wrap in under 3 microseconds at three events a
       clock.
     - medium
     - Statistics are 32-bit counters.
     - ``stat_counters``
   * - DR-11
     - The XoffThreshold trigger went through the counter file and reached
       the MAC at exactly 6 clocks.
     - medium
     - XoffThreshold is a room of the resolve stage, so both triggers reach
       the MAC at 5 clocks.
     - ``pfc_xoff_latency``
   * - DR-12
     - A shared room floored at zero turned positive on a release credit and
       admitted while the exact test refused.
     - medium
     - Covered by the signed rooms of DR-7.
     - ``adm_alpha_sweep``, ``adm_buffer_churn``
   * - DR-13
     - Received pause, credits, eligibility and flush were indexed by
       priority while queues are indexed by traffic class, so a paused
       priority carried in another class hung its queue or overran the
       partner.
     - high
     - Every egress function is indexed by egress port and traffic class,
       and the traffic class is the egress priority.
     - ``egr_watchdog``
   * - DR-14
     - Moving a minimum from one PG to another by a commit while the first
       still holds its cells let up to 34,768 cells be charged to a
       32,768-cell buffer.
     - high
     - Every bucket also needs buffer total + n <= 32,768, with its own drop
       reason, and firmware lowers limits before raising others.
     - ``adm_fill_buckets``, ``adm_buffer_churn``
   * - DR-15
     - With one eligibility threshold per priority, three priorities each
       saw 63 shared credits and together borrowed 189.
     - high
     - A reserved threshold per priority and a shared threshold per port.
     - ``egr_credit``
   * - DR-16
     - A port disabled and enabled again came back with a PG already in XOFF
       and sent no XOFF until the next refresh, up to 336 us at 50G.
     - high
     - Send-XOFF stays set while the port is disabled, so the XOFF goes out
       as soon as it is enabled, with no gap.
     - ``pfc_port_reenable``
   * - DR-17
     - TX credits outstanding when a port is disabled had no owner, so the
       port could come back with too little credit for ever, or be repaid
       twice.
     - medium
     - A disabled port holds its used credit at zero and ignores consumption
       and returns. Its TX FIFO must be empty before it is enabled.
     - ``egr_credit``
   * - DR-18
     - An XON withheld because the level rose again was lost when a frame
       for another priority was taken, leaving the partner paused with an
       empty PG.
     - high
     - Each PG keeps an XON-owed flag, cleared only when a frame carries its
       XON or it returns to XOFF, and an owed XON raises a request whenever
       it may be offered.
     - ``pfc_xon_owed``
   * - DR-19
     - With the threshold at 378 and the reset reserved credit at 256, no
       queue is ever eligible on its reserved credit. A class that the
       partner pauses while its cells fill the port's shared credit, with an
       empty buffer queue so that the watchdog never fires, starves every
       other class of the port, and a shared credit of zero leaves the port
       ineligible from reset.
     - high
     - The reserved credit resets to 384 against a threshold of 378, and
       each credit term takes effect only when its credit is at least its
       threshold, which firmware must keep.
     - ``egr_shared_hog``, ``egr_reserved_only``
   * - DR-20
     - A return presented in the clock of its consumption, with both applied
       in one update and returns first, found nothing to repay, raised a
       false credit error and left up to 189 cells of a queue's reserved use
       high for good.
     - medium
     - Returns take one register more than releases, so a return lands one
       update after a consumption presented in the same clock.
     - ``egr_zero_latency_mac``
   * - DR-21
     - With a shared credit of 1,024 cells, a paused class holding 646 of
       them and one class sending three 63-cell releases a clock, the
       eligibility vector stays high at clocks 10 to 12 and the borrows reach
       1,213 cells, 189 beyond the credit, because the sum of the borrows is
       registered one clock after the update and that clock is not covered
       by the threshold of 378. A single class borrowing past the credit was
       never flagged, because its borrow was clamped at the credit.
     - high
     - The sum of the borrows is formed combinationally into the eligibility
       output in the clock after the update, as the present shared term is,
       borrows are not clamped at the credit, and the overrun compares the
       unclamped sum. The change to the egress unit is not yet built.
     - Not yet built. The planned egress tests hold the contract at 378 on
       the shared credit with a paused class holding the rest and see no
       overrun, then overrun the credit deliberately with one class and
       with two, see it flagged and repaid to a healthy port, with design
       and model agreeing in every clock.
   * - DR-22
     - Shapers and deficits charged at the report let a queue send two
       packets every clock until its first report lands. With reports
       3 clocks after the grant, 8 packets leave back to back at a burst of
       1 byte, and at 1 Gb/s with 1,518-byte frames a measurement window is
       off by -5.5 or +42 percent.
     - high
     - The queue's length estimate is charged at issue to the deficit and to
       both buckets, and the report corrects the charge by the reported
       bytes plus the overhead less the estimate. Rates are measured over at
       least 2,000 packets.
     - ``sch_shaper_rates`` (queue and port shapers at five rates with
       random lengths and an estimate that differs from them, each within
       1 percent), ``sch_shaper_burst_one`` (a burst of one packet and a
       long report latency, at most the overshoot that the specification
       states)
   * - DR-23
     - The grant pointer moved past a partly served port, so a flushing
       port with two-packet discard candidates took two lanes every clock
       and held a 400G neighbour to one grant a clock, 81 percent of its
       line rate, for the whole flush.
     - high
     - After a partial issue the pointer stays on that port, which comes
       first in the next clock.
     - ``sch_two_port_flush`` (two ports in 2 x 400G, one flushing a
       backlog and one sending 64-byte frames, each at 1.5 grants a clock
       or more)
   * - DR-24
     - A DWRR round that took a clock of its own, with small quanta, capped
       a port: one queue with a 64-byte quantum sent 0.55 frames a clock
       against the 1.24 that 400G needs, and the reset quantum of 0 never
       served, leaving the queue's PGs in XOFF.
     - high
     - The port picks in the round clock on the deficits after the round.
       A quantum is at least 256 bytes, resets to 2,048, and is never 0.
     - ``sch_dwrr_min_quantum`` (one DWRR queue at the minimum quantum on a
       port shaped to 400G, 1.24 grants a clock or more at 64-byte frames),
       ``sch_reset_values`` (every class served from the reset values)
   * - DR-25
     - The plan checked eligibility at the grant while the engine states
       its contract at the release. With a queue manager latency of 4, a
       pause landing under traffic let normal releases reach the engine
       while its vector was low, and a disabled port sent normal releases
       while flushing.
     - high
     - The scheduler's contract is stated at its grant, and its
       specification states the credit thresholds, the releases that can
       follow a pause or a flush and the longer pause response that the
       eligibility lag and the queue manager's latency imply for the system.
     - Every scheduler test checks each grant against the bits sampled for
       it, in the scoreboard and in the bound checker
       ``a_grant_allowed``, and ``sch_eligibility`` drops and raises the
       bits around the pick and the issue. The figures for the system are
       stated in the interface specification and are not checked by a test
       of the scheduler.
