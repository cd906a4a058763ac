.. ============================================================================
.. design_review.rst
.. Review findings on the plan and their coverage
.. ============================================================================

=================
1 Design review
=================

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second review of the plan added the cases R2-1 to R2-6. Each row gives
the failing case, its severity, the fix and the test or run that covers it. A
row whose last column says "not covered" has no test yet.

1.1 First review
================

The table below holds the findings of the first review.

=====  =========================================  ==========  =======================================  ==========================
ID     Failing case                               Severity    Fix                                      Covered by
=====  =========================================  ==========  =======================================  ==========================
DR-01  A lone node re-activates with its start    high        A node whose children are all            not covered
       above V. No child is eligible and V only   (deadlock)  ineligible by start moves V to their
       moves on service, so nothing is ever                   smallest start at once, on activation
       served.                                                and after a decision.
DR-02  The group lock was set after the command,  high        The lock is set in the cycle the group   not covered
       so the next decision two cycles later      (duplicate) is chosen and forwarded with the port's
       served the same committed head again.                  wire time to the next decision.
DR-03  DWRR credited the quantum on every look    high        One credit per round. The head stays     not covered
       and rotated after one frame, which                     while its deficit covers its next
       degenerates to round robin and overflows               frame.
       deficits.
DR-04  A subscriber charged into the excess tier  medium      It is also filed on the wheel for its    not covered (shaper not
       keeps its excess key until served again                committed recovery and re-keyed on       built)
       and starves behind committed traffic.                  return.
DR-05  With an 8-byte quantum and 9,216-byte      medium      Lazy credits with a round counter. A     not covered
       frames, 300 subscribers need 1,152 empty               pass that finds nothing skips the
       rounds before any can send.                            rounds still needed.
DR-06  A late response for a retired dequeue      high        Commands carry a tag (tracker index and  not covered
       was matched to the next dequeue of its                 generation bit). A stale, repeated or
       queue, so the real response went                       mismatched tag is unmatched, logged
       unmatched and a slot was never filled.                 and dropped.
DR-07  A gated head kept a wire time computed at  high        The wire time is computed at each        not covered
       1 Gb/s after the port moved to 100 Mb/s.               decision from the length and the
                                                              active rate.
DR-08  The shadow bank served as the active       high        Each bank is held in two copies. An      not covered
       bank's mirror, so a repair could make                  unreadable shadow row refuses the
       staged values live or lose a staged write.             commit.
DR-09  Reselects after a gate opening cost one    high        Openings are announced ahead. Reselects  not covered (gates not
       update pass each, so the first gated                   run during the lead and armed commands   built)
       frame started after about 11k cycles.                  issue at the opening, one per cycle.
DR-10  A child at the smallest weight gains up    medium      V and stored last finishes carry eight   not covered
       to 2^30 per frame when V jumps, so an                  epoch bits for the activation test.
       idle finish falls over 2^31 behind and
       re-activates far in the future.
DR-11  One event stream needed 140 % of its       high        The event lane is arbitrated per RAM.    not covered
       slots at 64-byte line rate, and fills                  Head-cache slots are separate banks,
       left no read for the scrubber.                         so a fill is one write. One event
                                                              access in 8 is kept for scrubbing.
DR-12  A broken ring link cut off the blocks      medium      Per-block owner bits let the rebuild     not covered (rebuild not
       behind it for good.                                    reclaim them.                            built)
=====  =========================================  ==========  =======================================  ==========================

1.2 Second review
=================

The table below holds the cases of the second review that held for the plan.

=====  =========================================  ==========  =======================================  ==========================
ID     Failing case                               Severity    Fix                                      Covered by
=====  =========================================  ==========  =======================================  ==========================
R2-1   A gated head that fails the fit check is   high        A failed fit blocks the head until its   not covered (gates not
       chosen again every slot, and its port                  class window changes. The group leaves   built)
       keeps the earliest wire time, so every                 the comparator tree and a reselect
       other port starves.                                    excludes the class.
R2-2   A blocked or shaped group holds the        high        The V jump is taken over unblocked,      not covered
       port's virtual time, because V jumps                   unshaped groups only, at the port and
       only when no group is eligible by start.               in the class selector.
       The port idles while another group is
       backlogged and allowed.
R2-3   A peak-shaped subscriber stays            medium      A node that returns from the wheel, a    not covered (shaper not
       backlogged while V runs ahead, until the               deferral or a block starts at            built)
       32-bit comparison inverts and it waits                 max(start, V) and is re-stamped.
       for hundreds of milliseconds.
R2-4   A committed child that is not yet          high        Each tier has its own start test. An     not covered
       eligible by start lets an excess child                 excess child is served only when no
       be served, so committed rates are missed.              servable committed child is backlogged.
R2-5   Hundreds of children become eligible at    high        A start-ordered tree that keeps the      not covered (heaps not
       once, and the waiting heap moves one per               smallest finish of each subtree, with
       two cycles, so the choice is late or not               one pipelined descent per choice.
       the smallest finish.
R2-6   One small-frame subscriber among 2,047     high        Entries are filed by the round in which  not covered
       large-frame subscribers with 64-byte                   they can next send, and the next
       quanta makes every DWRR walk pass about                occupied round is found with a
       2,047 entries, so the port idles.                      hierarchical bitmap.
=====  =========================================  ==========  =======================================  ==========================
