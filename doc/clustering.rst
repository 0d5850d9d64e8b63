Clustering and trigger
======================

``igz_clus`` groups the hits of the S/N stage into clusters by a
friends-of-friends rule in time and DM, pulses ``o_trig`` once per cluster,
and sends one candidate record per cluster in ascending order of the best
member's sample time. A storm detector counts hits per batch and suppresses
RFI floods, which it reports with a storm record of their own.

The unit never stalls the sweep. Hits and batch events enter a 16-entry
event buffer and are processed strictly in arrival order. A hit takes 3
cycles in the table (1 when a storm drops it), a batch start event 1 cycle,
and a batch end event about 8 cycles plus one per cluster it closes and one
per record it releases. At the specified rate of at most four hits per 16
cycles the table is busy at most 75% of the time, and the buffer absorbs
four hits back to back and the work of a batch end. An assertion checks that
the buffer never overflows.

The table compares a hit with all 16 entries at once. The work is split over
three register stages so that no path holds more than two levels of the
reduction trees:

- the hit enters with ``t + W``, ``t - W``, ``d + DMWIN`` and ``d - DMWIN``
  already formed;
- stage A forms the friend vector, and per entry whether the hit extends the
  first time, the last time and the best member;
- stage B picks the merge set and the surviving entry and runs the first two
  levels of the merge trees (times, DM range, size sum, best member);
- stage C finishes the trees and writes the table.

The earliest first time among open clusters, with its entry, comes from a
separate two-stage tree that always runs. It serves the early close and the
horizon, and both wait until it has caught up with the last table write.

The unit and its table are split into sub-units, each in a file of its own.

.. list-table::
   :header-rows: 1

   * - sub-unit
     - contents
   * - ``igz_clus_storm``
     - storm detector, with one state per beam
   * - ``igz_clus_horizon``
     - searched time, trial positions and horizon of each tier (four tiers only)
   * - ``igz_clus_table``
     - cluster table, friend compare, merge set, control and beam banks
   * - ``igz_clus_merge``
     - member compare and merge trees (stages A to C)
   * - ``igz_clus_close``
     - fire, close and truncate decision at a batch end
   * - ``igz_clus_earliest``
     - earliest-first tree
   * - ``igz_clus_record``
     - record fields of a closed cluster

Synthesized alone for the slow corner, the unit meets the 10.4 ns clock by
the synthesis estimate of the layout, at about 100,000 cells, 13,500 of them
flops. Most of the area is flop storage: the table, the release queue, the
event buffer and the candidate FIFO.

The rules below are exact and decide every record, flag and count. A model
that applies them event by event, in arrival order, produces the same
records in the same order as the RTL. Only the candidate FIFO depends on
cycle timing, through the sink's backpressure.

Notation
--------

Sample times are 32-bit and wrap. All time arithmetic is modulo 2^32, and
times are compared by the sign of their difference:

.. code-block:: text

   before(a, b)   = ((a - b) mod 2^32) >= 2^31
   notafter(a, b) = not before(b, a)
   earlier(a, b)  = a if notafter(a, b) else b

DM indices, sizes and counts use plain integer arithmetic. ``W``,
``DMWIN``, ``SPAN_MAX``, ``STORM_HITS`` and ``STORM_BATCHES`` are the plan
limits held by the unit (see *Plan switch*).

Inputs
------

The S/N stage sends, for every sweep, a batch start event (``last`` = 0),
the hits of the sweep, and a batch end event (``last`` = 1), at most one
item per cycle. We call ``T`` the batch time (``tags.t``, a multiple of 4)
of the most recent batch event. Every hit between the start and the end
event of batch ``T`` must have ``T <= t <= T + 3``, and successive batches
must not go back in time. Both are asserted. ``blanked`` is not used: a
blanked batch simply has no hits.

The unit keeps from each batch start event the batch time ``T``, the
spectrum counter of lane 0 (``tags.count[0]``) and the epoch bit.

Plan switch
-----------

