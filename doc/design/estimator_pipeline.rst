Estimator pipeline
==================

``ut_spread_est`` takes one record a cycle from the book (a pair update, a
frame end or a commit token), keeps each entry's spread mean and variance,
and passes every record on to the pair FSM, updates with their comparator
signal, exactly eight cycles after it issued. An entry is a pair or a
three-leg basket, and both take the same path and the same eight cycles.
A record issues from the head of a skid buffer, and one that arrives while
nothing waits and the scoreboard lets it go issues in the cycle it
arrives. The arithmetic is the
one in *Spread estimator arithmetic*, bit for bit. The comparators
(``ut_hyst_cmp``) sit inside the estimator and are not seen at the top
level.

An entry's whole state lives in one record in a 1R1W RAM. An update reads
the record in the cycle it issues, adds its quote to every leg that its leg
mask names, and writes the new record back seven cycles later. Updates of
the same entry can follow each other more closely than that, so every stage
that needs a state field takes it from the youngest older update of the
same entry that is still in flight, and falls back to the RAM only when
there is none. The mid of a leg comes with the update from the book, as two
vectors whose sum is the mid of the entry's kind (plain or weighted), so
the estimator does the same work for both kinds.

Ports
-----

Every output is driven from a register, so no path enters the unit and
leaves it in the same cycle. ``make pnr-synth UNIT=ut_spread_est`` finds no
input-to-output path, and its synthesis estimate meets the unit constraints
with +4.7 ps of setup slack. ``make pnr-synth UNIT=ut_spread_est
SYNTH_EFFORT=medium`` gives the same netlist and figures, because the high
effort also builds at medium effort and kept that build here. The unit has
40,632 cells and 11,821 registers. The paths closest to the clock are listed
below.

.. list-table::
   :header-rows: 1

   * - path (``make pnr-synth UNIT=ut_spread_est``)
     - setup slack
   * - new ``mu``, stage 5
     - +4.7 ps
   * - spread, stage 3, from the leg mask's product select
     - +9.7 ps
   * - sum of the hedge product rows, stage 2 (``u_beta_c``)
     - +9.8 ps
   * - ``i_pupd`` into the own mid ``mid_vec[0] + mid_vec[1]``, stage 0
       (worst path from an input)
     - +16.3 ps
   * - ``i_pupd`` into the state RAM's read address
     - +53.7 ps

The estimate names only the four latest paths of each kind, so the other
paths between registers have more slack than +10.4 ps and the other paths
from inputs more than +56.9 ps, without a figure of their own. Note that
synthesis trades spare time for area until a path nearly meets the clock,
so these figures show where it stopped trading rather than how much faster
the logic could be. Before the weighted mids the same runs gave +5.8 ps
(high effort, 36,989 cells) and +1.8 ps (medium effort, 37,569 cells), with
11,029 registers and the new ``mu`` latest at both.

``make pnr UNIT=ut_spread_est`` lays the unit out with 56,321 cells and 40
RAM macros (36 before, because the state record is wider) in a core of
58,173 um2. It meets setup by 58 ps at WC and 496.5 ps at BC, and hold by
46.7 ps at WC and 6.9 ps at BC, with no router violations, and the routed
netlist is equivalent to the RTL. Before the weighted mids the layout met
setup at WC by 114 ps. The table in *Layout*, Results still gives those
earlier figures.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_pupd_valid``, ``i_pupd``
     - in
     - pair stream from the book (updates, frame ends, commits), always taken
   * - ``o_pupd_credit``
     - out
     - one credit back to the book, the cycle after a record issues
   * - ``i_est_rd_data``, ``i_cmp_rd_data``
     - in
     - estimator parameters and squared thresholds of the pair, read by the
       book with the update and valid one cycle after it arrives
   * - ``o_fsm_rd_en``, ``o_fsm_rd_pair``
     - out
     - pair-table read for the FSM, one cycle before the update's signal
   * - ``o_lim_rd_en``, ``o_lim_rd_slot[2:0]``
     - out
     - limit reads of legs a, b and c (``pupd.slot``), in the same cycle;
       leg c's slot is zero for a pair
   * - ``o_bkt_rd_en``, ``o_bkt_rd_pair``
     - out
     - bucket read of the pair, in the same cycle
   * - ``o_fsm_commit``, ``o_lim_commit``
     - out
     - one-cycle pulses one cycle before a commit token leaves on ``o_sig``
   * - ``o_sig_valid``, ``o_sig``
     - out
     - one record per token, in order, no backpressure
   * - ``o_ev_estimate``, ``o_ev_compare``
     - out
     - stage events of pair updates (see `Stage events`_)
   * - ``o_init_done``
     - out
     - high from the second cycle after reset
   * - ``o_stat_stall``
     - out
     - one pulse, a cycle later, for every cycle in which a record waited
       at the head and did not issue

