Spread estimator arithmetic
===========================

Every pair-table entry keeps an exponentially weighted mean and variance of
its spread. An entry is a pair (legs a and b) or a basket (legs a, b and c).
The arithmetic below is exact: the reference model and the RTL must agree to
the bit, so every width, shift and rounding is stated. All values are two's
complement, and ``>>>`` is an arithmetic shift right, which rounds toward
minus infinity.

Quantities
----------

.. list-table::
   :header-rows: 1

   * - name
     - format
     - meaning
   * - ``m``
     - signed 45 bits, units of 2^-12 half tick
     - mid of one leg, ``m = (bid + ask) << 12`` for a plain entry and the
       weighted mid ``m_w`` for a weighted one (see `Weighted mid`_)
   * - ``beta``, ``beta_c``
     - signed 16 bits, Q4.12
     - hedge ratios of leg b and leg c, value ``beta / 4096``
   * - ``s``
     - signed 50 bits, units of 2^-12 half tick
     - spread, ``s = m_a - r(beta * m_b) - r(beta_c * m_c)`` with
       ``r(x) = (x + 2^11) >>> 12``; a pair has no ``beta_c * m_c`` term
   * - ``mu``
     - signed 62 bits, units of 2^-24 half tick
     - mean of ``s``
   * - ``v``
     - unsigned 54 bits, units of 2^-24 half tick squared
     - variance of ``s``
   * - ``e``
     - signed 63 bits, units of 2^-24 half tick
     - ``e = (s << 12) - mu``, exact
   * - ``d``
     - signed 28 bits, units of 2^-12 half tick
     - deviation, ``e >>> 12`` saturated to ``[-(2^27 - 1), 2^27 - 1]``
   * - ``d2``
     - unsigned 54 bits, units of 2^-24 half tick squared
     - ``d * d``
   * - ``k``
     - 5 bits, 2 to 16
     - decay shift
   * - ``theta_in2``, ``theta_out2``
     - unsigned 16 bits, Q8.8
     - squared thresholds, ``theta * theta`` with ``theta`` in unsigned Q4.4
   * - ``w``
     - unsigned 16 bits
     - samples since the entry was seeded, saturating at 65,535

For a plain entry every ``m`` has twelve zero fraction bits, so ``r`` drops
only zeros and ``s = ((bid_a + ask_a) << 12) - beta * (bid_b + ask_b) -
beta_c * (bid_c + ask_c)`` exactly, as in release 1.0.

A butterfly ``m_a - 2 m_b + m_c`` is a basket with ``beta = 8192`` (2.0)
and ``beta_c = -4096`` (-1.0).

Weighted mid
------------

A pair-table entry with ``WEIGHTED`` set uses the size-weighted mid of
every leg, taken from the last BBO of its instrument that issued updates,
with ``bq`` and ``aq`` the bid and ask quantities of that message:

``m_w = (bid * aq + ask * bq) / (bq + aq)`` in ticks, which is
``(bid + ask) + (ask - bid) * u`` half ticks with ``u = (bq - aq) / (bq +
aq)``.

An entry with ``WEIGHTED`` clear is plain and uses ``bid + ask``. One BBO on
an instrument that is a leg of a plain and of a weighted entry gives each
entry its own kind of mid. A BBO issues updates only when both quantities
are non-zero, so ``bq + aq`` is never zero.

The weight is computed from the two 32-bit quantities in these steps. Every
value is an integer, and the steps are exact as written.

1. ``S = bq + aq`` (unsigned 33 bits) and ``D = bq - aq`` (signed 33 bits).
2. ``p`` is the bit position of the leading one of ``bq | aq`` (0 to 31)
   and ``h = p - 12``.
3. If ``h >= 0``, ``Sn = S >> h`` and ``Dn = D >>> h``. Otherwise ``Sn = S
   << -h`` and ``Dn = D << -h``. Because ``2^p <= S < 2^(p+2)``, ``Sn``
   lies in ``[2^12, 2^14)`` and ``Dn`` in ``[-2^14, 2^14)``.
