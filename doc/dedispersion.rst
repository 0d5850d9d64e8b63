Dedispersion
============

The dedispersion core turns each batch of four excised spectra into
``NDM`` dedispersed samples per lane. It has three units. ``igz_dbuf``
stages incoming samples and holds the per-channel delay lines,
``igz_dly`` sequences the sweeps and produces the delays, and ``igz_sum``
adds the channels of each trial. A sweep visits every trial DM of the
active plan once for one batch.

``igz_dbuf`` is built from two sub-modules. ``igz_dbuf_stage`` holds the
staging slots, the batch tags and the choice of the next batch to sweep,
and copies that batch out of staging. ``igz_dbuf_lines`` holds the
delay-line banks and the read pipeline that forms the windows.

Time is counted in decimated samples. Batch ``m`` is the ``m``-th batch
written into the delay lines since reset. Its four samples are lanes
``k = 0..3``, with lane ``k`` the sample whose time ``t`` has
``t[1:0] = k``. Within a sample the channels arrive in order, ``first``
on channel 0 and ``last`` on channel ``NCHAN - 1``.

The number of engines is ``NENG = NCHAN / 16``. Engine ``e`` owns bank
``e``, which holds channels ``16e`` to ``16e + 15``.

.. list-table:: Builds
   :header-rows: 1

   * - build
     - ``NCHAN``
     - ``NENG``
     - ``NDM_MAX``
     - staging RAMs
     - write phase (cycles)
   * - full
     - 256
     - 16
     - 1,024
     - 4
     - 64
   * - layout
     - 64
     - 4
     - 256
     - 1
     - 64
   * - test
     - 32
     - 2
     - 64
     - 1
     - 32

Arithmetic
----------

The delay of channel ``c`` at trial ``d`` (``0 <= d < NDM``) is

.. code-block:: text

   acc(c, d)   = COEF[c] * (DM0 + d)                 (28-bit unsigned, 12.16)
   delay(c, d) = (acc(c, d) + 2^15) >> 16            (11-bit, 0..2047)

``COEF`` is unsigned 8.16 and ``DM0`` is unsigned 16-bit. For an accepted
plan every delay is at most 2,040, because validation refuses a plan whose
largest delay plus 8 exceeds 2,048. The product then fits in 28 bits, and
the hardware forms it modulo 2^28.

Let ``x[c][j]`` be the 4-bit signed sample of channel ``c`` at sample index
``j = 4m + k`` (batch ``m``, lane ``k``). The output of trial ``d`` for
batch ``m`` holds, for each lane ``k``,

.. code-block:: text

   D[d][4m + k] = sum over c = 0..NCHAN-1 of x[c][4m + k - delay(c, d)]

as a 12-bit signed value. The sum cannot overflow, since
``-8 * 256 = -2048`` and ``7 * 256 = 1792``.

Samples from before a plan switch are valid history and are used as they
are. Only reset breaks the history: a term whose index ``4m + k - delay``
is negative refers to a sample from before reset, and its value is
undefined (see `Reset`_).

Output beat
-----------

``igz_sum`` sends one ``dd_beat_t`` per trial on ``o_dd`` with
``o_dd_valid`` high for one cycle. There is no backpressure.

.. list-table::
   :header-rows: 1

   * - field
     - contents
   * - ``dm``
     - trial index ``d``, 0..``NDM - 1``
   * - ``first_dm``
     - set on the first trial of the sweep in sweep order
   * - ``last_dm``
     - set on the last trial of the sweep in sweep order
   * - ``sample[k]``
     - ``D[d][4m + k]``, lane 0 oldest
   * - ``tags``
     - the tags of the swept batch, unchanged

A batch's tags are formed in staging as follows. ``t`` is the time of the
lane 0 sample with bits ``[1:0]`` cleared, ``count[k]`` and ``fill[k]``
come from the lane ``k`` sample, ``epoch`` comes from lane 0 and
``restart`` is the OR of the four lanes. Each is taken from the sample's
channel 0.

Beats of one sweep are 16 cycles apart. The first beat of a sweep
follows the last beat of the previous one by at least the write phase.

Sweep order
-----------

Sweeps alternate direction so that the accumulators never need a base
value reloaded. The first sweep after a plan load runs ``d = 0, 1, ...,
NDM - 1``. The next runs ``d = NDM - 1`` down to 0, and so on. With the
sweeps since the last plan load numbered from 0, an even sweep runs up
and an odd sweep runs down. A reset clears the count, but no sweep runs
after reset until a plan has been loaded, so the first sweep after reset
always runs up.