Credits and the skid buffer
---------------------------

The book sends a record only while it holds a credit. It has
``PUPD_CREDITS`` (three) after reset, and every record takes one, frame ends
and commits as well as updates, because they queue behind a held update in
the same order. The estimator takes every record that arrives, from the
first cycle after reset on. The oldest waiting record, or the arriving one
when none waits, is the head, and the head issues unless the scoreboard
holds it or the estimator is still in its first cycle after reset. A record
that does not issue in its arrival cycle is written to a skid buffer with
one entry per credit. ``o_pupd_credit`` is registered, one cycle after the
record issues.

The book may use a returned credit at once, so a record issued in cycle t
frees a credit that the book can send with in cycle t + 2. Two credits
would carry one record a cycle with nothing held, and the third lets one
more record wait while an update is held. A record can only arrive with a
credit, so the skid never overflows, and an assertion checks it.

For example, suppose three updates of pair 5 arrive in cycles t, t + 1 and
t + 2, followed by a frame end and a commit token. The first issues at once.
The second waits in cycles t + 1 and t + 2 and issues in t + 3, when the
first is three stages ahead. The credit of the first comes back in t + 1
and brings the frame end in t + 3, and the credit of the second brings the
commit token in t + 5. The third update is held in t + 4 and t + 5, so in
t + 6 the skid holds the third update, the frame end and the commit token
and is full. They issue in t + 6, t + 7 and t + 8, and the stream is back to
one record a cycle. ``o_stat_stall`` pulses in t + 2, t + 3, t + 5 and
t + 6.

The book reads the estimator and comparator tables with each update, so the
data arrive in the cycle after the update. The book also raises the
estimator and comparator commit strobes itself as it sends a commit token,
so the estimator has no strobe of its own for these tables. An update that
issued on arrival takes them straight from the port at stage 1. For an
update that waits, they are written into its skid entry in that cycle, and
stage 1 reads the entry one cycle after the update left it. The entry is not
written again before then, because a token goes into an entry only when the
skid has wrapped round to it, and a full skid leaves the book no credit to
send with. The tables flip as the book sends the commit token, so an update
sees the tables of its own epoch however long it waits.

Pipeline
--------

Stage 0 is the cycle in which a record issues from the head, out of the
skid or straight from the port. It is the record's arrival cycle only when
nothing waited ahead of it and the scoreboard let it go. The state RAM is
read in stage 0 from the head's pair and slot, and every later stage counts
from it.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - issue from the skid or the port, scoreboard, slot choice, state RAM
       read, own mid ``mid_vec[0] + mid_vec[1]`` (45 bits)
   * - 1
     - tables from the port or the skid entry, merge the record (RAM or
       forward), apply the generation, store the quote and set the valid bit
       of every leg in the mask, store the own mid as leg a's mid when the
       mask names leg a, decide sample, seeding and warm, new ``w``, rows of
       ``beta * m`` and ``beta_c * m`` on the update's own mid
   * - 2
     - sums of the product rows, rounded, stored products from the RAM or a
       forward
   * - 3
     - ``r(beta * m_b)`` and ``r(beta_c * m_c)`` (own product where the mask
       names the leg, else the stored one; zero for leg c of a pair), spread
       ``s`` with leg a's stored 45-bit mid
   * - 4
     - ``e = (s << 12) - mu`` from the forwarded prior mean, base of the new
       mean, shift selects from ``k``
   * - 5
     - saturate ``d``, new ``mu`` as base plus shifted step, forwarded prior
       ``v`` into the comparators,
       which start ``d * d`` and both ``theta2 * (v >> 8)`` products
   * - 6
     - products
   * - 7
     - compare, new ``v``, reads of the pair, limit and bucket tables
   * - 8
     - ``o_sig`` registered, state record written to the RAM

The comparators use ``ut_mult`` with two stages, 28x28 for ``d * d`` and
17x47 for each threshold product (the unsigned operands get a zero sign
bit). The hedge products ``r(beta * m)`` and ``r(beta_c * m)`` (16x45,
rounded to 49 bits) are built by ``ut_booth_mult`` instead, because the
ratios come from the table read and are only valid at stage 1, while the
mid is ready a cycle earlier.