4. ``i = Sn >> 3``, from 512 to 2,047.
5. ``R = recip(i)``, the nearest integer to ``2^24 / (2 i + 1)``, from
   4,097 to 16,368. The quotient is never a half, so no tie arises.
6. ``P = Dn * R`` (signed 29 bits) and ``u0 = (P + 2^13) >>> 14``.
7. ``u = min(max(u0, -4096), 4096)``, a signed 14-bit value in units of
   2^-12.

``recip`` is a table of 1,536 constants. The RTL holds it as a generated
case function, and the reference model computes it from the formula. The
saturation in step 7 acts only on books more lopsided than about 2,048 to 1,
where the rounded reciprocal can carry ``u0`` just past 4,096 (for example
``bq`` = 1,048,574 and ``aq`` = 1).

The weighted mid is then formed exactly, with no rounding:

``m_w = ((bid + ask) << 12) + (ask - bid) * u``, signed 45 bits in units of
2^-12 half tick.

``m_w`` lies between ``2 bid`` and ``2 ask`` half ticks, so it stays in the
range of every mid given below and the range of the spread does not change.
At ``u = -4096`` it is exactly ``2 bid``, one unit of a half tick below
the lowest plain mid that a valid quote can give.

Error bounds
~~~~~~~~~~~~

Against the exact ratio, ``|u / 4096 - (bq - aq) / (bq + aq)|`` is at most
2^-9. The index of step 4 drops less than 8 units of ``Sn``, and the table is
taken at the middle of that step, which gives up to 2^-10. The floor of
``Dn`` adds up to 2^-12, the rounding of ``R`` up to 2^-13 and the rounding
of step 6 up to 2^-13, so the sum is at most 3 * 2^-11. Saturation only
moves ``u`` toward the exact ratio, which lies strictly inside (-1, 1).

The weighted mid inherits the bound with the quoted spread ``ask - bid`` as
factor and no loss of its own. It lies within ``(ask - bid) * 2^-10`` tick of
the exact size-weighted mid, so within 2^-8 tick for quoted spreads of up to
four ticks. For example, bid 100, ask 108, ``bq`` 255 and ``aq`` 1 give
``u`` = 4,062 where the exact ratio is 4,064 units, so ``m_w`` is
215.93359375 half ticks against the exact 215.9375. The error, 2^-9 tick, is
within the bound of ``8 * 2^-10`` tick for this eight-tick spread. The book
of ``bq`` = 1,048,574 and ``aq`` = 1 gives ``u0`` = 4,097, which saturates
to 4,096.

Range of the spread
-------------------

A mid lies in ``[-2^32, 2^32 - 2]`` and a hedge ratio in
``[-2^15, 2^15 - 1]``, so one hedge product ``beta * m`` lies in
``[-2^47 + 2^16, 2^47]``. A pair's spread therefore stays within
``|s| <= 2^47 + 2^44``. A basket adds a second product, which doubles the
range.

.. list-table::
   :header-rows: 1

   * - entry
     - smallest ``s``
     - largest ``s``
   * - pair
     - ``-(2^47 + 2^44)``
     - ``2^47 + 2^44 - 2^13 - 2^16``
   * - basket
     - ``-(2^48 + 2^44)``
     - ``(2^32 - 2) * (2^12 + 2^16)``

Both extremes of the basket are reached with every leg at its price limit
and both hedge ratios at -8.0, and only by a weighted entry, because a
valid quote has its bid below its ask. For example, every leg quoted with
bid ``-2^31`` and a weight saturated at -1 gives ``-(2^48 + 2^44)`` units
of 2^-12 half tick (about ``-7.3e10`` half ticks). The basket range still fits the 50 bits of ``s``, so no width
changes. ``s << 12`` then stays within ``2^60 + 2^56`` in magnitude, inside
the 62 bits of ``mu``, and ``e``, the difference of two such values, stays
below ``2^61 + 2^57``, inside its 63 bits.

Saturation of the deviation
---------------------------