At a batch event (start or end) whose epoch bit differs from the one held,
or at the first batch event after reset, the unit copies ``W``, ``DMWIN``,
``SPAN_MAX``, ``STORM_HITS`` and ``STORM_BATCHES`` from ``i_plan``, takes the
new epoch bit, and pulses ``o_plan_done`` for one cycle. The new limits apply
to that event and everything after it. Open clusters, queued records and the
storm state carry over unchanged. Before the first switch every limit is
zero.

Storm detector
--------------

The detector keeps:

- ``n``, the hits seen since the last batch start event, saturating at
  65,536 (it counts every hit, dropped or not);
- ``run``, the number of consecutive completed batches with ``n >
  STORM_HITS``, saturating at 255;
- during a storm, ``quiet`` (consecutive quiet batches, saturating at 255),
  ``length`` (batches of the storm, saturating at 65,535), and the storm's
  start time, start counter and epoch bit.

A batch start event sets ``n = 0``. For every hit, ``n`` is incremented
first. Then:

- during a storm the hit is dropped (``storm_hit``);
- otherwise, if ``n > STORM_HITS`` and ``run >= STORM_BATCHES - 1``, the storm
  starts with this hit. The hit is dropped (``storm_hit``), ``o_storm`` rises,
  ``storm`` and ``storm_start`` pulse, ``quiet = 0`` and ``length = 0``, and
  the start time, counter and epoch are taken from the current batch (``T``,
  ``tags.count[0]`` and the epoch bit of its start event);
- otherwise the hit goes to the cluster table.

The drop therefore begins with hit number ``STORM_HITS + 1`` of the batch
that completes ``STORM_BATCHES`` stormy batches in a row. The earlier hits of
that batch and the whole lead-in have been clustered.

At every batch end event (step 3 below):

- during a storm, ``length`` is incremented, ``quiet`` becomes ``quiet + 1``
  if ``n <= STORM_HITS`` and 0 otherwise, and when ``quiet >=
  STORM_BATCHES`` the storm ends: the storm record is pushed to the release
  queue, ``o_storm`` falls, ``storm_end`` pulses and ``run = 0``;
- otherwise ``run`` becomes ``run + 1`` if ``n > STORM_HITS`` and 0 otherwise.

``length`` thus counts every batch from the one in which the storm started
through the one that ended it, both included.

Cluster table
-------------

The table holds up to 16 open clusters. Each keeps its first time (earliest
member time), last time (latest member time), lowest and highest DM, size
(members, saturating at 65,535), best member, and a fired bit. The open
clusters are also ordered by age. A new cluster is the youngest, and a merged
cluster takes the age of its oldest part. A model can give every opened
cluster a serial number and let a merged cluster keep the smallest.

Friend rule
~~~~~~~~~~~

A hit at time ``t`` and DM ``d`` is a friend of an open cluster when all four
of these hold:

.. code-block:: text

   notafter(first - W, t)
   notafter(t, last + W)
   d + DMWIN >= dm_lo
   d <= dm_hi + DMWIN

The time test is taken against the whole span of the cluster widened by
``W``. For a hit that is not earlier than the cluster's last time it is the
same as being within ``W`` of the last time, and it keeps a hit that arrives
out of time order within a batch (lanes and DMs interleave) from being
missed.

Best member
~~~~~~~~~~~

Member ``a`` is better than member ``b`` when ``snr_a > snr_b``, or the S/N
is equal and ``before(t_a, t_b)``, or both are equal and ``dm_a < dm_b``.
No two hits share a time and a DM, so the order is total. The best member
of a cluster is the best of all hits that ever joined it, merges included.

Joining and merging
~~~~~~~~~~~~~~~~~~~

Let ``F`` be the open clusters the hit is a friend of.

- ``F`` empty: the hit opens a cluster with ``first = last = t``, ``dm_lo =
  dm_hi = d``, size 1, the hit as best member, not fired (``cluster``
  pulses). If 16 clusters are open, the early close below runs first.