``ut_booth_mult`` is a radix-8 Booth multiplier. In stage 1 the mid
``m`` forms its nine multiples from ``-4m`` to ``4m``, negatives included.
The negatives and ``3m`` need adders, but the mid comes straight from a
register, so these adds have the whole cycle beside the table read. Each
ratio is cut into six radix-8 digits from -4 to +4 (the 16-bit ratio is
sign-extended to 18 bits), and each digit selects one multiple as its row.
The six 48-bit rows are registered with their sign bits inverted, which
makes every row a positive number. Stage 2 adds the six rows and one
constant that takes off what the inverted sign bits added, so the add tree
has no sign extension and no negation ones to take in. For example, a ratio
of -3 gives a lowest digit of -3 and five zero digits, so the lowest row
holds ``-3m`` and the other five hold zero.

The multiplier also rounds. Its parameter ``ROUND_W`` (12 in the
estimator) drops that many low bits of the 61-bit product, and the
constant of the row sum also holds ``2^11``, so the register takes bits 60
to 12 of ``beta * m + 2^11``, which is ``r(beta * m)``, with no adder of
its own. The low twelve bits of the sum are still added for their carry.
For a plain mid the product's low twelve bits are zero and the half never
carries out of them, so the result is the plain ``beta * (bid + ask)``
exactly, in the same units as before.

The radix-4 form before it (eight rows of 34 bits, with a negation one for
each negative row) was the block's latest path in ``make synth``. It met the
clock by only 0.5 ps at high effort and missed by 3.4 ps at medium effort,
in the multiplier's own estimate. Six rows need one level of carry-save
adders less than eight, and at the 33-bit mid of that release the row
registers dropped from 280 to 216 bits a multiplier. Both ``make synth``
runs of that release met the clock with the multiplier off the list of
latest paths (*Synthesis*, Three-leg baskets).

The weighted mids widened the mid by twelve fraction bits, from 33 to 45
bits. The rows grew from 36 to 48 bits, but the tree kept its six rows and
its depth, and only the final add and the stage-1 adders got longer. The
row sum is now among the latest paths of ``make pnr-synth
UNIT=ut_spread_est`` (+9.8 ps, see `Ports`_), and the stage-1 adders are
not.

The two hedge multipliers work side by side on the same mid, so a basket
costs no cycle over a pair and an update of two legs on one
instrument (legs b and c, say) has both of its products at stage 3.

The new mean is ``base + (e >>> k)``. Stage 4 picks the base (the prior
``mu``, or ``s << 12`` for a seeding sample) and turns ``k`` into one-hot
selects for the three levels of a radix-4 shifter, which shift by 0 to 3,
by 0 to 12 in steps of 4, and by 0 or 16. A record that takes no step has
neither select of the last level set, so its shifted term is zero and stage
5 is the shift and one add with no mux behind them. Every ``k`` that the
field can hold (0 to 31) gives exactly ``e >>> k``. With ``k`` as plain
select bits and the mux after the add, this path was the block's latest in
``make synth`` and missed the clock by 7 ps. With the selects from stage 4,
the block's estimate of the layout meets the clock with 10 ps to spare on a
path in risk, and every estimator path has more than +13.1 ps, the fourth
latest of the block. Moving the whole shift into stage 4 instead lengthened
``e = (s << 12) - mu`` there, and the block missed by 55 ps.

The new variance is computed in one cycle as
``v + (d2 >> k) - (v >> k) - borrow``, where ``borrow`` is set when the low
``k`` bits of ``d2`` are below those of ``v``. This equals
``v + ((d2 - v) >>> k)`` for every operand and avoids a subtract, shift and
add in series. The testbench model uses the plain form.

The record keeps ``r(beta * m_b)`` and ``r(beta_c * m_c)`` beside the
quotes, so an update of one leg does not multiply the other legs' stored
mids again. This relies on the rule that a change of ``beta`` or ``beta_c``
changes the generation, which clears every leg-valid bit before a stored
product could be used with a new ratio. Leg a has no product, so the record
keeps its 45-bit mid, because a weighted mid cannot be formed again from
the stored quote. The spread at stage 3 is then a three-term sum,
``m_a - r(beta * m_b) - r(beta_c * m_c)`` with every term already in units
of 2^-12 half tick. For a pair the last term is forced to zero, so a pair's
spread is the two-leg one bit for bit, whatever ``beta_c`` or the stored
leg-c product hold.

