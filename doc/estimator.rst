Spread estimator arithmetic
===========================

Every pair keeps an exponentially weighted mean and variance of its spread.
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
     - signed 33 bits, half ticks
     - mid of one leg, ``m = bid + ask``
   * - ``beta``
     - signed 16 bits, Q4.12
     - hedge ratio, value ``beta / 4096``
   * - ``s``
     - signed 50 bits, units of 2^-12 half tick
     - spread, ``s = (m_a << 12) - beta * m_b``, exact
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
     - samples since the pair was seeded, saturating at 65,535

The deviation is exact while ``|s - mu|`` stays below 2^15 half ticks (16,384
ticks) and saturates beyond it. Saturation affects only ``d`` and ``d2``; the
mean always moves by the exact ``e``.

Guard bits
----------

We keep 24 fraction bits in ``mu`` and ``v``. A floor shift loses less than
one unit of the last place in each update, and at decay ``k`` the losses add
up to less than ``2^k`` units in steady state. At ``k = 16`` that is
``2^-8`` half tick for the mean, half the allowed ``2^-8`` tick, and
``2^-8`` half tick squared for the variance, which is under 1% of any
variance above 0.4 half tick squared.

One sample
----------

A pair update stores the updated leg's quote in the pair's state and marks
that leg valid. When both legs are valid after the store, the update is a
sample and the steps below run with the pair's prior ``mu``, ``v`` and ``w``.
Otherwise nothing else changes and no signal can fire.

If the pair is not seeded, the sample seeds it:

* ``mu = s << 12``
* ``v = seed_var << 16`` (``seed_var`` is in units of 2^-8 half tick squared)
* ``w = 0``, and the pair is now seeded.

A seeding sample never fires a signal. Otherwise:

1. ``e = (s << 12) - mu`` and ``d``, ``d2`` as in the table, from the prior
   ``mu``.
2. ``rhs_in = theta_in2 * (v >> 8)`` and ``rhs_out = theta_out2 * (v >> 8)``,
   62-bit products in units of 2^-24 half tick squared, from the prior ``v``.
3. The pair is warm when the prior ``w >= warm_len``.
4. If the pair is warm and the update is tradable:

   * entry fires when ``d != 0`` and ``d2 >= rhs_in``; it is a long-spread
     entry (buy leg a) when ``d < 0`` and a short-spread entry when ``d > 0``;
   * otherwise exit fires when ``d2 < rhs_out``.

5. ``mu = mu + (e >>> k)``
6. ``v = v + ((d2 - v) >>> k)``, with the difference taken as a signed 55-bit
   value
7. ``w = min(w + 1, 65535)``

Seeding and validity
--------------------

A pair's two leg-valid bits and its seeded bit are cleared when any of the
following happens, so the next samples use only prices delivered after it:

* reset (every pair);
* a commit that changes the pair's enable, either leg or ``beta`` (the
  pair's configuration generation ``gen`` changes).

``k``, the thresholds, ``warm_len`` and ``seed_var`` can change without
clearing anything; ``mu`` and ``v`` carry over.

Speculation
-----------

Every change that a message makes to a pair's state (leg quotes and valid
bits, ``mu``, ``v``, ``w``, seeded bit and generation) is speculative until
its frame's verdict. A good verdict keeps the changes and a bad verdict
discards them, so the pair's state is exactly as if the bad frame had never
arrived. A reseed in a bad frame is therefore redone on the next good sample.
