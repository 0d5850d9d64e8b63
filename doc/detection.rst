Boxcar and S/N
==============

Detection takes the dedispersed samples of every trial DM, forms boxcar sums
at five widths and scores each sum in standard deviations of the noise. Two
units do the work. ``igz_box`` keeps a short history per DM and forms the
sums, and ``igz_snr`` keeps the noise estimate per width and DM group,
applies the threshold, picks the best width and sends hits to the clusterer.
Both take one beat per trial DM, at most one every 16 cycles, and neither
can stall.

All arithmetic below is in integers. ``a >> n`` on a signed value is an
arithmetic shift (rounds toward minus infinity), ``min`` and ``max`` are
plain integer minimum and maximum, and ``|a|`` is the magnitude. Values
marked Q.6 are integers that count units of 2^-6 of a boxcar unit.

Boxcar sums
-----------

For every DM, ``igz_box`` keeps the last 15 dedispersed samples of that DM
in one 192-bit row of a single-port RAM, addressed by the DM index. Sample
``h[j]`` (``j`` = 0 to 14, oldest first) sits in bits ``12j+11:12j`` and bits
191:180 hold zero. When the beat of DM ``d`` for the batch at time ``t``
arrives with samples ``s[0..3]`` (lane 0 oldest), the unit forms the
19-sample sequence

.. code-block:: text

   x[j]      = h[j]          j = 0..14   (times t-15 .. t-1)
   x[15 + k] = s[k]          k = 0..3    (times t .. t+3)

and the boxcar of width code ``w`` (width ``2^w`` samples) at lane ``k`` is

.. code-block:: text

   B[k][w] = sum of x[i] for i = 15+k-2^w+1 .. 15+k

so the sample time of a boxcar is its newest sample, ``t + k``. The sum is
exact in 16-bit signed (16 samples of 12 bits). The row is then rewritten
with ``x[4..18]`` as the new ``h[0..14]``. Every DM row is read once and
written once per batch.

The history is not cleared at reset or at a plan switch. Rows that hold data
from before a switch, or random RAM contents after reset, give meaningless
sums for the first batches, which fall inside the blanking window described
below.

``o_box_valid`` follows ``i_dd_valid`` by 4 cycles, with the DM, the sweep
markers and the batch tags passed through unchanged.

Noise statistics
----------------

The noise estimate is kept per width code ``w`` and per group of 16 DMs,
``g = dm >> 4``. Each entry is one row of the stats RAM, at address
``{w, g}`` (width code in the upper three bits), and holds:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - format
     - meaning
   * - ``mean``
     - 21:0
     - signed 22 bits, Q.6
     - running mean of the boxcar
   * - ``dev``
     - 43:22
     - unsigned 22 bits, Q.6
     - running deviation, calibrated to Gaussian sigma
   * - ``thr_sigma``
     - 66:44
     - unsigned 23 bits, Q.6
     - threshold times deviation
   * - ``recip``
     - 82:67
     - unsigned 16 bits
     - mantissa of the reciprocal deviation
   * - ``shift``
     - 87:83
     - unsigned 5 bits
     - exponent of the reciprocal deviation

The row is 88 bits wide and the RAM holds ``8 * NDM_MAX / 16`` rows, so
width codes 5 to 7 leave their rows unused.

Beside the RAM, each group has an age in flops, the number of updates its
entries have had since the statistics were last restarted, saturating at 64.
All five widths of a group share the age. Reset sets every age to 0, and so
do the two statistics restarts described under blanking.

The reference used for a group's values is

.. code-block:: text

   ref = 0        if age == 0
   ref = mean     otherwise

Per-value arithmetic
--------------------

For each boxcar ``B = B[k][w]`` of a DM in group ``g``, with the entry
``{w, g}`` as read at the start of the group:

.. code-block:: text

   diff = B * 64 - ref                                  (Q.6, signed)
   hit  = age >= 2
          and dev >= SNR_FLOOR * 64
          and diff > thr_sigma
          and the batch is not blanked
   snr  = min(65535, (diff * recip + 2^(7 + shift)) >> (8 + shift))

``snr`` is unsigned 8.8 and is only formed for ``diff > 0``. It rounds half
up and saturates at 255.996.

For each DM and lane, the hit with the highest ``snr`` over the five widths
is kept. On equal ``snr`` the narrower width (lower code) wins. A lane with
no hit at any width gives no hit.