The reference model must follow this order, because the order of hits
within a batch decides which cluster a hit joins. With four beams, and
with a plan of several tiers, every sweep runs up instead (see `Four
beams`_ and `Tiers`_).

Accumulator rule. Each accumulator holds ``COEF[c] * (DM0 + d)`` for the
trial in use. After each use it steps to the next trial of the same sweep
(``+ COEF[c]`` going up, ``- COEF[c]`` going down), except after the
sweep's last trial. The first trial of the next sweep then finds the
value it needs, because the next sweep starts where the previous ended.
An assertion checks ``acc == COEF * (DM0 + d)`` at every use.

Sweep sequence
--------------

A sweep of the batch that ``igz_dbuf`` offers (the oldest staged batch,
or with four beams the one chosen as in `Four beams`_) starts when all of
the following hold:

* a batch is staged and not yet swept,
* the previous sweep has issued its last read,
* the plan of the batch is loaded (see `Plan load`_),
* ``i_snr_ready`` is high.

``igz_snr`` is expected to lower its ready when the first beat of a sweep
reaches it and to raise it once the sweep's last DM group has been
written back. The check therefore holds the next sweep until that
write-back, whatever the build's pipeline depth.

A sweep has three parts. Cycle 0 is the cycle in which ``o_sweep_start``
is high. Let ``CPS`` be the channels per staging RAM (64 in the full and
layout builds, 32 in the test build).

.. list-table::
   :header-rows: 1

   * - cycles
     - activity
   * - 0
     - ``o_sweep_start`` high, sweep tags latched
   * - 1 .. ``CPS``
     - staging reads, one channel per staging RAM per cycle
   * - 3 .. ``CPS + 2``
     - write phase: one channel word per staging RAM into the banks,
       ``o_write_done`` high in cycle ``CPS + 2``
   * - ``CPS + 4`` .. ``CPS + 3 + 16 NDM``
     - read requests (``o_rd_valid``), 16 rounds per trial
   * - ``CPS + 3 + 16 NDM``
     - start condition checked for the next sweep

With a batch waiting and ``i_snr_ready`` high, the next ``o_sweep_start``
comes in cycle ``CPS + 4 + 16 NDM``, so back-to-back sweeps leave no idle
cycle. The engines are busy (``o_busy``) from cycle 0 to cycle
``CPS + 3 + 16 NDM``, which is ``CPS + 4 + 16 NDM`` cycles per batch and
also the shortest sweep period.

.. list-table:: Sweep length per batch at ``NDM_MAX``
   :header-rows: 1

   * - build
     - ``NDM``
     - busy cycles per batch
     - occupancy at one spectrum per 6,144 cycles
   * - full
     - 1,024
     - 16,452
     - 66.9%
   * - layout
     - 256
     - 4,164
     - 16.9%
   * - test
     - 64
     - 1,060
     - 4.3%

Occupancy is busy cycles over 24,576 (four spectra). The target is at
most 70% at the full build. A plan load adds its ``NCHAN + 258`` cycles
once per plan.

Within the read part, trial ``d`` (the ``i``-th trial of the sweep) is
requested in cycle ``CPS + 4 + 16 i + r`` for rounds ``r = 0..15``. In round
``r`` engine ``e`` reads channel ``c = 16e + r``.

Delay lines
-----------

Each bank holds 16 channels by 2,048 samples, as 512 words of four samples
per channel. Word ``w`` of channel ``c`` holds samples ``4w .. 4w + 3`` of
the batch stored there, oldest in the low nibble. Even words sit in one
1024x64 RAM and odd words in another. A RAM row holds four channels, so
word ``w`` of channel ``c`` is at row ``{w[8:1], c[3:2]}``, bits
``16 c[1:0] + 15 .. 16 c[1:0]``.

Write phase. Batch ``m`` is written to word ``m mod 512`` of every
channel. The write pointer is a 9-bit word index that starts at 0 after
reset and wraps. ``igz_dbuf`` latches it as the sweep's word ``n`` at
``i_sweep_start`` and uses it for the write phase and every read of the
sweep.

Reads. For batch ``m`` the sweep uses ``n = m mod 512``. For engine ``e``
with delay ``D`` the window starts at

