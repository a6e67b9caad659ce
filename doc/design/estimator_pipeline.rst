Estimator pipeline
==================

``ut_spread_est`` takes one pair update a cycle from the book, keeps each
pair's spread mean and variance, and passes every token on to the pair FSM
with the comparator signal exactly eight cycles after it was accepted. The
arithmetic is the one in *Spread estimator arithmetic*, bit for bit. The
comparators (``ut_hyst_cmp``) sit inside the estimator and are not seen at
the top level.

A pair's whole state lives in one record in a 1R1W RAM. An update reads the
record in the cycle it is accepted, adds its quote, and writes the new record
back seven cycles later. Updates of the same pair can follow each other more
closely than that, so every stage that needs a state field takes it from the
youngest older update of the same pair that is still in flight, and falls
back to the RAM only when there is none.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_pupd_valid``, ``o_pupd_ready``, ``i_pupd``
     - in, out, in
     - pair stream from the book (updates, frame ends, commits)
   * - ``o_est_rd_en``, ``o_est_rd_pair``, ``i_est_rd_data``
     - out, out, in
     - estimator parameters of the active bank, data one cycle after the read
   * - ``o_cmp_rd_en``, ``o_cmp_rd_pair``, ``i_cmp_rd_data``
     - out, out, in
     - squared thresholds of the active bank, data one cycle after the read
   * - ``o_est_commit``, ``o_cmp_commit``
     - out
     - one-cycle pulse in the cycle a commit token is accepted
   * - ``o_sig_valid``, ``o_sig``
     - out
     - one record per accepted token, in order, no backpressure
   * - ``o_ev_estimate``, ``o_ev_compare``
     - out
     - stage events of pair updates (see `Stage events`_)
   * - ``o_init_done``
     - out
     - high from the second cycle after reset
   * - ``o_stat_stall``
     - out
     - one pulse per cycle in which the scoreboard held an update

Pipeline
--------

Stage 0 is the cycle in which the update is accepted. Both configuration
tables and the state RAM are read in that cycle, so a commit token flips both
tables as it is accepted and every update sees the tables of its own epoch.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - accept, scoreboard, slot choice, reads of the state RAM and both
       tables, own mid ``bid + ask``
   * - 1
     - merge the record (RAM or forward), apply the generation, store the
       quote and the leg-valid bit, decide sample, seeding and warm, new
       ``w``, start ``beta * m`` on the update's own mid
   * - 2
     - mid of leg a from the merged record
   * - 3
     - ``beta * m_b`` (own product for a leg-b update, else the stored one),
       spread ``s``
   * - 4
     - ``e = (s << 12) - mu`` from the forwarded prior mean
   * - 5
     - saturate ``d``, new ``mu``, forwarded prior ``v`` into the comparators,
       which start ``d * d`` and both ``theta2 * (v >> 8)`` products
   * - 6
     - products
   * - 7
     - compare, new ``v``
   * - 8
     - ``o_sig`` registered, state record written to the RAM

The multipliers are ``ut_mult`` with two stages: 16x33 for ``beta * m``,
28x28 for ``d * d`` and 17x47 for each threshold product (the unsigned
operands get a zero sign bit).

The new variance is computed in one cycle as
``v + (d2 >> k) - (v >> k) - borrow``, where ``borrow`` is set when the low
``k`` bits of ``d2`` are below those of ``v``. This equals
``v + ((d2 - v) >>> k)`` for every operand and avoids a subtract, shift and
add in series. The testbench model uses the plain form.

The record keeps ``beta * m_b`` beside the quotes, so a leg-a update does
not multiply the stored leg b again. This relies on the rule that a change
of ``beta`` changes the generation, which clears both leg-valid bits before
the stored product could be used with a new ``beta``.

Latency
-------

``o_sig`` is valid eight cycles after the cycle that accepted the update.
With the fourth fan-out lane accepted at cycle 6 of the latency budget, its
signal leaves at cycle 14, as the budget asks. The testbench checks the
eight cycles on every token.

Forwarding
----------

At stage 0 we compare the incoming pair with every live update in stages 1
to 8 and keep the distance ``D`` of the youngest match (0 for none). The
distance is fixed from then on because the pipeline never stalls once an
update is accepted, so a later stage finds its source at stage ``N + D``.
Stage 8 writes the RAM in the same cycle a younger update may read it, so
``D`` runs up to 8, and each field is held past stage 8 for as long as a
younger update still needs it.