Stage 1 is ``ut_est_merge``, and the hedge multipliers, the stored
products and the spread (stages 1 to 3) are ``ut_est_spread``, which also
holds the products for forwarding until the state write.

Tables for the FSM and risk
---------------------------

The FSM and risk have no table ports of their own. At stage 7, the last
stage before the output register, the estimator reads the pair table
(``fsm_cfg_t``) and the bucket table by the update's pair, and the limit
table for all three legs at once by the slots that the book put in
``pupd.slot`` from its leg-table read. Leg c's slot is replaced by zero for
a pair, so a pair's third read is always of slot 0 and is not used. The address and the enable come from
the stage-7 pipeline registers, and the one-cycle reads return their data
together with ``o_sig`` one cycle later. A read is made for every update,
whether or not it signals, so the read never waits on the compare of the
same cycle.

A commit token raises ``o_fsm_commit`` and ``o_lim_commit`` when it is at
stage 7. The pair table flips on the first, and the limit and bucket tables
and the global risk values on the second, so every read after the commit's
and none before it sees the new bank. The FSM samples the global risk values
with the signal, so they belong to the same epoch as the tables.

Latency
-------

``o_sig`` is valid eight cycles after the cycle in which the record issued.
An update that finds the skid empty and no hazard issues in its arrival
cycle, so with the fourth fan-out lane arriving at cycle 6 of the latency
budget its signal leaves at cycle 14, as the budget asks. The testbench
checks the eight cycles on every record, and that four lanes right behind a
commit token each issue as they arrive.

Forwarding
----------

At stage 0 we compare the head's pair with every live update in stages 1
to 8 and keep the distance ``D`` of the youngest match (0 for none). The
distance is fixed from then on because nothing stops a record once it has
issued, so a later stage finds its source at stage ``N + D``.
Stage 8 writes the RAM in the same cycle a younger update may read it, so
``D`` runs up to 8, and each field is held past stage 8 for as long as a
younger update still needs it.

.. list-table::
   :header-rows: 1

   * - field
     - ready in the older update at stage
     - taken by the younger update at stage
     - smallest distance
   * - three leg quotes, three leg-valid bits, leg a's mid, seeded,
       ``w``, ``gen``
     - 2
     - 1
     - 1
   * - ``beta * m_b``, ``beta_c * m_c``
     - 4
     - 3
     - 1
   * - ``mu``
     - 6
     - 4
     - 2
   * - ``v``
     - 8
     - 5
     - 3

Scoreboard
----------

The variance is the binding case: the threshold products need the prior
``v`` at stage 5, and the older update has it only at stage 8. An update whose
youngest live same-pair update is one or two cycles ahead is therefore held
at the head of the skid until that distance reaches three. A held update
costs ``3 - D`` cycles, and ``o_stat_stall`` pulses once for each of them,
one cycle later. The scoreboard only looks at updates, but frame-end and
commit tokens keep their place in the stream, so one that arrives behind a
held update waits in the skid with it and issues in order.

At line rate a BBO arrives every 8 cycles and its four fan-out updates take
consecutive cycles, so two updates of one entry are at least 5 cycles apart
and the scoreboard never fires. This holds for baskets too, because an
entry takes one update per message however many of its legs the instrument
fills. Only a queue that has bunched up (for example
the fourth lane of one message directly followed by the first lane of the
next) can bring a pair within two cycles of itself.

Speculation
-----------

Each pair has two record slots in the RAM, at address ``{pair, slot}``, and
two flop vectors, ``current`` and ``dirty``. An update reads slot
``current ^ dirty`` and writes slot ``!current``, then sets ``dirty``. The
first update of a pair in a frame thus reads the committed slot and every
later one reads its own frame's slot. A good frame end applies
``current ^= dirty`` and clears ``dirty``; a bad one only clears ``dirty``.
Both take the one cycle in which the frame-end token issues.

Updates of a bad frame may still be in flight when its frame end issues.
Every stage carries a ``live`` bit and an ``open`` bit (set for tokens
issued since the last frame end). A bad frame end clears ``live`` in every
open stage and a frame end of either kind clears ``open``, so the scoreboard
and the forwarding never take a record from a discarded frame. Those updates
still write their slot, which is the discarded one, and the next update of
the pair overwrites it.