.. code-block:: text

   s  = (4n - D) mod 2048       (11-bit)
   w0 = s[10:2]                 first word
   w1 = w0 + 1 mod 512          second word
   o  = s[1:0]                  sample offset

The even RAM reads whichever of ``w0`` and ``w1`` is even, and the odd RAM
the other, in the same cycle. When ``o = 0`` the window lies in ``w0``
alone and only the RAM holding ``w0`` is enabled. The window is nibbles
``o .. o + 3`` of ``{word w1, word w0}``.

Read latency. A read request in cycle ``k`` (``i_rd_valid``) returns its
windows with ``o_win_valid`` in cycle ``k + 4``: the address is
registered, the RAM reads, its output is registered, and the 16-bit
channel select and the window alignment are registered on ``o_win``.
The alignment sits in ``igz_dbuf`` because ``o_win`` carries finished
windows, so ``igz_sum`` receives nibble ``k`` of engine ``e`` as
``x[16e + r][4m - D + k]``. ``igz_sum`` adds three cycles (group sums,
total, accumulation), so the beat of a trial leaves in the seventh cycle
after its round 15 request.

Pointer rule. A sweep of batch ``m`` reads only words ``n - 510 .. n``
(mod 512), so it never reads word ``n + 1``, the next one to be written,
and the next write phase starts only after the sweep's last read. Every
enabled read is therefore of a word written by one of the last 511
batches and not overwritten since. This holds for every accepted plan:
``D <= 2040`` gives ``w0 >= n - 510``, and ``o != 0`` gives ``w1 <= n``.
The property is asserted in simulation on every enabled RAM read and
proved with SymbiYosys.

Staging
-------

Four batch slots are held in two-port RAMs, one RAM per four banks
(``NCHAN / CPS`` RAMs), each ``4 * CPS`` words of 16 bits. A sample is
written into its channel's word of the slot being filled, in nibble ``k``
through the bit mask. A slot is staged when the ``last`` channel of lane
3 is taken, and it is freed with ``o_write_done``. ``o_samp_ready`` is low
in reset, in the first cycle after it and while all four slots are staged.

Plan load
---------

When the offered batch carries an ``epoch`` different from the one
``igz_dly`` last loaded, or no plan has been loaded since reset, the plan
is loaded before that batch is swept. ``igz_dly`` copies ``NDM`` and
``DM0`` from ``i_plan``, reads ``COEF[0 .. NCHAN-1]`` through the register
block's port, one word per cycle, and forms ``COEF * DM0`` for every
channel by shift-and-add, one bit of ``DM0`` per accumulator per cycle
(256 cycles). The load takes ``NCHAN + 258`` cycles and counts as busy.
The next sweep, the first of the new plan, runs up.

The delay lines are not cleared at a plan load. Batches staged before the
switch keep their own epoch and are swept under the old plan.

Reset
-----

Reset clears the slots, the pointers, the sweep state and the loaded
plan. It does not clear the delay lines. After reset the write pointer
starts at word 0 again, so a window that reaches back before the first
batch written since reset reads unrelated data. Those samples are
undefined, and the search blanks them (largest delay plus 16 samples).
A sample offered in the first cycle after reset is taken in the second.

Events
------

.. list-table::
   :header-rows: 1

   * - signal
     - unit
     - meaning
   * - ``o_busy``
     - ``igz_dly``
     - high in each cycle of a plan load, write phase or read phase
   * - ``o_sweep``
     - ``igz_dly``
     - one pulse per sweep, with ``o_sweep_start``
   * - ``o_stall``
     - ``igz_dbuf``
     - high in the cycle after each cycle in which a sample was offered
       while staging was full

Time-scrunching
---------------

In a build with ``TIERS = 4``, ``igz_scr`` sits between ``igz_rfi`` and
``igz_dbuf`` and forms the samples of tiers 1 to 3 from the cleaned tier-0
samples, as *Time-scrunching* in the interface specification defines them.
Tier-0 channels pass through one per cycle, unchanged. At ``TIERS = 1`` the
unit is not built and rfi feeds dbuf directly.

Sums. We keep the running sums of each channel in one word of a two-port RAM,
``NCHAN`` words deep (a 256 x 32 macro at the full build).

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 4:0
     - tier-1 sum of up to 2 samples, signed
   * - 10:5
     - tier-2 sum of up to 4 samples, signed
   * - 17:11
     - tier-3 sum of up to 8 samples, signed