- ``F`` not empty: if ``F`` holds fired clusters, the target is the oldest of
  them and the merge set ``M`` is the unfired clusters of ``F`` plus the
  target. Otherwise ``M`` is all of ``F``. The clusters of ``M`` and the hit
  become one cluster. The fired clusters of ``F`` other than the target are
  left untouched, so two fired clusters never merge.

The merged cluster has:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - first time
     - the earliest of the firsts of ``M`` and ``t``
   * - last time
     - the latest of the lasts of ``M`` and ``t``
   * - DM range
     - lowest ``dm_lo`` and highest ``dm_hi`` of ``M``, widened to ``d``
   * - size
     - sum of the sizes of ``M`` plus 1, saturating at 65,535
   * - best member
     - the best of the best members of ``M`` and the hit
   * - fired
     - set if any cluster of ``M`` had fired
   * - age
     - that of the oldest cluster of ``M``

An unfired cluster that merges into a fired one never fires on its own, so
every cluster, merged or not, fires exactly once.

Early close
~~~~~~~~~~~

A hit that has no friend and finds 16 clusters open first closes the open
cluster with the earliest first time (ties to the oldest). That cluster
closes with ``TRUNCATED``, fires at once if it has not fired, and its
record is pushed to the release queue. The new cluster then takes its
entry.

Batch end
---------

At the batch end event of batch ``T`` the unit works in this order.

1. Fire. Every open unfired cluster with ``notafter(first + W, T + 3)``
   fires. All hits with times up to ``first + W`` have then been searched.
2. Close. Every open cluster with ``notafter(last + W, T + 3)`` closes,
   because no later hit can be its friend. Every other open cluster with
   ``((last - first) mod 2^32) + 1 >= SPAN_MAX`` closes with ``TRUNCATED`` and
   fires if it has not fired. The closed clusters are pushed to the release
   queue oldest first.
3. Storm update, as described above. An ending storm pushes its record
   after the closed clusters.
4. Release, as described below, with the horizon ``H``.

A normal close always finds the cluster fired, because ``first`` is not
after ``last``.

Trigger
-------

Every firing adds one to a pending count (any number can fall due in one
cycle). ``o_trig`` is a registered output that goes high for one cycle
whenever the count is not zero and ``o_trig`` was low in the previous cycle,
so pulses come at most every other cycle and none is lost. ``trigger``
pulses with ``o_trig``. ``o_trig_pending`` is high while any open cluster
has not fired. It follows the table two cycles late.

Release queue
-------------

Closed clusters and storm records wait in a release queue of 16 records,
kept sorted by key:

.. code-block:: text

   key = (time, DM, storm bit)

where the time is the best member's sample time (storm record: the start
time), the DM the best member's DM (storm record: 0), and the storm bit 0
for a cluster and 1 for a storm record. Keys compare time first with
``before``, then DM, then the storm bit. A record pushed while the queue
holds 16 records is dropped (``queue_drop``) and the next record that
enters the candidate FIFO carries ``OVERFLOW``.

Records leave the queue only at step 4 of a batch end. The horizon is

.. code-block:: text

   H = T + 4
   H = earlier(H, first)       for the earliest first time of the open clusters
   H = earlier(H, storm start) during a storm

and while the smallest queued key has ``before(time, H)``, that record
leaves for the candidate FIFO. No later hit, cluster or storm can give a key
before ``H``, so records never go backward. During a storm nothing at or
after its start time leaves until the storm record has been queued, which
keeps the storm record in order. The records of clusters that close during
a long storm therefore wait in the queue, and a storm that closes more
than 16 of them drops the rest.

Candidate FIFO
--------------

A record that leaves the queue enters the candidate FIFO of 32 records. If
the FIFO is full it is dropped (``fifo_drop``) and the next record that
enters carries ``OVERFLOW``. One flag serves both kinds of drop: it is set by
any drop and cleared by the next record that enters, which carries it.
``record`` and ``cand_avail`` pulse for every record that enters.