Group update
------------

Every group is updated once per sweep, when its 16th DM has been scored, from
the 64 values it saw (16 DMs by 4 lanes) at each width. Once the entry has a
deviation, the values go in clipped to three deviations either side of the
mean, so a pulse that covers a whole group raises its deviation by under 5%
per update at the settled weight, and a pulse never feeds its own
threshold. Clipping at the threshold instead (eight deviations) let wide
pulses raise the deviation by up to half over the batches before their peak.

.. code-block:: text

   lim  = min(2^23 - 1, 3 * dev)
   c    = max(-lim, min(diff, lim))  if age >= 2
   c    = diff                       otherwise
   S    = sum of c over the 64 values            (signed)
   A    = sum of |c| over the 64 values          (unsigned)

   gmean = ref + ((S + 32) >> 6)                 (Q.6)
   gmad  = (A + 32) >> 6                         (Q.6)
   gdev  = min(2^22 - 1, (gmad * 20534 + 2^13) >> 14)

The constant 20534 is ``sqrt(pi / 2)`` in unsigned 2.14. For Gaussian noise
the mean absolute deviation about the mean is ``sigma * sqrt(2 / pi)``, so
``gdev`` estimates sigma directly and S/N comes out in true standard
deviations. The values of one group are strongly correlated across
neighbouring DMs, which widens the spread of one group's estimate but does
not bias it.

The new entry depends on the age before the update:

.. code-block:: text

   age 0 or 1:
      mean' = gmean
      dev'  = gdev
   age 2 or more, and 1 <= over <= 32:
      mean' = mean
      dev'  = dev
   age 2 or more otherwise:
      r     = min(6, floor(log2(age)))
      mean' = mean + ((gmean - mean + 2^(r-1)) >> r)
      dev'  = dev  + ((gdev  - dev  + 2^(r-1)) >> r)

   age' = min(64, age + 1)

where ``over`` is the number of the group's 64 values at that width with
``diff > thr_sigma`` (the hit comparison alone, whatever the floor and the
blanking). A group that holds a pulse therefore leaves its entry unchanged
at that width, so the pulse cannot raise the deviation it is scored
against. When more than half of the values pass, the level itself has moved
(RFI or a gain step), and the update goes ahead so the estimate can follow.
The age advances in every case. Every entry field, ``thr_sigma``, ``recip``
and ``shift`` included, is written back with the values it held when the
update is skipped.

The first group after a statistics restart sets the mean, the second sets
the deviation about that mean, and the weight then falls with the age
(1/2 at ages 2 and 3, 1/4 at 4 to 7, and so on) until it settles at 1/64
from age 64. Over the first updates this is close to a plain average, so
the estimate is good after a few batches, while the small final weight keeps
a pulse from raising the deviation by more than a few percent. ``mean'`` and
``dev'`` always lie between the old value and the group value, so they
keep their formats.

From ``dev'`` the unit forms the threshold and the reciprocal:

.. code-block:: text

   thr_sigma' = min(2^23 - 1, (SNR_THR * dev' + 128) >> 8)

   if dev' == 0:
      shift' = 0
      recip' = 65535
   else:
      shift' = position of the leading one of dev'   (0..21)
      norm   = dev' << (21 - shift')                  (2^21 <= norm < 2^22)
      recip' = min(65535, floor(2^37 / norm))

``SNR_THR`` is unsigned 8.8. The reciprocal is the truncated quotient of a
restoring division. Its 17th bit is only set when ``norm`` is exactly 2^21,
and the value is then clamped. The reciprocal keeps at least 15
significant bits, so ``snr`` is ``diff / dev`` in 8.8 up to the final
rounding and a relative error below 2^-15.

Each width has its own divider and threshold multiplier, so the five entries
of a group are computed together and written back within 40 cycles of the
group's last beat. ``o_ready`` is low from the cycle after the first beat of a
sweep until the five entries of the sweep's last group are written, in reset
and in the first cycle after it.

Order of groups
---------------

Sweeps alternate direction, so the last group of one sweep is the first of
the next. A group's entries are read when its first beat of the sweep
arrives and must already hold the previous update. The sweep start therefore
waits for ``o_ready``. Because ready falls with a sweep's first beat, it is
already low when the sequencer issues the sweep's last read, so the next sweep
waits for the write-back whatever the pipeline latency between the units. An assertion checks that no group is read while its
write-back is pending.