Each tier-0 channel reads its word when it is accepted and writes it back two
cycles later with its ``q`` added. A sum is cleared by the first sample of a
tier sample (``t mod 2^k = 0``), so the RAM needs no reset and its contents
at power-up are never used. The fill and restart flags, the epoch, the count
and the time are common to all channels and are held in registers.

Passes. A tier-0 sample with ``t mod 2^k = 2^k - 1`` completes a sample of
tier ``k``. After its last channel, one pass follows for each completed tier
that the plan of its epoch contains, in ascending tier order. A pass reads
the sums of one tier, one channel per cycle, and requantizes them with the
multiplication by 181 done by shift and add. While passes are issued,
``o_samp_ready`` is low and rfi holds its next sample. With four tiers there
are seven passes per eight decimated samples, which adds ``7 x NCHAN``
cycles to the ``8 x NCHAN`` of tier 0.

.. list-table::
   :header-rows: 1

   * - ``t mod 8``
     - passes with four tiers
   * - 0, 2, 4, 6
     - none
   * - 1, 5
     - tier 1
   * - 3
     - tiers 1, 2
   * - 7
     - tiers 1, 2, 3

Tier time. The unit counts the wraps of ``t`` in three bits and gives tier-k
samples the time ``floor(t_ext / 2^k) mod 2^32``, where ``t_ext`` is ``t``
extended by the wrap count. The tier count is copied from ``PLAN_TIERS``
when the first sample of a new epoch arrives. Norm switches plans only at
times that keep every tier sample within one epoch (see *Plans and
decimation groups* in the front-end notes).

Pipeline. A channel is issued (RAM read) in the cycle it is accepted, or in
a pass cycle. The RAM output goes into a register, the next stage forms the
new sums or the scaled tier sum, and the last one shifts, clips and writes
an output FIFO of eight entries. A channel is issued only when a FIFO place
is free for it after the channels in flight, so dbuf's backpressure holds
the input and the passes but never the pipeline. A tier-0 channel can leave
four cycles after it was accepted.

The unit testbench (``dv/unit/scr``) runs ``igz_scr`` at the test build with
four tiers. Its reference forms the tier sums and the requantization from
the interface specification with plain integer division, and every output
channel is compared with it bit by bit. The input has random gaps, the
output random backpressure, and the plan switches from four tiers to one
and back, then at random between one and four tiers on aligned times. The
bench resets the unit in mid-traffic and during a pass, and runs a stream
across the wrap of ``t``.

Four beams
----------

With ``BEAMS = 4`` the four beams share the engines. Each beam has four
staging slots and a region of every delay line of its own, and a sweep
covers one batch of one beam. Its ``tags.beam`` travels with the beats.

Staging. The staging RAMs hold ``4 * BEAMS`` slots, at address
``{beam, slot, channel}``. Samples of different beams interleave sample by
sample, and the channels of one sample arrive together with one ``beam``.
When the write phase of a sweep ends, ``o_slot_free[b]`` pulses for one
cycle for the beam ``b`` swept. This is the credit that ``igz_norm``
counts, so a beam's samples reach staging only when the beam has a free
slot and ``o_samp_ready`` stays high in operation. If a beam's slots were
all staged, ready would fall only for that beam's samples. A registered
full flag per beam keeps the path from the sample's ``beam`` to ready to
one multiplexer.

Epoch. A batch takes its ``epoch`` from each lane in turn, so the last
lane's is kept. A beam caught in mid-batch by a plan switch has the old
epoch in its first lanes and the new one after, and that batch must be
swept under the new plan.

Regions. Each beam owns 512 samples (128 words) of every channel. The
bank word address is ``{beam, w}`` with ``w`` a 7-bit word index, and each
beam has its own 7-bit write pointer, which starts at 0 after reset and
wraps in the region. Windows are formed as for one beam with
``s = (4n - D) mod 512`` and ``w1 = w0 + 1 mod 128``. Validation refuses a
plan whose largest delay plus 8 exceeds 512, so with ``D <= 504`` a sweep
of batch ``n`` reads only words ``n - 126 .. n`` of its own region and
never word ``n + 1``, the next one written.