The FIFO's head is sent as two beats (``igz_pkg::rec_beat0`` and
``rec_beat1``) with ``tlast`` on the second, through a registered output
stage that holds up to two more beats. With the sink stalled, 33 records
can be held before the first drop.

Record fields
-------------

.. list-table::
   :header-rows: 1

   * - field
     - cluster record
     - storm record
   * - spectrum counter
     - best member's ``count``
     - start counter
   * - DM
     - best member's DM
     - 0
   * - width code
     - best member's width
     - 0
   * - S/N
     - best member's S/N
     - 0
   * - size
     - members
     - ``length`` in batches
   * - lowest and highest DM
     - ``dm_lo`` and ``dm_hi``
     - 0 and 0
   * - ``STORM``
     - 0
     - 1
   * - ``TRUNCATED``
     - closed early (table full or ``SPAN_MAX``)
     - 0
   * - ``OVERFLOW``
     - a record was dropped since the last record entered the FIFO
     - same
   * - ``FILL``
     - best member's ``fill``
     - 0
   * - epoch
     - best member's epoch bit
     - epoch bit of the start batch

Four beams
----------

At ``BEAMS = 4`` the unit serves four beams. Their sweeps arrive one at a
time, each framed by its own batch start and end events, and the hits and
batch tags carry the beam. Every rule above applies to each beam on its own:
the storm detector, the cluster table, the horizon, the release queue, the
candidate FIFO, the overflow flag and the trigger. The plan limits, the event
buffer and the candidate stream are shared.

We keep one cluster table and one release queue in logic and park the other
three beams in flop banks. A batch start of another beam waits until the table
has settled. The live table and queue are then exchanged in one cycle with the
bank of the incoming beam, and the outgoing beam takes that bank. A parked
beam costs about 6,100 flops (3,700 for the table, 2,400 for the queue) and no
logic, far less than another table with its compare and merge trees.
The table and the queue use the same bank unit, ``igz_clus_park``, which
resets the control bits of a parked beam and holds its entries without reset.

The plan switches once, at the first batch event of the new epoch, whatever
its beam. The units upstream send every old-epoch sweep before the first
new-epoch one.

The four 32-record FIFOs share one two-port RAM, addressed by beam and
pointer. The read-out takes the first beam holding a record in round-robin
order after the beam it served last, so a beam with records waits for at most
three records of other beams. A record leaves its FIFO when it is read into the
RAM's output register, where it waits until its second beat is taken. With
the sink stalled, each FIFO holds 32 records of its beam and the output stage
two more of any beam. A beam whose FIFO is full drops only its own records, and
only its own next record carries ``OVERFLOW``. Record beat 0 bits 62:61 carry
the beam.

Each beam has its own pending trigger count, and ``o_trig[b]`` follows the
rule of *Trigger* on its own, so pulses of different beams may coincide.
``o_trig_pending[b]`` of a parked beam keeps the value it had when the beam was
parked. ``o_storm`` and ``o_ev`` have one entry per beam. Apart from
``trigger``, every event belongs to the beam being swept, so only trigger
events of several beams can fire in one cycle.

Tiers
-----

At ``TIERS = 4`` one cluster table, one release queue and one candidate FIFO
serve every tier, and the unit has no parked contexts. Sweeps of the tiers
arrive one at a time, each framed by its own batch start and end events, and
the hits and batch tags carry the tier ``k``. Hit and batch times
(``tags.t``, ``hit.t``) are in samples of their tier. The rules above apply
on common axes with the changes below. Under a one-tier plan, once the
clusters of earlier plans have closed, the unit behaves as at ``TIERS = 1``.

Common axes
~~~~~~~~~~~

A hit of tier ``k`` at tier time ``t`` and trial ``d`` is placed at

.. code-block:: text

   tau = ((t << k) + 2^k - 1) mod 2^32     (decimated samples)
   r   = ((DM0_k + d) << k) - DM0_0        (one-tier trials, signed)