Generation, reseed and reset
----------------------------

The record stores the configuration generation ``gen`` it was written under.
When an update finds a ``gen`` that differs from the one it read from the
parameter table, it clears all three leg-valid bits and the seeded bit
before it stores its own quote. The new quote is therefore not a sample
until every other leg of the entry has delivered a quote too, and the first
sample after that reseeds the entry. A pair that becomes a basket thus never
reads a leg-c mid that it did not receive after the change. The quotes
themselves are kept, so a leg that is not valid still shows its last stored
quote in ``o_sig.leg`` (leg c only for a basket).

Leg c is stored only when ``est_cfg_t.basket`` is set, so a leg-c bit in a
pair's mask would be dropped. The book never sends one, and an assertion
checks that every update has a mask that is not empty and names leg c only
in a basket.

The clear is taken at the pair's next update rather than at the commit.
The two differ only if the generation wraps to its old value (256 changes)
without an update of the pair in between.

Reset clears ``current``, ``dirty`` and a vector ``written`` with one bit per
pair and slot. An update that reads a slot whose ``written`` bit is clear
takes an all-zero record (no valid leg, not seeded, zero quotes, leg a's
mid, ``mu``, ``v`` and ``w``), so nothing written to the RAM before reset is used. The
bit is kept per slot, not per pair, so that a first update after reset in a
bad frame leaves the pair unseeded. There is no initialisation walk, and
``o_init_done`` rises in the second cycle after reset. Nothing issues before
then, so a record that arrives in the first cycle after reset is taken into
the skid and issues in the second. Reset empties the skid, and the book
starts again with all three credits.

Output record
-------------

For an update, ``o_sig`` carries the pair, the signal, ``sampled`` (the
update was a sample, seeding or not), ``tradable``, epoch and trace as they
came in, and the leg quotes after the store: legs a and b, and leg c for a
basket (zero for a pair). ``warm`` is set when the entry was seeded before
this update and its prior ``w`` is at least ``warm_len``. A seeded entry
always has every leg valid, so in practice ``warm`` can only be set on a
non-seeding sample, and a signal fires only on a warm, tradable one. Frame-end
and commit records carry their ``fend`` and ``epoch`` with the signal fields
cleared.

Stage events
------------

The estimator raises two stage events for every ``PK_UPD`` token, each a
registered ``stage_ev_t`` valid for one cycle, with the tag and lane of the
token's trace. Frame-end and commit tokens raise none, and neither event is
ever ``last``.

.. list-table::
   :header-rows: 1

   * - output
     - reference cycle
     - tap delay
   * - ``o_ev_estimate``
     - the cycle the update issues
     - 1
   * - ``o_ev_compare``
     - the cycle of the update's ``o_sig_valid``
     - 1

So ``COMPARE`` is valid eight cycles after ``ESTIMATE``. An update that
waits in the skid raises ``ESTIMATE`` only when it issues, so the wait
shows as time between the book's ``FANOUT`` and ``ESTIMATE``. An update of a
bad frame that is still in flight at its frame end raises both events like
any other.

Storage
-------

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - pair-state RAM (``ut_ram_1r1w``)
     - 512 words of 605 bits (three legs of 107 bits, leg a's mid 45,
       control 25, two hedge products of 49, ``mu`` 62, ``v`` 54)
   * - ``current``, ``dirty``
     - 256 flops each
   * - ``written``
     - 512 flops
   * - skid buffer
     - three entries (``PUPD_CREDITS``) of a record, its estimator parameters
       and its thresholds
   * - hedge product rows
     - two multipliers of six 48-bit rows

What a verifier can observe
---------------------------

The unit testbench plays the book and the configuration unit. It sends the
pair stream with credits, taking a returned credit at once, and answers the
estimator and comparator reads with the update from banked tables that flip
as it sends a commit. In every other cycle it drives random values on those
inputs, and on the pair stream while it sends nothing, so an update that took
its tables from the wrong cycle is caught. A gap in the stimulus counts idle
cycles after the previous token issued, so the stream behaves as a book
queue that the estimator holds.