Choice. Among the beams whose oldest batch is staged, ``igz_dbuf`` offers
the next beam after the one swept last. Batches of the epoch being swept
go first, and a batch of the other epoch is offered only when no beam has
one of the current epoch staged. Every batch completed after a plan
switch carries the new epoch and all old-epoch batches are staged by
then, so the sweeps see the plan change once. The choice is registered,
made only between write phases, and held from the cycle ``o_staged``
rises until ``i_sweep_start``, so the sequencer's tags and the copied
slot always belong to the same batch. A beam with a staged batch waits at
most three sweeps of its epoch.

Sweep order. Every sweep runs up, so the DM order of a beam's hits does
not depend on the other beams. ``igz_dly`` keeps a base file of
``COEF * DM0`` per channel, written by the last step of the shift-and-add
in the plan load, and copies it into the accumulators in the first cycle
of every write phase. Nothing multiplies, and the plan load takes the
cycles of one beam. A sweep takes ``CPS + 4 + 16 NDM`` cycles as before,
4,164 at the full four-beam build with ``NDM = 256``.

Tiers
-----

With ``TIERS = 4`` the block searches up to four tiers, each on samples
``2^k`` decimated samples long. To the dedispersion core a tier is a
context like a beam of the four-beam build. Each tier has four staging
slots and a region of every delay line, and a sweep covers one batch of
one tier. Its ``tags.tier`` travels with the beats, and ``dm`` and ``t``
are counted in the tier's own trials and samples. The units take the
same ``TIERS`` parameter. At ``TIERS = 1`` the tier logic is not built.

Staging. The staging RAMs hold ``4 * TIERS`` slots, at address ``{tier,
slot, channel}``, and the samples of a tier arrive whole, one tier
sample after another. A tier whose four slots are staged holds ready low
when its next sample arrives, so every sample behind that one waits.
Time-scrunching makes at most one pass per tier per
decimated sample, so this happens only when the sweeps fall behind.

Sweep order. Batches are swept in the order in which they complete. We
keep an order queue of ``4 * TIERS`` entries, pushed with the tier of each
batch that completes and popped at ``i_sweep_start``. The passes of one
decimated sample arrive in ascending tier, so batches that one decimated
sample completes are swept in ascending tier, as the specification asks.
No tier batch straddles a plan switch, so every old-epoch batch
completes, and is swept, before the first new-epoch one. ``o_slot_free``
stays low at ``TIERS = 4``.

Regions. Tier ``k`` owns ``REGION_k`` samples of every channel, from word
``word_base`` of the plan on, and has its own 9-bit word pointer. The
region holds a power of two of words, so the pointer wraps under a mask:

.. code-block:: text

   R     = REGION_k / 4                    words of the region
   write = word_base + (n mod R)
   s     = (4n - D) mod 2048               as for one tier
   w0    = word_base + (s[10:2] mod R)
   w1    = word_base + (s[10:2] + 1 mod R)

The bases and masks are taken from ``i_plan`` at the first sweep of a new
epoch. The shadow plan then holds the plan being switched to, while the
old-epoch sweeps before it keep the table of their own plan. Validation
keeps every delay of tier ``k`` at most ``REGION_k - 8``, so a sweep of
the tier's batch ``n`` reads only words ``n - (R - 2) .. n`` of its
region, and word ``n + 1``, the next one the tier writes, is written only
after that sweep's last read. A switch that moves the regions leaves
unrelated data in the new ones, which the blanking of each tier covers.

Trial order. A plan of one tier keeps the serpentine order of one beam,
with the accumulators stepping across sweeps, so a one-tier plan with
``REGION_0 = 2048`` is searched as at ``TIERS = 1``. With two or more
tiers every sweep runs up from trial 0 to ``NDM_k - 1`` of its tier, and
the accumulators are loaded at each sweep from a base RAM.

Base RAM. It holds ``COEF[c] * DM0_k`` for every tier and channel, one
word per round and tier (``4 * 16`` words of ``NENG * 28`` bits behind
``igz_ram_1p``, seven 256 x 64 macros side by side at the full build, of
which only a quarter of the rows are used). The plan load reads ``COEF``
once and runs the shift-and-add once per planned tier, with ``DM0_k``,
and the last step of each tier's pass writes that tier's 16 words. In
the write phase of a sweep ``igz_dly`` reads the 16 words of the sweep's
tier and copies them into the accumulators. The RAM output is registered
before the copy, so the load ends 19 cycles after ``o_sweep_start``,
inside the write phase of every build. An assertion checks that no read
of the sweep comes before it.