``DM0_k`` comes from the plan copied at the last switch. Everywhere above,
the hit's time is ``tau`` and its DM is ``r``, so a cluster's first and last
times are in decimated samples and its DM range (``r_lo`` to ``r_hi``) is in
one-tier trials. A cluster also keeps ``h``, the highest tier among its
members. A new cluster takes the hit's tier, and a merged cluster the highest
``h`` of ``M`` and the hit's tier.

Friend rule. The hit's own windows ``W_k = W << k`` and ``DMWIN_k = DMWIN <<
k`` replace ``W`` and ``DMWIN``:

.. code-block:: text

   notafter(first - W_k, tau)
   notafter(tau, last + W_k)
   r + DMWIN_k >= r_lo
   r <= r_hi + DMWIN_k

Best member. Member ``a`` is better than member ``b`` when ``snr_a >
snr_b``, or the S/N is equal and ``before(tau_a, tau_b)``, or both are equal
and ``r_a < r_b``, or all three are equal and ``k_a < k_b``. Two hits of one
tier never share ``tau`` and ``r``, so the order is total.

Searched time
~~~~~~~~~~~~~

The unit holds the plan's tier count ``n`` (0 before the first switch) and,
for each tier, a searched time ``S_k``. Tier ``k`` is bounded when ``k <
n``. An unbounded tier counts as searched without limit: every test against
its ``S_k`` below holds.

At the batch end event of tier ``k`` with batch time ``T``, before step 1 of
*Batch end*:

.. code-block:: text

   S_k = (((T + 4) << k) - 1) mod 2^32

which is the last decimated sample of the batch.

Plan switch. The unit also copies ``n`` and every ``DM0_k``. Let ``n_old`` be
the count held before, and ``P = (T << k) mod 2^32`` for the batch time ``T``
and tier ``k`` of the switching event. Every tier with ``n_old <= k < n``
starts with ``S_k = P - 1``, so its first batch is the first that can give it
hits. A tier that stays keeps its ``S_k``, and a tier that the new plan drops
is unbounded from the switch on, so its clusters fire and close at the next
batch end. The switch is applied before the switching event itself.

Waiting tier
~~~~~~~~~~~~

A cluster waits on tier ``k_c``, the coarsest tier that can still send it a
member. With ``L_j = (DM0_j << j) - DM0_0`` the lowest position of tier
``j``:

.. code-block:: text

   k_c = h + 1   if h + 1 < n and r_hi + (DMWIN << (h + 1)) >= L_(h+1)
   k_c = h       otherwise

``k_c`` is formed at each batch end from the cluster as it is then and the
plan held.

Batch end
~~~~~~~~~

At every batch end event, of any tier, steps 1 and 2 test every open cluster
against its own waiting tier:

1. Fire. An unfired cluster fires when ``notafter(first + (W << k_c),
   S_(k_c))``.
2. Close. A cluster closes when ``notafter(last + (W << k_c), S_(k_c))``.
   Every other open cluster with ``((last - first) mod 2^32) + 1 >=
   SPAN_MAX`` closes with ``TRUNCATED`` and fires if it has not fired.

``SPAN_MAX`` and the early close of a full table work in decimated samples,
as above. Steps 3 and 4 are unchanged, except for the horizon:

.. code-block:: text

   H = earliest of S_k + 1   over the bounded tiers
   H = earliest(H, first)    for the earliest first time of the open clusters
   H = earliest(H, storm start) during a storm

A later hit of tier ``k`` comes from a batch after its last swept one, so
its ``tau`` is after ``S_k``, and records never go backward across the
tiers. With ``n = 1``, ``H`` is the ``T + 4`` of a one-tier plan.

Storm and release
~~~~~~~~~~~~~~~~~

The storm detector counts every sweep as a batch, whatever its tier. A storm
takes as its start time ``((T << k) + 2^k - 1) mod 2^32``, the ``tau`` of
lane 0 of the batch in which it starts, with the counter and epoch bit of
that batch's start event and its tier ``k``.

