Boxcar and S/N
==============

Detection takes the dedispersed samples of every trial DM, forms boxcar sums
at five widths and scores each sum in standard deviations of the noise. Two
units do the work. ``igz_box`` keeps a short history per DM and forms the
sums, and ``igz_snr`` keeps a noise estimate per DM group, applies the
threshold, picks the best width and sends hits to the clusterer.
Both take one beat per trial DM, at most one every 16 cycles, and neither
can stall.

``igz_snr`` itself takes the beats, issues the five widths of each DM to
four lanes (``igz_snr_lane``) and sums the width-1 values of each group. Its
submodules do the rest:

- ``igz_snr_plan`` keeps the plan fields and decides restarts and blanking at
  each sweep start.
- ``igz_snr_stats`` keeps the group ages and the stats RAM, schedules the
  reads and write-backs, and runs the group update (``igz_snr_upd``) and the
  five scalers that form threshold and reciprocal (``igz_snr_scale``).
- ``igz_snr_out`` sends the batch events and hits in order.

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

The noise estimate is kept per group of 16 DMs, ``g = dm >> 4``, and only
for width 1. The four wider boxcars of a group are scored against values
derived from it. Dedispersed noise is white in time, so a boxcar of ``2^c``
samples has ``2^c`` times the mean and ``sqrt(2^c)`` times the deviation of
a single sample. Deriving the wide widths gives each of them the 64 values
per update of width 1, where a width-16 estimate of its own saw about four
independent values, and a long faint pulse track that adds variance as
``w^2`` at width ``w`` reaches the estimate only through width 1.

Each group has one entry:

.. list-table::
   :header-rows: 1

   * - field
     - format
     - meaning
   * - ``Mx``
     - signed 28 bits, Q.16
     - running mean of the width-1 boxcar
   * - ``Dx``
     - unsigned 32 bits, Q.16
     - running deviation of the width-1 boxcar, calibrated to Gaussian sigma
   * - ``A``
     - unsigned 11 bits
     - updates since the last statistics restart, saturating at ``2^SNR_RATE``
   * - ``H``
     - unsigned 2 bits
     - held updates in a row

Q.16 is Q.6 with ten more fraction bits. ``Mx`` and ``Dx`` keep them because
the running average moves by ``(new - old) >> SNR_RATE``. At ``SNR_RATE`` 10
a Q.6 register ignores any difference under 512 units, which is 0.7 sigma of
width-1 noise on the test build, and a settled deviation would then never
follow a 15% change in the noise. ``Dx`` never exceeds ``(2^22 - 1) << 10``.
``A`` and ``H`` are kept in flops. Reset sets every ``A`` and ``H`` to 0, and
so do the two statistics restarts described under blanking.

The stats RAM keeps, at address ``{c, g}`` (width code in the upper three
bits), the values in force at width code ``c`` (defined below) and, in the
row of code 0, the low bits of the entry:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - contents
   * - ``mean``
     - 21:0
     - ``ref[c]`` before the age rule, ``m << c``
   * - ``dev``
     - 43:22
     - ``dev[c]``
   * - ``thr_sigma``
     - 66:44
     - ``thr_sigma[c]``
   * - ``recip``
     - 82:67
     - ``recip[c]``
   * - ``shift``
     - 87:83
     - ``shift[c]``
   * - ``mean_low``
     - 97:88
     - ``Mx[9:0]`` in the row of code 0, zero otherwise
   * - ``dev_low``
     - 107:98
     - ``Dx[9:0]`` in the row of code 0, zero otherwise

``Mx`` is rebuilt as ``((m - Mx[9]) << 10) + Mx[9:0]`` and ``Dx`` likewise,
because ``m`` is ``Mx >> 10`` rounded up exactly when bit 9 is set.

Everything outside the update uses the entry rounded to Q.6, and from it the
values in force at width code ``c`` (0 to 4):

.. code-block:: text

   m            = (Mx + 2^9) >> 10                    (Q.6, signed)
   d            = (Dx + 2^9) >> 10                    (Q.6, at most 2^22 - 1)

   ref[c]       = 0                                   if A == 0
   ref[c]       = m << c                              otherwise
   dev[c]       = min(2^22 - 1, (d * ROOT[c] + 2^13) >> 14)
   thr_sigma[c] = min(2^23 - 1, (SNR_THR * dev[c] + 128) >> 8)

   ROOT = 16384, 23170, 32768, 46341, 65536           (sqrt(2^c), unsigned 2.14)

``SNR_THR`` is unsigned 8.8. Codes 0, 2 and 4 give ``d``, ``2d`` and ``4d``
exactly. The reciprocal of ``dev[c]`` is formed as