.. list-table::
   :header-rows: 1

   * - field
     - ready in the older update at stage
     - taken by the younger update at stage
     - smallest distance
   * - leg quotes, leg-valid bits, seeded, ``w``, ``gen``
     - 2
     - 1
     - 1
   * - ``beta * m_b``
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
at the port (``o_pupd_ready`` low) until that distance reaches three. A
held update costs ``3 - D`` cycles, and ``o_stat_stall`` pulses once for each
of them, one cycle later. Frame-end and commit tokens never stall.

At line rate a BBO arrives every 8 cycles and its four fan-out updates take
consecutive cycles, so two updates of one pair are at least 5 cycles apart
and the scoreboard never fires. Only a queue that has bunched up (for example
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
Both take the one cycle in which the frame-end token is accepted.

Updates of a bad frame may still be in flight when its frame end is accepted.
Every stage carries a ``live`` bit and an ``open`` bit (set for tokens
accepted since the last frame end). A bad frame end clears ``live`` in every
open stage and a frame end of either kind clears ``open``, so the scoreboard
and the forwarding never take a record from a discarded frame. Those updates
still write their slot, which is the discarded one, and the next update of
the pair overwrites it.

Generation, reseed and reset
----------------------------

The record stores the configuration generation ``gen`` it was written under.
When an update finds a ``gen`` that differs from the one it read from the
parameter table, it clears both leg-valid bits and the seeded bit before it
stores its own quote. The new quote is therefore not a sample until the other
leg has delivered a quote too, and the first sample after that reseeds the
pair. The quotes themselves are kept, so a leg that is not valid still shows
its last stored quote in ``o_sig.leg``.

The clear is taken at the pair's next update rather than at the commit.
The two differ only if the generation wraps to its old value (256 changes)
without an update of the pair in between.

Reset clears ``current``, ``dirty`` and a vector ``written`` with one bit per
pair and slot. An update that reads a slot whose ``written`` bit is clear
takes an all-zero record (no valid leg, not seeded, zero quotes, ``mu``,
``v`` and ``w``), so nothing written to the RAM before reset is used. The
bit is kept per slot, not per pair, so that a first update after reset in a
bad frame leaves the pair unseeded. There is no initialisation walk, and
``o_pupd_ready`` and ``o_init_done`` rise in the second cycle after reset.

Output record
-------------

For an update, ``o_sig`` carries the pair, the signal, ``sampled`` (the
update was a sample, seeding or not), ``tradable``, epoch and trace as they
came in, and both leg quotes after the store. ``warm`` is set when the pair
was seeded before this update and its prior ``w`` is at least ``warm_len``.
A seeded pair always has both legs valid, so in practice ``warm`` can only
be set on a non-seeding sample, and a signal fires only on a warm, tradable
one. Frame-end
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
     - the cycle the update is accepted (``i_pupd_valid`` and
       ``o_pupd_ready``)
     - 1
   * - ``o_ev_compare``
     - the cycle of the update's ``o_sig_valid``
     - 1

So ``COMPARE`` is valid eight cycles after ``ESTIMATE``. An update that the
scoreboard holds raises ``ESTIMATE`` only when it is accepted, so the hold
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
     - 512 words of 404 bits
   * - ``current``, ``dirty``
     - 256 flops each
   * - ``written``
     - 512 flops

What a verifier can observe
---------------------------

The unit testbench drives the pair stream, answers both table reads from
banked tables that flip on the commit pulses, and compares every output
record and every state write (the RAM write port of ``u_state``) with a
model written from *Spread estimator arithmetic*. It also checks the
eight-cycle latency of every token and that ``o_stat_stall`` pulses once per
held cycle. Every ``ESTIMATE`` and ``COMPARE`` event is checked for its cycle,
tag and lane against the accepted token and the model's output record, with
random tags on every update.

Verification
------------

``make unit-est`` runs the testbench (``dv/unit/est``) and then holds the
dumped mean and variance trajectories to a float64 EWMA in NumPy.

.. list-table::
   :header-rows: 1

   * - phase
     - what it drives
   * - reset
     - a token waiting in the first cycle after reset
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
       resets in mid-traffic

.. list-table::
   :header-rows: 1

   * - result (``make unit-est``)
     - value
   * - model checks, stage events included
     - 10,120,122 passed, 0 failed
   * - largest mean error, any k
     - 1.85e-3 half tick at k = 16 (bound 2^-7 half tick)
   * - largest variance error after warm-up, any k
     - 8.4e-6 relative, at k = 16 (bound 1%)
   * - stage events checked
     - 833,507

The stage events were checked in the unit testbench only. They were not in
the top-level suite or the mutant table when this page was written.