Release key. Records are ordered by

.. code-block:: text

   key = (time, r, tier, storm bit)

where ``time`` is the best member's ``tau`` (storm record: its start time),
``r`` the best member's position (storm record: 0), and ``tier`` the best
member's tier (storm record: the tier of its start batch). Keys compare time
with ``before``, then ``r`` as a signed number, then the tier, then the storm
bit.

Record fields
~~~~~~~~~~~~~

A cluster record gives the best member's tier, its trial ``d`` within the
tier, its width code (in samples of its tier), S/N, counter, ``FILL`` and
epoch bit, and the cluster's size. Its lowest and highest DM are ``r_lo``
and ``r_hi``, each clipped to 0..8,191. A storm record gives the tier of its
start batch, and its other fields are those of a one-tier storm record.

.. list-table::
   :header-rows: 1

   * - beat, bits
     - field
   * - 0, 62:61
     - tier
   * - 1, 49:40 and 39:37
     - lowest DM, bits 9:0 and 12:10
   * - 1, 59:50 and 62:60
     - highest DM, bits 9:0 and 12:10

The other bits are those of the one-tier record. The candidate FIFO stores
the tier and the high position bits only at ``TIERS = 4``.

Trigger and timing
~~~~~~~~~~~~~~~~~~

``o_trig`` is one bit and follows *Trigger*. ``o_trig_pending`` covers the
clusters of every tier. A batch end takes one cycle more in the table, which
forms ``k_c`` of every entry in a register stage of its own.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - clock, synchronous reset (active low)
   * - ``i_hit_valid``, ``i_hit``
     - in
     - 1, ``hit_t``
     - hits from the S/N stage
   * - ``i_batch_valid``, ``i_batch``
     - in
     - 1, ``batch_ev_t``
     - batch events from the S/N stage
   * - ``i_plan``
     - in
     - ``plan_t``
     - shadow plan, read at a plan switch
   * - ``o_cand_tvalid``, ``i_cand_tready``, ``o_cand_tdata``, ``o_cand_tlast``
     - out, in, out, out
     - 1, 1, 64, 1
     - candidate records, two beats each
   * - ``o_trig``
     - out
     - ``BEAMS``
     - one-cycle pulse per cluster, per beam
   * - ``o_trig_pending``
     - out
     - ``BEAMS``
     - an open cluster of the beam has not fired
   * - ``o_plan_done``
     - out
     - 1
     - pulse when the unit has switched to a new plan
   * - ``o_storm``
     - out
     - ``BEAMS``
     - high during a storm of the beam
   * - ``o_ev``
     - out
     - ``BEAMS`` x ``clus_ev_t``
     - counter and interrupt events of each beam, one pulse each

.. list-table:: Events
   :header-rows: 1

   * - event
     - pulses when
   * - ``cluster``
     - a cluster opens
   * - ``trigger``
     - ``o_trig`` pulses
   * - ``record``
     - a record enters the candidate FIFO
   * - ``truncated``
     - a cluster closes with ``TRUNCATED``
   * - ``queue_drop``
     - the release queue drops a record
   * - ``fifo_drop``
     - the candidate FIFO drops a record
   * - ``storm``, ``storm_start``
     - a storm starts
   * - ``storm_hit``
     - a storm drops a hit
   * - ``storm_end``
     - a storm ends
   * - ``cand_avail``
     - a record enters the candidate FIFO

Reset
-----

Reset empties the event buffer, the table, the release queue, the parked
beams and the FIFOs, clears the storm state, the pending triggers, the overflow flag and the
loaded plan. ``o_cand_tvalid``, ``o_trig`` and every event are low during
reset. The event buffer takes no hit or batch event in the first cycle after
reset. None can come then, because the S/N unit leaves reset at the same edge,
and an assertion checks it.

Verification
------------

