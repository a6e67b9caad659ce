Design review
=============

Before any RTL was written, the plan was read against the requirements.
Concrete cases were worked through it, and every fault that a case could
show was recorded. A second reading of the plan added the cases R1 to R6. A
reading of the landed units and of the designs of the integrity monitor and
the decision log added R7 to R11. A reading of the decision path, the
monitor and the log for what a user meets in service (early session
reports, a replay at a limit, long order-port backpressure) added R12 to
R15, and R16 concerns the reference model. The plan to register every unit
boundary (*Design overview*, Unit boundaries) was read the same way before
its RTL was written and added R17 to R20. The plan for three-leg baskets was
read the same way before its RTL was written and added rows 10 to 14, and
the plan for depth-weighted mid prices added rows 15 to 18 in the same way.
A reading of the released block at its ports against the requirements and
the specification added R21 to R27, and a reading of risk's early starts
beside the update engine added R28 to R30.
Each row gives the failing case, its severity, the fix (or the reason for
none) and the test or run that covers it. Top-level runs of the same cases
are listed in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Both lines deliver packet N together. A's copy wins, B's is dropped,
       then A's frame fails FCS, so N is lost although B had it intact. In a
       second form, after one fill from the lagging line, every header of the
       leading line arrives while the other line's packet is in flight and is
       dropped, so the arbiter stays on the lagging line and a later loss
       there is unrecoverable.
     - high
     - Each line has a standby buffer that captures a copy of the packet in
       flight or its successor. A withdrawn packet is replayed from the
       copy; a captured successor is forwarded after a good verdict and
       catches up between frames.
     - ``make unit-arbiter`` (tie_bad_fcs_a, skew_loss_a_behind, skew_loss_b_behind, random_single runs); ``make model``; ``make test-top`` (tie_fcs, skew_loss); ``make formal``
   * - 2
     - Packet j is lost on both lines. When the gap window expires the
       expected sequence jumps to the lowest sequence seen beyond the gap,
       but those copies were dropped while the gap was open, so a new gap
       opens and the arbiter never recovers. Reset with an expected sequence
       of 0 does the same.
     - high
     - At window expiry and after reset the arbiter resynchronises on the
       next header from either line and declares everything before it lost.
     - ``make unit-arbiter`` (loss_both_lines, window_expiry_traffic, reset_mid_traffic); ``make model``; ``make test-top`` (loss_both, reset_traffic)
   * - 3
     - Two triggers in one maximum-size frame. The first group's last beat
       waits about 360 cycles for the verdict, so the second group leaves
       about 350 cycles after its decisive price. Even without the hold, a
       16-beat group on a 64-bit port misses 20 cycles.
     - high
     - All groups of a frame form one burst and only its final beat is held;
       a new group of the same frame releases it. The port carries a whole
       group in few beats (see R6 for the width).
     - ``make unit-decision`` (latency with held beats), ``make unit-builder`` (bad frame with several groups); ``make test-top`` (multi_trigger, fcs_after_start, latency)
   * - 4
     - Pair p is the fourth fan-out lane of one BBO and the first of the next,
       5 cycles apart against an 8-cycle read-to-write depth. The second
       update reads an old mid, variance and warm-up count, and a one-tick
       move leaves the mean 0.125 tick off at k = 2.
     - high
     - The whole pair-state record is forwarded from the youngest update in
       flight, into the deviation before the multiplier and into both
       variance uses. A scoreboard stalls only the distances that forwarding
       cannot close.
     - ``make unit-est`` (distance phase, 1 to 11 at k = 2, 9, 16; line-rate phase); ``make test-top`` (line_rate)
   * - 5
     - One BBO makes several pairs on instrument X enter. Their decisions
       reach risk on consecutive cycles and each reads X's open quantity
       before the earlier one's write, so X exceeds its limit. One decision a
       cycle would also need two writes a cycle.
     - high
     - Risk takes one decision every two cycles, with duplicated 1R1W
       position storage written one leg a cycle, and forwards open quantity
       by instrument between decisions in flight.
     - ``make unit-risk`` (four pairs of one instrument against a limit admitting two); ``make test-top`` (four_pairs_limit, position invariant in every test)
   * - 6
     - An entry's leg 1 fills and leg 2 is rejected. The fill moves the pair
       to long and the reject returns it to flat, so the naked leg is never
       exited (or an exit opens a new position).
     - high
     - A pair leaves pending only when both legs have a final report, and the
       next state comes from the filled quantities. Fills outside the hedge
       tolerance leave the pair legged, with an interrupt and an optional
       kill.
     - ``make unit-fsm`` (one leg rejected, partial fills, both report orders, entry and exit); ``make test-top`` (reports)
   * - 7
     - A group is held for a long frame's verdict with two more queued. Kill
       fires, the first ends aborted and the queued groups then go out in
       full.
     - high
     - Kill is checked before every group's first beat; when it fires, the
       open burst ends aborted at the next beat and every queued decision is
       rejected.
     - ``make unit-builder`` (kill at 14 beat positions with groups queued); ``make test-top`` (kill_mid_burst, kill invariant in every test)
   * - 8
     - Reset in mid-session with a pair long. Reset clears the kill switch and
       positions but the estimator RAM keeps the old mean and variance, so
       the first prices trade on stale statistics against zero positions.
     - high
     - Reset leaves the kill switch set and every instrument stale, and clears
       every pair's seeded state, so pairs reseed and warm up. Software
       reloads positions before clearing kill.
     - ``make unit-est`` (reset in traffic: every pair reseeds), ``make unit-risk`` (kill set by reset rejects the first decisions); ``make test-top`` (reset_traffic, reset_after)
   * - 9
     - The four fan-out lanes of one message share one monitor tag, so the
       compare of one lane and the decide of another arrive together and
       ordinary traffic trips the kill switch.
     - high
     - The tag is extended with the fan-out lane, so each pair update is its
       own trigger. Stages before the fan-out are recorded once per
       message, and each lane's later stages against its own record.
     - ``make unit-mon`` (lanes_cross_every_order: the four lanes of one
       message cross at every stage in every order and raise nothing);
       ``make test-top`` (every test ends with the trip counter and the
       cause at zero; mon_early, mon_late and mon_map trip on one lane)
   * - 10
     - Four baskets have leg a on instrument X and two of them leg c on Z,
       and one BBO on X fires all four. At one decision every two cycles the
       position store must take three reservation writes in two cycles, so
       the second basket's leg c write is still queued when the fourth reads
       Z. Both pass against the same headroom and Z goes over its limit.
       Reading leg c a cycle later instead costs risk a third cycle, and the
       path 21 cycles.
     - high
     - Risk reads the positions and limits of all three legs in the start
       cycle, from a third copy of the position store and a third read port
       of the limit table. A basket occupies risk for three cycles and a pair
       for two, so each decision's reservations are written inside its own
       slot, before the next decision reads.
     - ``make unit-risk`` (shared slots and shared legs across back-to-back
       decisions against its model); ``make test-top`` (basket_limits, and
       the position-limit invariant in every test; latency_mixed for the
       latency of basket groups)
   * - 11
     - A drained pair becomes a basket whose leg c is an instrument that has
       traded all session. The next BBO on leg a reseeds the mean with a leg
       c mid that the entry never received, so the mean is off by
       β_c·mid_c and the basket enters on a deviation that vanishes once the
       leg c quote arrives.
     - high
     - The entry keeps a valid bit per leg. A change of its configuration
       generation (leg count, any leg, β_b or β_c) clears all three and the
       seeded bit, and an update is a sample only when every leg is valid.
     - ``make unit-est`` (generation changes with baskets);
       ``make test-top`` (basket_struct_commit)
   * - 12
     - A basket has legs a and c on one instrument. With a fan-out entry per
       leg, one BBO sends two updates a cycle apart. The first computes the
       spread from a half-updated basket and can fire, each message adds a
       false sample, and the second update stalls on the same-pair hazard
       and misses 20 cycles. With one fan-out entry, leg c's quote is never
       written.
     - medium
     - A fan-out entry names the entry only. The book compares the slot with
       every leg of the entry and sends one update with a leg mask, and the
       estimator writes the quote into every leg the mask names.
     - ``make unit-book`` (legs on one instrument), ``make unit-est`` (two
       legs on one instrument, one sample); ``make test-top``
       (basket_same_inst)
   * - 13
     - A basket enters with quantities 100, 200 and 100 and fills in full.
       Before its last final report a commit sets leg b's quantity to 150.
       The hedge test with the new quantities marks an exactly hedged basket
       legged, or passes a legged one.
     - medium
     - The hedge test uses the quantities and tolerance that the group was
       decided with, kept with the group as for pairs.
     - ``make unit-fsm`` (commit of new quantities while a basket is
       pending); ``make test-top`` (basket_commit_pending)
   * - 14
     - The plan counted six beats for a basket group on a 256-bit port. Two
       basket groups a message are then 12 beats in 8 cycles, the next
       message's first group leaves at 22 cycles, and a mix of baskets and
       pairs backs up without end.
     - medium
     - The port is 512 bits, one record a beat, so a basket group is three
       beats. The design document states which group mixes fit a message's
       eight cycles (beats and risk cycles both at most eight) and how far
       groups beyond that delay the next message's first group.
     - ``make unit-decision`` (group mixes of one message); ``make
       test-top`` (latency_mixed, with messages whose groups exceed eight
       beats)
   * - 15
     - Depth-weighted mids. Keeping the weighted mid within 2^-8 tick at an
       eight-tick spread needs a weight accurate to 2^-10, so a
       1,024-entry reciprocal table and a 16 by 16 product in one cycle
       after a serial add, leading-one search and shift in the other.
       Neither cycle fits 2.78 ns. With an 8-bit table, bid 100, ask 108,
       bq 255 and aq 1 give a weighted mid 2^-7 tick off.
     - high
     - The leading one of (bq | aq) is found beside the add, not after it,
       and the sum and difference are shifted by it in the same cycle. The
       weight's bound is 2^-9 (the steps give 3 * 2^-11), so the weighted
       mid is within 2^-8 tick up to four-tick spreads and within
       ``(ask - bid) * 2^-10`` tick beyond. The table is a generated
       constant case function in logic, so it is no RAM and needs no load.
       The same example now gives a weighted mid 2^-9 tick off.
     - ``make unit-weight`` (every leading-one position, sums at and below
       each power of two, against the testbench's own reference and
       NumPy); ``make lint`` (the table regenerated and compared, and the
       bound checked over every book with both quantities below 2^13);
       ``make synth`` at both efforts; the NumPy bound on every weighted
       update of the top-level tests (``make test-top``)
   * - 16
     - Depth-weighted mids. A weighted update that carried only the two mid
       vectors would leave a weighted pair's stored quote at the previous
       BBO (100/101 while the market is 102/103), since bid and ask cannot
       be recovered from the vectors. The order is then priced two ticks
       off and passes a band checked around a stale mid.
     - medium
     - The pair update carries the quote as before and the mid as two
       vectors beside it.
     - ``make test-top`` (weighted_pair: quotes that move every message,
       orders and band checked against the model)
   * - 17
     - Depth-weighted mids. A rounded reciprocal gives a weight above 1 for
       books more lopsided than about 2,048 to 1 (bq 1,048,574 and aq 1
       give 1.00024), which wraps in a signed format and puts the weighted
       mid a whole spread off.
     - medium
     - The weight is saturated to [-1, 1], stated bit for bit in the
       specification and followed by the model.
     - ``make unit-weight`` and ``make unit-refmodel`` (lopsided books
       where the saturation acts, both signs); ``make unit-book`` (extreme
       quantities in the book's traffic)
   * - 18
     - Depth-weighted mids. The latency table sums to 19 cycles, so it
       seemed to leave a spare cycle for the weight.
     - none
     - Not a fault of the weight: the arbiter's commit skid (a commit
       token placed in front of the decisive message) takes the 20th
       cycle. The weight is formed in the two cycles before the ask price
       and adds no cycle. Behind a message of more than eight beats the
       skid's cycle takes a first group to 21, which the test plan lists as
       a known issue.
     - ``make test-top`` (latency_weighted, latency_skid_long,
       commit_random_weighted). latency_weighted times its commits so that
       the token goes in ahead of the trigger message, and holds the first
       groups that the skid delays to the 20-cycle target (16 to 19 cycles
       on its mix rounds). latency_skid_long puts the skid ahead of a
       message of four baskets, and the pair's first group behind it takes
       21 cycles. commit_random_weighted reaches such first groups as well
       but only reports their latency.
   * - R1
     - A pair is disabled, both legs move, and the pair is enabled again.
       Nothing reseeds, and the first update pairs a new price with the
       other leg's stored old one, so the pair enters on a spread that does
       not exist. Replacing a leg seeds the mean from the old leg's price.
     - high
     - Each pair keeps a valid bit per leg in its speculative state. A commit
       that changes a pair's enable, a leg or beta changes its generation,
       which clears both bits and the seeded bit, and no sample is taken
       until both legs have delivered a new quote. Fan-out entries of a pair
       are written only while it is disabled.
     - ``make unit-est`` (reseed phase); ``make test-top`` (k_beta_change)
   * - R2
     - Line A's large packet N fails FCS and B's copy is replayed, which
       takes about 360 cycles. Meanwhile about eleven small packets arrive on
       each line; only N+1 is captured and the rest are dropped as beyond the
       expected sequence, so the gap window expires and every instrument goes
       stale although B delivered everything.
     - high
     - Each line's standby buffer is a ring that holds more than one frame,
       with a queue of packet descriptors, so later packets are captured
       while forwarding is behind and are forwarded in sequence.
     - ``make unit-arbiter`` (long_replay_small_packets); ``make model``
   * - R3
     - A corrupted status message turns a halted instrument's ID into
       another's and opens it. The frame fails FCS and the slot goes stale,
       but its trading status stays open, so the next valid BBO lets its
       pairs trade while it is halted.
     - high
     - Trading status is speculative like the quotes: a bad verdict restores
       the status of every slot the frame touched.
     - ``make unit-book`` (status speculation, both directions)
   * - R4
     - The gross limit is checked against the gross position only. Ten pairs
       on twenty instruments fire within one frame and all see a gross
       position of zero, so the fills reach twice the limit.
     - high
     - The gross check adds all open quantity and both new legs; acceptance
       reserves the quantity, it is forwarded between decisions in flight
       and released on reject, abort or final report.
     - ``make unit-risk`` (ten-pair gross case)
   * - R5
     - The builder sends the first record of a group and reset cuts the
       burst. The session engine still holds the open burst, and the next
       good burst after reset releases the old, unverified leg with it.
     - high
     - After every reset, before any group, the builder sends one beat with
       last and abort set, which discards any partial burst.
     - ``make unit-builder`` (flush beat, reset mid-burst); ``make test-top`` (reset_traffic: the flush ends a burst open at the session engine)
   * - R6
     - Four pairs of one message fire. At four 256-bit beats a group they
       occupy the port for 16 cycles, so the next message's order, due 20
       cycles after its price 8 cycles later, leaves at 24 cycles.
     - high
     - The order port is 512 bits, one record a beat, so a group is two
       beats and four groups take the 8 cycles of one BBO message.
     - ``make unit-decision`` (four pairs deciding on every message, no queue reject); ``make test-top`` (latency, line_rate)
   * - R7
     - Line A's copy of a triggering packet fails FCS early in its frame and
       line B's copy is replayed a few cycles later. The replayed trigger
       finds the pair still releasing the entry that A's bad copy made, so
       the signal is ignored and no order goes out, which is the case
       redundant feeds exist for.
     - high
     - A bad frame end frees every pair that decided in that frame at once,
       and the late outcome of such a group only releases its open
       quantity. Each pair keeps two release records.
     - ``make unit-fsm`` (signal in the first cycle after each kind of
       outcome); ``make unit-decision`` (replay through the whole chain,
       port free and held); ``make test-top`` (tie_fcs_early)
   * - R8
     - Minimum-size frames arrive on both lines while a long frame is
       replayed. Each line's 16-entry packet queue fills long before the
       ring's 1,024 words, so packets that both lines delivered good are
       refused and a gap opens.
     - medium
     - The queue holds 128 packets, one for every 8 ring words, so the ring
       binds for every frame that carries a message. The longest window
       with no refusal at line rate with 64-byte frames is stated in the
       arbiter document.
     - ``make unit-arbiter`` (window_min_frames at, one and two cycles past
       the stated window)
   * - R9
     - A group's last beat waits for the frame's verdict and the session
       engine then holds ``i_ord_ready`` low. At line rate the group's
       message tag comes round again after 128 BBO messages, about 1,024
       cycles, while the trigger is still open.
     - medium
     - See R15. The monitor still reports a reuse rather than mixing two
       triggers' records, and the order port's stall rule keeps the windows
       from tripping on the stall itself.
     - ``make unit-mon`` (vio_tag_reuse); R15
   * - R10
     - Every BBO of a line-rate stream makes four pairs decide. The log
       writes four eight-beat records every eight cycles and the 64-bit
       port drains one, so the ring overflows.
     - medium
     - The 256-record ring absorbs 85 such messages (two maximum-size
       frames). A sustained rate is not carried, because the port width is
       fixed by the interface; the overflow is counted and the serials show
       the gap.
     - ``make test-top`` (log_overflow: the oldest records are gone, the rest
       match, the overflow count equals the model's); listed under known
       issues
   * - R11
     - A risk reject leaves risk in the cycle after its risk stage event.
       The log builds the record at once and reads the stage history before
       the monitor has handled the risk event, so the record shows a stage
       as not reached.
     - medium
     - The log holds each outcome until the monitor reports that every
       event up to the outcome's cycle has been handled (``o_chk_through``).
     - ``make test-top`` (every record's deltas are checked against the
       model and the ports in every test)
   * - R12
     - The session engine refuses a leg of the last group of an eight-group
       burst in the cycle after it takes the burst's last beat. The builder
       reports its groups sent one a cycle, so that group is not yet known as
       sent when the report is checked. The refusal is ignored, and the
       pair's position, open quantity and state stay wrong.
     - high
     - A group is outstanding from the take of its burst's last beat. The
       builder names the pairs of the whole burst in that cycle, and the FSM
       marks them sent at once and decides whether a report matches from
       the cycle it was taken. A report that does not match is dropped and
       counted in ``ST_RPT_UNMATCHED``.
     - ``make unit-decision`` (eight-group burst refused from the cycle after
       the take); ``make unit-fsm`` (report in the take cycle and the cycle
       after, every dropped report counted); ``make unit-builder`` (the
       pairs at every take)
   * - R13
     - Line A's copy of a frame passes a group at a position or gross limit
       and ends bad, and line B's copy is replayed right behind it. The
       aborted group's open quantity is released only after its abort comes
       back from the order port, so risk rejects B's decision, which the
       first good copy would have passed.
     - high
     - Risk logs the reservations of every decision it passes until the
       frame ends, and takes them back when a bad frame end passes it,
       before it starts the next decision. The FSM holds the release of a
       group that the builder rejects before its frame ends until the frame
       end, and releases no group of a bad frame, so each reservation is
       given back once. This replaces the late release of R7.
     - ``make unit-decision`` (replay at a position limit and at the gross
       limit, port free and held); ``make unit-risk`` (bad frame end, replay
       and third copy against the model); ``make unit-fsm`` (releases held
       to the frame end)
   * - R14
     - The session engine holds ``i_ord_ready`` low for thousands of cycles
       at line rate. Every frame that passes meanwhile sends its frame end,
       and commits their tokens, into the builder's 8-entry queue, which
       never rejects a token, so the queue overflows and the builder loses
       its place in the stream.
     - high
     - The builder drops on arrival every commit and every frame end of a
       frame none of whose decisions got in, because they need no beat. A
       held port then leaves at most the open burst's end, six groups and
       one more frame end in the queue.
     - ``make unit-builder`` (port held across 24 frames behind an open
       burst, and the queue's bound asserted in every test)
   * - R15
     - The session engine holds ``i_ord_ready`` low for 1,024 cycles or more
       at line rate, which the interface allows. A group waiting at the
       port keeps its tag live while the tags come round, the next message
       with that tag raises ``VIO_TAG_REUSE`` and the kill switch is set for
       no fault. The same wrap lets a later message overwrite the log's
       stage history before a waiting outcome's record reads it, so the
       record would carry another message's timestamps.
     - high
     - The builder and the log count the decisions and outcomes they hold
       per tag and send the set of held tags to the book, which skips them
       when it hands out the next tag. The search runs in two registered
       steps between BBO headers. The monitor's checks are unchanged.
     - ``make unit-book`` (test_tag_hold, which found 117 held tags handed
       out before the fix), ``make unit-builder`` (held tags in every cycle,
       a 12,000-cycle port stall). The top-level test hold_long is written
       separately, from the interface specification.
   * - R16
     - The reference model freed a pair at its next outcome or bad frame
       end even when the pair's previous group still held the release
       record that the next decision would write, so a test that reached
       that wait would have been judged against the wrong pair state. No
       top-level test reached it. Separately, the decision-log comparison
       took a record up to four places out of the model's order without
       saying which outcome made the order uncertain.
     - medium
     - The model keeps both release records of every pair, frees each once
       its group's outcome and release have come through, and keeps the pair
       pending as *Decision, risk and order builder*, Rejects and aborts,
       describes. It frees a record a fixed two cycles after its release
       goes ahead and does not yet follow a backlog of releases through the
       report pipe, which ``hold_long`` reaches. The log allowance that
       first took the model's abstraction of risk queue rejects, kill
       rejects and kill aborts is gone: the model now follows the cycles
       that the interface specification states for them (the kill switch
       from the cycle after a ``KILL`` write, the builder cycle by cycle),
       and any record out of the model's order fails the test. Builder
       outcomes share the outcome port as the builder's document gives it.
     - ``make test-top`` (release_wait, kill_mid_burst, basket_kill,
       basket_backlog, and the exact log order of every test)
   * - R17
     - A commit lowers the maximum order size, and the commit token sits
       right ahead of a decision on the decisive message. The decision reads
       the new limit and bucket tables at the estimator's last stage, but
       risk flips its global values only as the token leaves risk, a cycle
       after the decision has started its checks. The decision passes a size
       that its own epoch forbids, so its values come from two epochs.
     - high
     - Risk reads no global value of its own. The FSM copies the global risk
       values into the decision together with the limits and the bucket,
       and the configuration unit flips them on the same pulse as the limit
       and bucket tables. Risk's own commit pulse only puts the commit in
       force.
     - ``make unit-risk`` (a decision right behind a commit token whose
       outcome differs by bank), ``make unit-fsm`` (global values of the
       signal's cycle), ``make test-top`` (commit_random,
       commit_decisive)
   * - R18
     - With two credits and a book that adds a returned credit to its count
       before spending it, a commit token followed by four fan-out lanes
       reaches the estimator at cycles 3, 4, 6, 7 and 9, so the fourth lane's
       first beat leaves at cycle 22. An estimator that registers every
       update in its skid before issuing it costs a cycle on every update.
     - medium
     - Three credits. The book may spend a credit in the cycle its pulse
       arrives, and an update that finds the skid empty and no hazard issues
       in its arrival cycle, so the stream keeps one record a cycle.
     - ``make unit-book`` and ``make unit-est`` (four lanes on consecutive
       cycles behind a commit token), ``make test-top`` (latency,
       commit_decisive)
   * - R19
     - If tokens took no credit, three updates of one pair a cycle apart,
       followed by a frame end and a commit token, would hold three or four
       records in a two-entry skid. A lost commit token leaves the commit
       busy for ever, and a lost frame end leaves the frame speculative.
     - medium
     - Every record takes a credit, the skid has as many entries as there
       are credits, and assertions check the skid's fill in the estimator
       and the credit count in the book.
     - ``make unit-est`` (three updates of one pair then a frame end and a
       commit token), ``make unit-book`` (credit count assertion)
   * - R20
     - The estimator's document defined acceptance, the estimate event and
       its 8-cycle check by the old ready. An update held two cycles in the
       skid would then leave 10 cycles after its arrival and fail the
       monitor window.
     - low
     - Stage 0, the estimate event and the stall count are defined by the
       issue from the skid, and the table reads are placed at the book and
       at the estimator's last stage.
     - ``make unit-est`` (event and latency checks at issue), ``make
       test-top`` (every test's monitor check)
   * - R21
     - Slot X has a position limit of 10. Pair 0 sells 10 X and pair 1 then
       buys 20 X, so X holds +10. Pair 0's exit buys 10 X, and because
       exits skipped the position and gross checks, X ends at 20. Two
       entries that face opposite ways on one slot do the same to the gross
       position.
     - high
     - Exits take the position check and a gross check that counts only
       their legs that can raise a position, so an exit whose legs all
       close always passes that check. A rejected exit leaves the pair in
       position.
     - ``make unit-risk`` (shared-slot exits, gross cases), ``make
       test-top`` (exit_limits, basket_limits)
   * - R22
     - 1,024 instruments are inserted, then one at a time an instrument is
       deleted and another inserted. Two ways of 1,024 entries at full load
       fill the stash with keys that could move, and after a few hundred to
       a few thousand replacements an insert answers ``LKR_FULL`` with 1,023
       keys held.
     - high
     - Ways of 2,048 entries (25% load), a path search also when the stash
       is full, and every stashed key tried again after a delete.
     - ``make unit-lookup`` (churn of 12 key sets), ``make test-top``
       (lookup_churn), and the table model's churn of 100 key sets
   * - R23
     - Four pairs on one instrument signal together and risk rejects the
       first three for size. Each reject still held risk for two cycles (a
       basket three), so the fourth pair's group, the message's first
       order, left at cycle 21 (24 for baskets).
     - medium
     - The decision behind one in S1 starts early and stands when that one
       is rejected, so a reject costs one cycle. The latency figure is
       taken from the first group of each message that sends one.
     - ``make unit-risk`` (rejects ahead of a pass, mixed rounds against
       the rule), ``make test-top`` (reject_early_start)
   * - R24
     - A frame cut right after a BBO's ask price ends bad one cycle after
       the ask. The end's effect on the stale and status flags reached the
       book while its fourth fan-out lane was still being checked, so that
       lane saw its leg stale and made no decision, or the updated slot's
       own status changed under its checks.
     - medium
     - A frame end and a loss reach the flags three cycles after their
       token, after the last lane check of the message ahead.
     - ``make unit-book`` (end after the ask, four forms), ``make test-top``
       (bad_end_ask_pair, bad_end_ask_basket, bad_end_ask_status)
   * - R25
     - A slot reloaded to 2^31 - 6 with limits of 0xFFFF_FFFF buys 10 and
       its position wraps to -2^31 + 4. At the ends of the range the checks
       also wrapped and gave ``REJ_GROSS`` for ``REJ_POSITION``. Under a
       large limit, open quantities could pass their 24 bits.
     - medium
     - A position limit counts at most 2^31 - 1, the checks are exact, a
       leg that would carry a slot's open quantity past 2^24 - 1 is
       refused, a position stops at the ends of its range, and ``GROSS``
       reads at most 2^32 - 1.
     - ``make unit-risk`` (ends of the range, open quantity at 2^24 - 1),
       ``make test-top`` (wide_limits)
   * - R26
     - An APB write held through a reset that starts in its completion
       cycle completed while ``i_rst_n`` was low, and the reset then undid
       it.
     - medium
     - ``pready`` and ``pslverr`` are low while ``i_rst_n`` is low, and a
       held transfer completes after the reset.
     - ``make unit-cfg`` (reset of one to four cycles in the completion
       cycle), ``make test-top`` (apb_reset_hold)
   * - R27
     - The unit constraints gave the block ports' budget to every port
       whose name matched a block port, so three unit-to-unit outputs
       (``ut_cfg.o_log_cfg``, ``ut_risk.o_kill``, ``ut_pair_fsm.o_irq``)
       had 828 ps more than the receiving unit's input budget leaves, and
       the parser's feed inputs had the unit split.
     - low
     - The constraints name each unit's block ports from the top level's
       wiring.
     - ``make pnr`` of every unit whose constraints changed
   * - R28
     - Four pairs on one instrument signal together and risk rejects the
       first three, while fills on six other pairs keep the update engine
       starting about every other cycle. An early start gave way to an
       engine start in the rejected decision's S1, so each such cycle held
       the next decision off once more, and the fourth pair's group, the
       message's first order, left at cycle 21. Four baskets did the same.
       Software position reads and reloads start the engine in the same way.
     - medium
     - An early start never waits for the engine. The engine reads through
       the third RAM copy, starts beside a pair's early start and then
       holds its write for the pair's S1, and gives way to normal starts and
       to a basket's early start, which reads all three copies.
     - ``make unit-risk`` (reject chains with the engine busy, the engine's
       write beside an early start, software access in a reject chain, the
       all-pass engine against the rule without early starts), ``make
       unit-refmodel`` (engine_beside_early_starts,
       early_starts_busy_engine), ``make test-top`` (reject_engine_busy,
       reject_engine_apb)
   * - R29
     - An idle engine takes an update in cycle 100, a pair starts in 101 and
       passes, a basket arrives in 102 and is rejected, and a pair arrives
       in 104. The basket's early start keeps the engine out of 102 and its
       restart out of 103, and the engine writes in 106, where the
       specification's example promised 105 unless the port was busy.
     - low
     - The example now holds when no decision follows the pair, and the
       claim that risk runs as without early starts names runs of pairs
       only, because a basket's dropped early start still keeps the engine
       out.
     - ``make unit-refmodel`` (engine_beside_early_starts)
   * - R30
     - A long run of rejected baskets that start one a cycle keeps the
       engine from starting until the run ends, so fills and releases wait
       and the report queue can fill.
     - low
     - None in the design, because a run of decisions is bounded by the
       message rate and the input queue. The limit is stated in *Decision,
       risk and order builder*, Known limits.
     - ``make unit-risk`` (four rejected baskets with the engine busy)