It compares every output record and every state write (the RAM write port
of ``u_state``) with a model written from *Spread estimator arithmetic*.
Each credit tells it that the oldest waiting token issued in the cycle
before, and from that it checks the eight-cycle latency of every token, the
``ESTIMATE`` and ``COMPARE`` events (cycle, tag and lane, with random tags
on every update) and that ``o_stat_stall`` pulses exactly in the cycle after
each cycle in which a token waited and none issued. In the cycle before
every update's output it checks the three read enables, the pair on both
pair reads and the three legs' slots on the limit reads (leg c's zero for a
pair, although the testbench drives a slot there). In the cycle before a
commit token's output both commit strobes must be high, and in every other
cycle they and the read enables must be low. It fails if more records wait
than the skid has entries.

For the timed streams below it also predicts when each record arrives and
issues, from the rules above: a record arrives a cycle after the one before
it, or two cycles after the record three ahead of it issued if that is
later, and it issues no earlier than it arrives, a cycle after the record
before it and three cycles after the youngest live update of its pair.

Verification
------------

``make unit-est`` runs the testbench (``dv/unit/est``) and then holds the
dumped mean and variance trajectories of pairs, baskets, weighted pairs and
weighted baskets to a float64 EWMA in NumPy. The float64 reference of a
weighted entry takes the specified weighted mids and rounds no product.

.. list-table::
   :header-rows: 1

   * - phase
     - what it drives
   * - reset
     - a token arriving in the first cycle after reset, which waits in the
       skid and issues in the second
   * - reseed
     - a pair disabled and re-enabled while its legs moved, then re-legged;
       no sample until both legs deliver, the reseed redone after a bad frame
   * - boundaries
     - ``d2`` exactly on ``theta_in2 * (v >> 8)`` and on the exit threshold,
       ``d = 0``, deviations one step inside and on the saturation limit
   * - bad frame
     - two pairs with the same good traffic, one also with bad frames of
       close updates; their states must agree afterwards
   * - distance
     - same-pair updates at every distance from 1 to 11, with good and bad
       frame ends, at k of 2, 9 and 16; stall cycles checked against the rule
   * - trajectories
     - one pair at every k from 2 to 16, each run for at least three time
       constants (196,608 samples at k = 16)
   * - line rate
     - a BBO every 8 cycles, every instrument in four pairs, commits and bad
       frames; no stall allowed
   * - random
     - random pairs, legs, gaps, verdicts and commits (k, thresholds, warm-up,
       seed, beta and generation), then extreme prices and hedge ratios, then
       resets in mid-traffic, which also drop the tokens in the skid
   * - lanes behind a commit
     - four messages, each a commit token that changes the tables, four
       fan-out lanes and a frame end, back to back; every record must arrive
       one cycle after the one before it and issue in its arrival cycle
   * - close updates in the skid
     - three updates of one pair a cycle apart, a frame end (good, then bad)
       and a commit token that changes the pair's tables, then four more
       updates and a frame end; the arrival and issue cycles must follow the
       rules, the skid must fill, and the commit must leave with its strobes
   * - basket reseed
     - a warm pair becomes a basket, then ``beta_c`` changes, then ``beta``
       with the reseed in a bad frame, then the basket becomes a pair and a
       basket again; no sample until every leg has delivered after each
       change, and each reseed's ``mu`` checked against a value worked out
       by hand
   * - basket legs on one instrument
     - baskets with legs a and c, b and c, a and b, and all three on one
       instrument, and a pair with both legs on one instrument; each update
       of the shared instrument is one sample, and the seeding ``mu`` is
       checked by hand
   * - basket extremes
     - deviations one step inside, on and past the saturation limit through
       leg b and through leg c; every leg at the price limits with both
       ratios at -8.0, including one update that swings ``s`` over its whole
       range; the model must see both ends of the basket range of ``s``
   * - basket distance
     - same-entry basket updates at every distance from 1 to 11, leg after
       leg so that both stored products are forwarded, and an entry with
       legs b and c on one instrument, at k of 2, 9 and 16; stall cycles
       checked against the rule
   * - basket trajectories
     - one basket at every k from 2 to 16, run as long as the pairs'
   * - mixed line rate
     - a BBO every 8 cycles over 32 baskets and 16 pairs, every instrument a
       leg of three baskets and one pair, commits and bad frames; no stall
       allowed
   * - random baskets
     - random pairs and baskets with commits that change the leg count, the
       legs and both ratios (legs sometimes sharing an instrument), then
       extreme prices and ratios, then resets in mid-traffic
   * - weight examples
     - the testbench's own weight and reciprocal against the examples of
       *Spread estimator arithmetic* (255 to 1 gives 4,062, 1,048,574 to 1
       gives 4,097, saturated to 4,096), the table's ends and an even book
   * - weighted trajectories
     - 15 weighted pairs and 15 weighted baskets at k from 2 to 16, as long
       as the plain ones, quotes 0 to 8 ticks wide and sometimes 64, random
       quantities; the mids reach the estimator as vectors split six ways,
       among them carry-save pairs and vectors that wrap past 2^45
   * - weighted distance
     - a pair, a basket and a basket with legs b and c on one instrument, at
       every distance from 1 to 11 and k of 2, 9 and 16, plain entries in
       between and a bad frame in three of eight repeats; after each pattern
       a lone leg b update samples with the stored leg a mid
   * - weighted line rate
     - the mixed line rate with every entry weighted; no stall allowed
   * - weighted rounding ties
     - quotes 2,048 ticks wide with an odd weight and an odd hedge ratio, so
       that a hedge product's low 12 bits are exactly 0x800, positive and negative, on leg b of a
       pair and leg c of a basket; 16 seeding means worked out by hand
   * - weighted extremes
     - every leg on one instrument, ratios at -8.0, quotes from -2^31 to
       2^31 - 1 with the weight saturated at -1 and then +1, so that ``s``
       reaches both ends of the basket range, then random full-range quotes
       and quantities
   * - random weighted
     - plain and weighted entries on shared instruments, commits that change
       the kind, the legs, the leg count and both ratios, then extreme
       prices, then resets in mid-traffic