The unit testbench drives hit streams and batch events into the RTL and
into a reference model written from this note, and compares the records,
triggers, pending flag, storm flag and every event count. With the sink never
stalled past the FIFO, the records must match exactly, ``OVERFLOW`` included.
With the sink stalled, the received records must be the model's records with
exactly ``fifo_drop`` of them missing, and the first record after each gap
must carry ``OVERFLOW``. After directed batches the testbench also waits for
the unit to settle and checks that the triggers due at that batch end, and
no others, have been sent.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives
   * - ``basic``
     - two pulses and a pulse over two batches
   * - ``table_full``
     - 20 and then 24 unrelated hits at one time (DMs 0, 20, 40, ...), early closes
   * - ``queue_overflow``
     - 36 unrelated hits in one batch, so the release queue drops
   * - ``merge``
     - a hit bridging two fired clusters, two unfired clusters merged, an
       unfired cluster merged into a fired one
   * - ``early_fire``
     - unfired clusters closed early by a full table fire at their close
   * - ``span``
     - one DM hit in every lane for 14 batches with ``SPAN_MAX`` 16
   * - ``trigger_burst``
     - 16 clusters fire at one batch end
   * - ``storm``
     - four hits on each of 64 DMs in four batches back to back, the storm
       and its end
   * - ``storm_close_order``
     - a one-batch storm that ends with the last of its 16 clusters, with one
       queue entry free, so the cluster record is kept and the storm record
       dropped
   * - ``fifo_overflow``
     - 60 records with the sink stalled, then drained
   * - ``reset_mid``
     - reset with hits in the event buffer and records in the stream, and a
       batch event in the second cycle after reset
   * - ``random``
     - five runs of 100 to 150 batches with random pulses, noise, RFI bursts,
       plan changes and backpressure, one with batches back to back

The four-beam cases run on a ``BEAMS = 4`` unit of their own, with one
reference model per beam, in the same testbench. Sweeps go upward in DM and
the beams take turns in a random order. The records of each beam are compared
with its model as above, and the triggers, pending flags, storm flags and
events per beam.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives
   * - ``beams interleaved``
     - pulses in every beam, two beams with the same times and DMs
   * - ``beams plan skip``
     - one beam silent through a whole plan, returning when the epoch bit has
       its old value again, under the newest plan
   * - ``beams storm``
     - a storm in one beam while the others carry pulses
   * - ``beams stall flood``
     - sink stalled while one beam floods just under the storm limit, so its
       FIFO drops and the others keep every record, then one record per beam
   * - ``beams round robin``
     - records of all beams behind a stalled sink, checked for round-robin
       read-out
   * - ``beams trigger burst``
     - 16 clusters fire in each beam at batch ends close together, so pulses
       of several beams coincide
   * - ``beams reset``
     - reset with clusters and records held in parked beams, then a clean run
   * - ``beams random``
     - three runs of 120 rounds with random pulses, noise, storms, plan
       changes, skipped sweeps, backpressure and sink stalls

The tiered cases run on a ``TIERS = 4`` unit of their own in the same
testbench, against a reference model of the rules of *Tiers* written from
this note. The plan has four tiers of 16 trials, each continuing the one
below. Records, triggers, the pending and storm flags and every event count
are compared as above, and after directed sweeps the records released so far
must match the model's. Every record must also carry a counter not below the
one before it, since the counters follow the decimated time.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives
   * - ``tiers each tier``
     - a pulse in each tier on its own
   * - ``tiers boundary``
     - a pulse at each tier boundary, seen by both tiers at one time, as one
       cluster
   * - ``tiers same time``
     - pulses of all four tiers at nearly the same time, with the sink free
       and stalled
   * - ``tiers switch drop``
     - a switch to one tier with an open tier-3 cluster, then back to four
       tiers with a tier-0 pulse at the switch
   * - ``tiers overlap``
     - hits of tiers 0 and 1 at the same time, position and S/N
   * - ``tiers storm``
     - a storm fed by the sweeps of every tier
   * - ``tiers random``
     - three runs of 200 tier-0 batches with random pulses and noise in
       every tier, plan changes between one and four tiers, and backpressure