Switch time. The plan load takes ``NCHAN + 2 + 256 T`` cycles for a plan
of ``T`` tiers, 1,282 cycles at the full build with four tiers. A sweep
of tier ``k`` takes ``CPS + 4 + 16 NDM_k`` cycles, as for one tier.

Verification
------------

The unit testbench (``dv/unit/dedisp``) runs the three units at the test
build. It drives staging with random 4-bit samples and random gaps, models
the register block's ``COEF`` port with its two-cycle latency, and
compares every dedispersed sample with the delay formula applied to its
own copy of the input. It also checks the DM order, the first and last
markers and the tags of every beat, the sweep period of back-to-back
sweeps, and the stall event cycle by cycle. A second instance at the full
build is fed at one spectrum per 6,144 cycles with ``NDM = 1024`` and
delays of at most 12 samples. It measures occupancy, and its output is
checked the same way, which covers the four staging RAMs and 16 banks.

A third instance at the test4 build (32 channels, 128 DM contexts, four
beams) runs alongside. Its source interleaves the beams sample by sample in
random order and keeps to norm's credit rule, counting ``o_slot_free``.
The bench checks every beat bit-exactly against its own copy of each
beam's input, with every sweep upward, and checks the choice of every
sweep against a model of the round-robin and epoch rules. It also checks
independently that no batch of a newer plan is swept while an older one
is staged, that a beam waits at most three sweeps, and that
``o_slot_free`` pulses for the swept beam with ``o_write_done`` and only
then. Its sequence is: interleaved beams with random gaps, a plan switch
with batches of both epochs staged in every beam and beams caught in
mid-batch, all sixteen slots staged and then swept back to back, beams
that stop and restart, one beam offered past its credit (its samples are
refused, with the stall event, until a sweep frees one of its slots), a
reset in a sweep, and ``NDM`` of 16 and 32 with a
largest delay of exactly 504 over more than 128 batches per beam, with a
pulse in beam 1 whose track crosses word 0 of its region. A fourth
instance at the full four-beam build (256 channels, ``NDM = 256`` per
beam) is fed one spectrum per beam every 6,144 cycles, the beams in turn,
with delays of at most 12 samples. It measures the sweep length and the
occupancy over 16 sweeps, and its output is checked the same way.

A fifth instance at the testt build (32 channels, 64 trial rows, four
tiers) runs alongside as well. Its source is a model of time-scrunching:
each decimated sample leaves as a tier-0 sample, followed in ascending tier
by the planned tiers whose samples it completes, each scrunched from the
tier-0 values with the factors of the specification. Plan switches wait for
a multiple of ``4 * 2^(T-1)`` decimated samples, and the shadow plan
changes before the switch, as an accepted plan does, so old-epoch sweeps
run while ``i_plan`` already shows the next plan. The bench checks every
beat bit-exactly against its own copy of each tier's input, with the trial
order of the plan (serpentine for one tier, upward otherwise), and checks
that every sweep takes the oldest completed batch of any tier. A sample is
undefined when its window reaches back before the first batch of its tier
under the batch's plan or since reset. The sequence is:

* four tiers with regions of 256, 256, 512 and 1,024 samples and the host's
  ``DM0`` chain, with random gaps and random ``i_snr_ready``,
* one tier with ``REGION_0 = 2048`` and 32 trials, whose sweeps alternate,
* four tiers with regions of 1,024, 512, 256 and 256 samples, each tier at
  its deepest delay (1,016, 504, 248 and 248) over more than one lap of
  every region, with staging filled behind ``i_snr_ready`` first,
* two tiers with regions of 512 and 1,024 samples and 32 and 16 trials,
* a reset in a sweep, after which the tier grids start again at a multiple
  of 32 decimated samples.

An assertion in ``igz_dbuf`` checks the old-epoch rule at one and at four
beams, in every bench that contains the unit. Once a sweep has started, no
batch of an older plan than that sweep's may be staged in any beam, then or
later. The assertion numbers the plans by the flips of ``epoch`` in the
sample stream, so the one-bit epoch stays unambiguous over several switches.