Blanking
--------

The unit keeps the plan fields ``SNR_THR``, ``SNR_WARM``, ``SNR_FLOOR`` and
``max_delay``, copied from ``i_plan`` at the first beat of a new epoch. The
first beat after reset counts as a new epoch whatever its epoch bit.

The search of a batch is decided at the first beat of its sweep. A
statistics restart sets the age of every group to 0. With ``t`` the batch
time (lane 0) and differences taken modulo 2^32:

.. code-block:: text

   if new epoch or tags.restart:
      T0 = t;  phase = STALE;  statistics restart
   else if phase == STALE and (t - T0) >= max_delay + 16:
      phase = WARM;  warm_left = SNR_WARM;  statistics restart
   if phase == WARM and warm_left == 0:
      phase = LIVE
   blanked = (phase != LIVE)
   if phase == WARM:
      warm_left = warm_left - 1

Reset sets the phase to ``STALE`` and ``o_blank`` high, and the first beat
after reset starts a new epoch, so the first rule always applies to it. The window of
``max_delay + 16`` samples covers the delay lines and the boxcar history,
which hold data from before the restart. The second restart throws away the
statistics formed from those data, so after it the ``SNR_WARM`` batches let
the estimate settle from clean data. Statistics are updated in every batch,
blanked or not, and a group needs two updates (age 2) before it can give a
hit.

``o_blank`` is high from the first beat of a blanked batch to the first beat
of the next batch that is not blanked.

Output to the clusterer
-----------------------

For every sweep the unit sends, at most one per cycle and never a hit in the
same cycle as a batch event:

1. a batch event with ``last`` = 0, before any hit of the sweep;
2. the hits, in the order the DMs arrived and lanes 0 to 3 within a DM;
3. a batch event with ``last`` = 1, after the last hit of the sweep.

Both batch events carry the batch tags and ``blanked``. A hit carries:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``t``
     - ``tags.t + k``
   * - ``count``
     - ``tags.count[k]``
   * - ``fill``
     - ``tags.fill[k]``
   * - ``dm``
     - the DM index
   * - ``width``
     - width code of the best hit
   * - ``snr``
     - its ``snr``
   * - ``epoch``
     - ``tags.epoch``

``o_ev.hit`` pulses with every hit sent and ``o_ev.blanked`` pulses once per
blanked batch, with its first batch event.

Timing and reset
----------------

The outputs of a beat start 14 cycles after it reaches ``igz_snr``: the
opening batch event if the beat is the first of its sweep, then its hits, one
per cycle, then the closing batch event if it is the last. A DM therefore
has at most six outputs and they end before those of the next DM begin.

Both units take a beat in the first cycle after reset. Reset drops every beat
in flight and its outputs, sets every group age to 0, the phase to ``STALE``,
``o_blank`` high and ``o_ready`` low, and leaves the RAM contents alone. The
first sweep start after reset is taken as a new epoch. ``o_ready`` rises in
the second cycle after reset, and the box adds four cycles, so a sweep may
start in the first cycle after reset.

Ports
-----

.. list-table:: ``igz_box #(NDM_MAX)``
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - clock, synchronous reset
   * - ``i_dd_valid``, ``i_dd``
     - in
     - 1, ``dd_beat_t``
     - dedispersed samples of one DM
   * - ``o_box_valid``, ``o_box``
     - out
     - 1, ``box_beat_t``
     - boxcars of one DM

.. list-table:: ``igz_snr #(NDM_MAX)``
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - clock, synchronous reset
   * - ``i_box_valid``, ``i_box``
     - in
     - 1, ``box_beat_t``
     - boxcars of one DM
   * - ``i_plan``
     - in
     - ``plan_t``
     - shadow plan
   * - ``o_ready``
     - out
     - 1
     - no sweep and no group update is in progress
   * - ``o_hit_valid``, ``o_hit``
     - out
     - 1, ``hit_t``
     - hits
   * - ``o_batch_valid``, ``o_batch``
     - out
     - 1, ``batch_ev_t``
     - batch events
   * - ``o_blank``
     - out
     - 1
     - the search is blanked
   * - ``o_ev``
     - out
     - ``snr_ev_t``
     - counter events