.. list-table::
   :header-rows: 1

   * - result (``make unit-est``)
     - value
   * - checks, stage events, table strobes and hedge multiplier products
       included
     - 43,380,767 passed, 0 failed
   * - hedge multiplier products, exact and rounded
     - 171,008
   * - largest mean error of a pair, any k
     - 1.86e-3 half tick at k = 16 (bound 2^-7 half tick)
   * - largest variance error of a pair after warm-up, any k
     - 8.3e-6 relative, at k = 2 (bound 1%)
   * - largest mean error of a basket, any k
     - 1.86e-3 half tick at k = 16 (bound 2^-7 half tick)
   * - largest variance error of a basket after warm-up, any k
     - 1.6e-5 relative, at k = 2 (bound 1%)
   * - largest mean error of a weighted pair, weighted basket, any k
     - 1.855e-3, 1.865e-3 half tick, both at k = 16 (bound 2^-7 half tick)
   * - largest variance error of a weighted pair, weighted basket after
       warm-up, any k
     - 1.66e-5, 1.31e-5 relative, both at k = 2 (bound 1%)
   * - weighted mids formed by the testbench and checked against NumPy
     - 814,981, worst 2.49e-3 tick for quotes up to four ticks wide
   * - samples, of them basket samples
     - 1,650,119, 819,691
   * - weighted samples, of them basket samples
     - 813,473, 407,280
   * - saturated deviations, of them in baskets
     - 12,527, 3,656
   * - stage events checked
     - 3,312,678
   * - updates whose reads were checked, commits whose strobes were checked
     - 1,656,317, 820
   * - held cycles, records that waited in the skid
     - 597,387, 1,429,018
   * - held cycles in the three line-rate phases
     - 0

The phases up to the close updates in the skid drive the same stimulus as
the two-leg testbench did. That testbench, changed only for the new records,
also passes on the basket RTL with the same 11,063,257 checks as on the
two-leg estimator, and its model holds every pair update's output and state
write to the bit. This shows a pair's arithmetic unchanged on that stimulus.
No formal equivalence between the two RTL versions was run.

The phases before the weight examples send plain updates only, with the
mid vectors ``bid <<< 12`` and ``ask <<< 12`` that the book sends for a
plain entry, and they pass with the same results as before the 45-bit mid
and the rounded products, which shows the plain arithmetic unchanged on that
stimulus. The weighted phases form each mid in the testbench from the
quote and quantities, as *Spread estimator arithmetic* gives it.

``tb_booth_mult`` checks the multiplier on its own, at every operand shape
that the testbench lists, each time with an exact instance (``ROUND_W`` 0)
and a rounded one (``ROUND_W`` 12, or half the product's bits for a product
of 24 bits or less), against 64-bit integer arithmetic of the same operands.
The small shapes take every operand pair. The listed shapes include
the plain mid's 16x33 and the estimator's own 16x45.

The stage events were checked in the unit testbench only. They were not in
the top-level suite or the mutant table when this page was written.