``d`` keeps its 28 bits for baskets, so the comparators and ``v`` are the
same for both kinds of entry. ``d`` is exact while ``|s - mu|`` stays below
2^15 half ticks (16,384 ticks) and saturates beyond it, for a basket as for
a pair. The largest deviation that can occur grows with the range of ``s``,
from ``2^36 + 2^33`` half ticks for a pair to ``2^37 + 2^33`` for a basket,
so a basket saturates ``d`` over a larger share of its range. Saturation
affects only ``d`` and ``d2``. The mean always moves by the exact ``e``.

Guard bits
----------

We keep 24 fraction bits in ``mu`` and ``v``. A floor shift loses less than
one unit of the last place in each update, and at decay ``k`` the losses add
up to less than ``2^k`` units in steady state. At ``k = 16`` that is
``2^-8`` half tick for the mean, half the allowed ``2^-8`` tick, and
``2^-8`` half tick squared for the variance, which is under 1% of any
variance above 0.4 half tick squared. The losses do not depend on the range
of ``s``, so the same guard bits serve pairs and baskets.

The targets are a mean within 2^-8 tick and a variance within 1% of a
float64 EWMA after warm-up, at every ``k`` from 2 to 16, for pairs and
baskets. *Estimator pipeline*, section Verification, gives the errors that
``make unit-est`` measures.

One sample
----------

A pair update carries a leg mask and the mid of its kind for its entry. It
stores its quote and mid in every leg that the mask names and marks those
legs valid. Leg c exists only in a basket. When every leg of the entry is
valid after the store (a and b for a pair, a, b and c for a basket), the
update is a sample and the steps below run with the entry's prior ``mu``,
``v`` and ``w``. Otherwise nothing else changes and no signal can fire.

In a basket, two legs on one instrument take one update. For example, a
basket whose legs a and c are both instrument X gets one update per BBO on
X, with a mask of legs a and c, and that update is one sample with the new
mid in both places.

If the entry is not seeded, the sample seeds it:

* ``mu = s << 12``
* ``v = seed_var << 16`` (``seed_var`` is in units of 2^-8 half tick squared)
* ``w = 0``, and the entry is now seeded.

A seeding sample never fires a signal. Otherwise:

1. ``e = (s << 12) - mu`` and ``d``, ``d2`` as in the table, from the prior
   ``mu``.
2. ``rhs_in = theta_in2 * (v >> 8)`` and ``rhs_out = theta_out2 * (v >> 8)``,
   62-bit products in units of 2^-24 half tick squared, from the prior ``v``.
3. The entry is warm when the prior ``w >= warm_len``.
4. If the entry is warm and the update is tradable:

   * entry fires when ``d != 0`` and ``d2 >= rhs_in``; it is a long-spread
     entry (buy leg a) when ``d < 0`` and a short-spread entry when ``d > 0``;
   * otherwise exit fires when ``d2 < rhs_out``.

5. ``mu = mu + (e >>> k)``
6. ``v = v + ((d2 - v) >>> k)``, with the difference taken as a signed 55-bit
   value
7. ``w = min(w + 1, 65535)``

Seeding and validity
--------------------

An entry's leg-valid bits, all three, and its seeded bit are cleared when
any of the following happens, so the next samples use only prices delivered
after it:

* reset (every entry);
* a commit that changes the entry's enable, its leg count, any of its legs,
  ``WEIGHTED``, ``beta`` or ``beta_c`` (the entry's configuration
  generation ``gen`` changes).

A pair that becomes a basket therefore waits for a quote on every leg,
leg c included, before its first sample, and that sample reseeds it.
``k``, the thresholds, ``warm_len`` and ``seed_var`` can change without
clearing anything; ``mu`` and ``v`` carry over.

Speculation
-----------

Every change that a message makes to an entry's state (leg quotes and valid
bits, ``mu``, ``v``, ``w``, seeded bit and generation) is speculative until
its frame's verdict. A good verdict keeps the changes and a bad verdict
discards them, so the entry's state is exactly as if the bad frame had never
arrived. A reseed in a bad frame is therefore redone on the next good sample.