.. code-block:: text

   if dev[c] == 0:
      shift[c] = 0
      recip[c] = 65535
   else:
      shift[c] = position of the leading one of dev[c]   (0..21)
      norm     = dev[c] << (21 - shift[c])                 (2^21 <= norm < 2^22)
      recip[c] = min(65535, floor(2^37 / norm))

The reciprocal is the truncated quotient of a restoring division. Its 17th
bit is only set when ``norm`` is exactly 2^21, and the value is then
clamped. It keeps at least 15 significant bits, so ``snr`` below is
``diff / dev[c]`` in 8.8 up to the final rounding and a relative error below
2^-15.

Per-value arithmetic
--------------------

For each boxcar ``B = B[k][c]`` of a DM in group ``g``, with the values in
force at the start of the group:

.. code-block:: text

   diff = B * 64 - ref[c]                               (Q.6, signed)
   hit  = A >= 2
          and dev[c] >= SNR_FLOOR * 64
          and diff > thr_sigma[c]
          and the batch is not blanked
   snr  = min(65535, (diff * recip[c] + 2^(7 + shift[c])) >> (8 + shift[c]))

``snr`` is unsigned 8.8 and is only formed for ``diff > 0``. It rounds half
up and saturates at 255.996.

For each DM and lane, the hit with the highest ``snr`` over the five widths
is kept. On equal ``snr`` the narrower width (lower code) wins. A lane with
no hit at any width gives no hit.

Group update
------------

Every group is updated once per sweep, when its 16th DM has been scored,
from its 64 width-1 values ``v[i]``, the ``diff`` of code 0 of its 16 DMs
and 4 lanes. First the group values are formed:

.. code-block:: text

   restart = A >= 2 and d < SNR_FLOOR * 64
   ready   = A >= 2 and not restart

   ready:
      out[i] = |v[i]| > 2 d
      K      = (d * 13073 + 2^13) >> 14
      S      = sum of (out[i] ? 0 : v[i])              (signed)
      T      = sum of (out[i] ? K : |v[i]|)            (unsigned)
      CAL    = 22561
   not ready:
      S      = sum of v[i]
      T      = sum of |v[i]|
      CAL    = 20534

   gmean = (ref[0] << 10) + (S << 4)                    (Q.16, exact)
   gdev  = min((2^22 - 1) << 10, (T * CAL + 2^9) >> 10) (Q.16)

A value more than two deviations from the mean is censored. It is left out
of the mean and counts in the deviation as ``K``, the mean magnitude of
unit Gaussian noise (``sqrt(2 / pi)`` in unsigned 2.14), so a pulse weighs
on the estimate like an average noise value. For Gaussian noise this
censored mean magnitude is 0.72620 sigma, and ``CAL`` = 22561 is
``2^14 / 0.72620`` rounded. Updates without censoring use ``sqrt(pi / 2)``
(20534), which turns the plain mean magnitude into sigma.

The group then keeps or updates its entry:

.. code-block:: text

   far  = number of i with v[i] > min(2^23 - 1, 3 d)
   hold = ready and A >= 8 and 1 <= far <= 32 and H != 3

   not ready:   Mx' = gmean
                Dx' = gdev
   hold:        Mx' = Mx
                Dx' = Dx
   otherwise:   r   = min(SNR_RATE, floor(log2(A)))
                Mx' = Mx + ((gmean - Mx + 2^(r-1)) >> r)
                Dx' = Dx + ((gdev  - Dx + 2^(r-1)) >> r)

   H' = hold ? H + 1 : 0
   A' = restart ? 1 : min(2^SNR_RATE, A + 1)

A settled group in which one to 32 values lie more than three deviations
above the mean holds a pulse, and its entry is left alone. Only values
above count, because a pulse is positive. When more than half of the
values pass, the level itself has moved (RFI or a gain step) and the update
goes ahead. Two limits keep a group from freezing on a low estimate, which
would then pass noise at every width:

* no group holds before its eighth update (``A`` below 8), because an
  estimate formed from a few sweeps can be far too low;
* after three held updates in a row the fourth goes ahead, so a persistent
  source in one trial slows the update to a quarter but cannot stop it.

A group whose rounded deviation is below the floor starts over. Its next
update acts as the first after a restart and ``A`` becomes 1. This recovers
a group whose first two updates saw only fills. Its deviation would
otherwise stay at zero, because every nonzero value is censored and counts
as ``K`` = 0.