.. list-table::
   :header-rows: 1

   * - case
     - how it is made
   * - DM 0 with ``DM0 = 0``
     - first plan, ``NDM = 16``, trial 0 has every delay 0 and aligned windows
   * - plan switch between batches
     - three switches, random ``COEF`` and ``DM0``, ``NDM`` of 16, 64 and 32
   * - staging full
     - ``i_snr_ready`` held low while the source keeps offering
   * - back-to-back sweeps
     - staging full, then ``i_snr_ready`` high, with starts checked
       ``CPS + 4 + 16 NDM`` cycles apart
   * - reset in a sweep
     - reset during the read phase, the plan load and the write phase, each
       with a sample offered in the first cycle after it and taken in the
       second
   * - deepest delay and wrap
     - ``NDM = 16`` with a largest delay of exactly 2,040 over 528 batches,
       so the word pointer wraps, and a dispersed pulse whose track crosses
       word 0
   * - random start
     - RAM models start random, and the simulator's random start state is used

.. list-table:: Results of ``make test TEST=dedisp``, seed 1
   :header-rows: 1

   * - quantity
     - value
   * - samples checked bit-exactly
     - 20,160 (17,572 more reach back before reset and are undefined)
   * - whole sweeps checked at the deepest delay
     - 14 up, 13 down
   * - full build samples checked bit-exactly
     - 18,824
   * - full build busy cycles per batch
     - 16,452
   * - full build occupancy
     - 66.94% (target at most 70%)
   * - test4 samples checked bit-exactly
     - 24,432 (23,000 more reach back before reset and are undefined)
   * - test4 sweeps, each with one slot freed
     - 173, 177, 172 and 173 for beams 0 to 3
   * - test4 choices checked against the model
     - 696, with 305 pairs of an old-epoch batch swept while a newer one waited
   * - test4 offers refused past the credit
     - 2,609, each with its stall event
   * - test4 longest wait of a staged beam
     - 3 sweeps
   * - test4 batches caught in mid-batch by a switch
     - 4
   * - test4 back-to-back gaps checked
     - 6
   * - test4 whole sweeps checked at the deepest delay
     - 82
   * - full four-beam build samples checked bit-exactly
     - 25,796
   * - full four-beam build busy cycles per batch
     - 4,164 (budget 4,192)
   * - full four-beam build occupancy
     - 67.77% (target at most 70%)
   * - testt samples checked bit-exactly
     - 57,850 (62,418 more reach back before their plan or reset and are
       undefined)
   * - testt batches per tier
     - 953, 424, 176 and 88 for tiers 0 to 3
   * - testt sweeps checked against completion order
     - 1,635, with 1,108 changes of tier
   * - testt down sweeps of the one-tier plan
     - 52
   * - testt whole sweeps checked at the deepest delay
     - 298, 164, 76 and 7 for tiers 0 to 3

The pointer rule is proved by SymbiYosys on ``igz_dbuf`` at the test build
(``dv/formal/dbuf``, job ``dbuf``) and at the test4 build (job ``dbuf4``).
The harness models the sweep protocol of ``igz_dly`` as assumptions (one
sweep at a time, reads only after the write phase, every delay at most
2,040, or 504 with four beams), and the RAMs are replaced by port models
with free read data. Each assumption is also asserted in simulation on
the side that must keep it. Two properties are proved: every enabled read
lies in the swept beam's region, at most ``WORDS / BEAMS - 2`` words behind
the last word written there, and every write goes to the swept beam's
region at its write pointer. Both are also asserted in simulation. The
proofs use PDR and are unbounded, so they cover the word wrap. Removing
the single-RAM rule for aligned windows gives a counterexample in both
jobs, and addressing a read with another beam's region one in the
four-beam job.

The tiers job (``dbuft``) proves the same two properties at the testt build
with four tiers. The harness shows one of two plans in every cycle, with
regions of 256, 256, 512 and 1,024 samples or of 1,024, 512, 256 and 256,
so a plan switch moves and resizes every region. It follows the plan that
the buffer takes at the first sweep of each epoch and bounds each sweep's
delays by that plan's region of the swept tier less 8. PDR did not finish
this job in 20 minutes, so it is proved by k-induction of depth 4 with
lemmas in the harness. The lemmas tie the write phase to the copy
pipeline, the write pointer of the swept tier to the sweep's word ``n``,
and the region table and the sweep's base and mask to the plan taken, and
they are proved with the properties. Two planted changes were tried on a
copy: a pair index that does not wrap in its region, and delays allowed 4
samples past the plan rule. Each fails the induction step on the read
property, so the job fails, although depth 4 is too short for a
counterexample from reset.