The first update after a statistics restart sets the mean, the second sets
the deviation about that mean, and the weight then falls with the age (1/2
at ages 2 and 3, 1/4 at 4 to 7, and so on) until it settles at
``2^-SNR_RATE``. The age advances in every case, held updates included.
``Mx'`` and ``Dx'`` always lie between the old value and the group value,
so they keep their formats.

The values in force at the five widths are formed from the new entry, and
written back with it within 40 cycles of the group's last beat. ``o_ready``
is low from the cycle after the first beat of a sweep until the entry of the
sweep's last group is written, in reset and in the first cycle after it.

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

The unit keeps the plan fields ``SNR_THR``, ``SNR_WARM``, ``SNR_FLOOR``,
``SNR_RATE`` and ``max_delay``, copied from ``i_plan`` at the first beat of a
new epoch. The first beat after reset counts as a new epoch whatever its
epoch bit.

The search of a batch is decided at the first beat of its sweep. A
statistics restart sets ``A`` and ``H`` of every group to 0. With ``t`` the
batch time (lane 0) and differences taken modulo 2^32:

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
in flight and its outputs, sets ``A`` and ``H`` of every group to 0, the phase
to ``STALE``, ``o_blank`` high and ``o_ready`` low, and leaves the RAM contents
alone. The
first sweep start after reset is taken as a new epoch. ``o_ready`` rises in
the second cycle after reset, and the box adds four cycles, so a sweep may
start in the first cycle after reset.

Ports
-----

.. list-table:: ``igz_box #(NDM_MAX, BEAMS, TIERS)``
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
   * - ``i_plan``
     - in
     - ``plan_t``
     - shadow plan, of which only the tier row bases are used
   * - ``o_box_valid``, ``o_box``
     - out
     - 1, ``box_beat_t``
     - boxcars of one DM

.. list-table:: ``igz_snr #(NDM_MAX, BEAMS, TIERS)``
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
     - ``BEAMS x TIERS``
     - the search of each beam or tier is blanked
   * - ``o_ev``
     - out
     - ``snr_ev_t``
     - counter events

Four beams
----------

With ``BEAMS = 4`` the box history rows and the S/N group statistics and ages
sit at beam and DM (or group), each beam in its own block of ``NDM_MAX / 4``
rows, and the RAMs keep their single-beam sizes. The phase, the time of the
restart and the warm-up count are per beam, and ``o_blank[b]`` changes at beam
``b``'s sweep starts. A restart clears only its own beam's groups. A beam
restarts at its first sweep after reset or after any plan switch, even when
it was idle through two switches, and at a sweep whose batch carries
``restart``. The plan fields are loaded once, at the first new-epoch sweep.
The ready to dly stays low until the last group of a sweep is written back,
whatever beam comes next, so a group is never read before its write-back.

Tiers
-----

With ``TIERS = 4`` the tiers of the plan share the box history rows and the
S/N groups, and the RAMs keep their one-tier sizes. The trials of tier ``k``
sit in tier order, from its base row ``NDM_0 + ... + NDM_(k-1)``, so the beat
of trial ``d`` uses row ``row_base_k + d`` and group ``(row_base_k + d) >> 4``.
Each ``NDM_k`` is a multiple of 16, so a group never holds trials of two
tiers, and the boxcar history of a row holds only its own tier's samples.

Both units copy the layout of every tier (snr also the last group of each)
at the first beat of a new epoch, and that beat takes it straight from
``i_plan``. We cannot read the layout from ``i_plan`` at every beat, because
the shadow plan may already hold the next plan while old-epoch batches are
still being swept.

Blanking runs as in *Blanking* for each tier on its own, counted in the
tier's samples and batches:

- The phase, the restart time and the warm-up count are kept per tier, and
  ``o_blank[k]`` changes at tier ``k``'s sweep starts. At the first beat of a
  new epoch every tier's bit is set, because every tier restarts at its next
  sweep, and the bits of tiers at or above the plan's tier count read low,
  because those tiers are never swept.
- The stale window is the tier's own largest delay (``max_delay`` of
  ``i_plan.tier[k]``) plus 16 samples. The windows are copied with the other
  plan fields at the first sweep of a new epoch.
- A tier restarts at its first sweep after reset or after any plan switch,
  even when it had no batch for a while, and at a sweep whose batch carries
  ``restart``. A restart clears the ages of that tier's groups only.
- ``o_ev.blanked`` pulses once for every blanked batch of any tier.

A hit carries its tier, its time in samples of that tier (``tags.t`` plus its lane) and
its trial within the tier as ``dm``. The clusterer places it on the common
axes.

A plan of one tier has row base 0 and is searched exactly as at
``TIERS = 1``, with sweeps in both directions.
