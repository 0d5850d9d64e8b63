Verification
============

We verify Iguazu-FRB against one transaction-level reference model written
from the specification: the *Iguazu-FRB interface specification* and the unit
notes (*Front end and normalization*, *RFI excision*, *Dedispersion*, *Boxcar
and S/N*, *Clustering and trigger*). The model is bit-exact for the stream
variant. It turns timed input beats and register accesses into the candidate
records, the trigger pulses and the final counter values that the block must
produce. A case generator builds the stimulus of each top-level test from a
short JSON description, runs the model on it and writes a bundle of plain text
files that the SystemVerilog testbench replays and checks. Expected values
never come from the RTL.

Reference model
---------------

The model is the Python package ``igz_model`` under ``dv/model``, with one
module per stage. It needs Python 3.11, NumPy and SciPy.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``params``
     - builds, register map, counters, plan decoding and validation
   * - ``frontend``
     - stream front end: beat grouping, short and long spectra, sequence
       rules, resynchronization runs, watchdog
   * - ``norm``
     - decimation groups, plan switch, running statistics, requantization,
       dead channels
   * - ``rfi``
     - exclusion, zero-DM mean, impulse blanking, SK blocks and flags
   * - ``dedisp``
     - delay formula, serpentine sweep order, delay lines indexed by the
       batch count since reset
   * - ``detect``
     - boxcars, noise statistics per width and DM group, blanking phases,
       S/N, best width
   * - ``clus``
     - storm detector, cluster table, fire and close, release queue
   * - ``model``
     - the chain, register accesses in program order, candidate FIFO and
       sink stall
   * - ``ideal``
     - floating-point matched filter
   * - ``stimulus``, ``gen``
     - synthetic sky, RFI and input timing, case generator and bundles
   * - ``targets``
     - the two target measurements

The per-channel work of every stage is vectorized over channels, so a test
build run of a few thousand spectra takes a few seconds. The front end is fed
whole input spectra with the cycle of their last beat, and the watchdog
makes its fills at their deadlines between arrivals. Everything after the
front end is processed in data order, which decides every record, count and
S/N value. Cycle timing enters only through the watchdog, the sink stall and
the trigger bounds. The packet front end will be a second module beside
``frontend`` that feeds the same ``Search`` object.

Where the unit notes leave a choice, the model takes the following one, and a
testbench failure on one of these points is first checked against the note.

* The RFI unit samples the dead-channel vector as it stood after the previous
  decimated sample.
* The watchdog is allowed to continue while the clusterer holds an unfired
  cluster. The model evaluates this with every spectrum already processed,
  while the clusterer lags by up to one sweep. The cases keep every cluster
  fired well before the watchdog reaches its fill limit.
* A register access of ``ORD`` takes no cycles in the model's time line.

Running it
~~~~~~~~~~

.. code-block:: sh

   export PYTHONPATH=dv/model
   python3 -m igz_model gen --case dv/tests/cases/outage_8.json --out build/cases/outage_8
   python3 -m igz_model gen --case dv/tests/cases/*.json --out build/cases
   python3 -m igz_model snr-target
   python3 -m igz_model rfi-target
   python3 -m pytest dv/model/tests

With several cases, ``gen`` writes one bundle folder per case under the
output folder. It prints one line per case and exits non-zero when the model
predicts a trigger later than its bound.

Case descriptions
-----------------

A case in ``dv/tests/cases`` is a JSON object. Input spectra are laid out on
numbered slots, one nominal input period apart. Slot ``k`` carries sky row
``k`` and, unless an error changes it, the counter ``first_count + k``.

.. list-table::
   :header-rows: 1

   * - key
     - meaning
   * - ``name``, ``description``
     - bundle name and one line of purpose
   * - ``build``
     - ``test`` (default), ``layout`` or ``full``
   * - ``seed``
     - seed of the noise, the beat filler and the model's start state
   * - ``slots``, ``period``
     - number of slots and cycles between slot starts
   * - ``first_count``
     - counter of slot 0, 1000 by default
   * - ``lead_in``
     - idle cycles before the first beat, 2000 by default
   * - ``band``
     - ``f_lo`` and ``f_hi`` in MHz, and either ``dm_step`` (pc cm^-3) or
       ``max_delay`` (deepest delay of the last trial in samples). COEF comes
       from the cold-plasma law with channel 0 at the top of the band and a
       zero coefficient for the lowest channel.
   * - ``plan``
     - plan fields by name: ``ndm``, ``dm0``, ``decim``, ``norm_shift``,
       ``norm_gain``, ``dead_floor``, ``dead_spectra``, ``sk_en``,
       ``sk_log2m``, ``sk_lo``, ``sk_hi``, ``zerodm``, ``impulse``,
       ``impulse_thresh``, ``snr_thr``, ``snr_warm``, ``snr_floor``, ``w``,
       ``dmwin``, ``span_max``, ``storm_hits``, ``storm_batches``, ``mask``
       (channel list). Fixed-point fields are given as real numbers.
   * - ``plans``
     - mid-stream plans: ``after`` (slot) and the changed fields. The
       generator rewrites the changed COEF words (they depend on ``DECIM``)
       and registers, then writes ``APPLY``.
   * - ``fe``
     - ``gap_fill_max``, ``resync_run``, ``period`` (``FE_PERIOD``, the slot
       period by default, 0 turns the watchdog off) and ``timeout``
       (``FE_TIMEOUT``, a quarter period by default)
   * - ``noise``
     - ``mean`` and ``sigma`` of the Gaussian input power (64 and 8)
   * - ``pulses``
     - ``at`` (slot in which the pulse ends in the lowest channel), ``trial``,
       ``width`` (decimated samples) and either ``amplitude`` (per channel and
       input spectrum, in noise sigmas) or ``snr`` (ideal S/N)
   * - ``rfi``
     - ``cw``: ``channels``, ``amplitude``, ``period``, ``duty`` of on-off
       carriers. ``impulses``: ``every``, ``amplitude``, ``offset`` of
       broadband one-spectrum impulses.
   * - ``flood``
     - ``from``, ``length``, ``amplitude`` of a broadband power step
   * - ``dead``
     - ``channel`` and ``from`` (slot) of a channel that goes flat
   * - ``errors``
     - ``at`` (slot) and ``kind``: ``short`` (``missing`` beats), ``long``
       (``extra`` beats), ``swap`` (with the next slot), ``duplicate``,
       ``skip`` (``count`` numbers left out from here on), ``restart``
       (numbering restarts at ``count``), ``stray`` (counter moved by
       ``offset`` for this slot only)
   * - ``timing``
     - ``outages`` (``at``, ``length``: slots not sent), ``gaps`` (``at``,
       ``idle``: extra cycles before a slot), ``bursts`` (``from``,
       ``count``, ``period``), ``beat_idle`` (random idle cycles up to this
       value between the beats of a spectrum), ``jitter``
   * - ``writes``, ``reads``
     - extra register accesses: ``after`` (slot), ``reg`` (name or address),
       ``data`` and, for reads, ``mask``
   * - ``sink_stall``
     - ``from_slot`` and ``cycles`` of one stall of the candidate sink
   * - ``nominal_period``, ``trigger_slack``
     - period and extra cycles used for the trigger bounds when the input
       is not at its nominal rate
   * - ``drain``
     - cycles to wait after the last beat, computed from the model when
       absent

Bundle format
-------------

A bundle folder holds plain text files with one item per line. Numbers are
hexadecimal unless marked decimal.

.. list-table::
   :header-rows: 1

   * - file
     - line
     - meaning
   * - ``meta.txt``
     - ``key value``
     - at least ``nchan``, ``ndm_max``, ``variant`` (``stream``), ``period``
       (decimal cycles between spectrum starts used by the generator),
       ``drain`` (decimal cycles to wait after the last input before the
       final checks) and ``sink_stall`` (0 or 1, with ``stall_from`` and
       ``stall_cycles`` in decimal when 1). The generator adds ``name``,
       ``spectra``, ``records`` and ``triggers``.
   * - ``regs.txt``
     - ``ORD W ADDR DATA``
     - a register write issued once ``ORD`` (decimal) complete spectra of
       ``input.txt`` have been sent, -1 meaning before any input
   * -
     - ``ORD R ADDR DATA MASK``
     - a read whose value ANDed with ``MASK`` must equal ``DATA``
   * - ``input.txt``
     - ``IDLE TLAST TUSER TDATA``
     - one beat: ``IDLE`` (decimal) idle cycles before it, ``TLAST`` 0 or 1,
       48-bit ``TUSER`` and 64-bit ``TDATA``
   * - ``records.txt``
     - ``BEAT0 BEAT1``
     - one expected candidate record, two 64-bit beats, in order
   * - ``triggers.txt``
     - ``ORD BOUND``
     - one expected trigger pulse, in order. It must come no later than
       ``BOUND`` (decimal) cycles after the last beat of spectrum ``ORD``
       (decimal, 0-based, counting every spectrum of ``input.txt``).
   * - ``counters.txt``
     - ``INDEX VALUE``
     - final counter value, ``INDEX`` decimal. ``CYCLES``, ``DD_BUSY`` and
       ``DD_STALL`` depend on timing and are left out.

Register accesses are issued in file order. The accesses of one ``ORD`` are
made after the last beat of spectrum ``ORD - 1`` and before the first beat of
spectrum ``ORD``. The ``IDLE`` count of that beat runs while they are made,
and the beat waits for them only if they take longer, because accesses take
no time in the model. ``ORD`` of a trigger is the latest input spectrum whose last beat
comes no later than the moment the model makes the trigger due, and
``BOUND`` carries the requirement's bound of ``W + 8`` decimated periods from
the last input spectrum of the batch that holds the cluster's first hit. A
fill made by the watchdog counts as arriving at its deadline.

Cycle numbers in ``meta.txt`` (``stall_from``) count from the start of the
input, the cycle in which a first beat with ``IDLE`` 0 would be sent. With the
sink stalled, the FIFO and its output stage hold 33 records. The
model assumes the sink drains at once outside the stall window, so a stall
case keeps every record release well away from both ends of the window.

Top-level testbench
-------------------

The top-level testbench (``dv/tb``) drives ``igz_frb_stream`` through its
ports only. It holds a spectrum source, an AXI4-Lite master, a candidate
sink, a passive scoreboard and a module of port assertions. Every bus model
drives on the falling edge and samples on the rising edge. The sources are
listed in ``dv/tb/files.f``.

The DUT, its clock and reset, the bus models and the port assertions are
placed in ``igz_tb_harness``, which is instantiated as ``u_harness`` by both
``tb_top`` and the occupancy bench (``dv/tests/targets``). The scoreboard is
kept in ``tb_top`` because the occupancy bench has no model to compare with.
The DUT is therefore reached as ``tb_top.u_harness.u_dut``. The directed register tests are in
``dv/tests/regs`` and are included into the testbench.

.. list-table:: Plusargs
   :header-rows: 1

   * - plusarg
     - meaning
     - default
   * - ``+TEST=case|regs``
     - replay a case bundle, or run the register tests
     - ``case``
   * - ``+CASE=DIR``
     - case bundle folder
     - required for ``case``
   * - ``+SEED=N``
     - seed of the bench's own random choices
     - 1
   * - ``+SINK_READY=P``
     - percent of cycles with ``i_cand_tready`` high
     - 100
   * - ``+GAP_PCT=P``, ``+GAP_MAX=N``
     - extra idle cycles (1 to N) ahead of P percent of the beats
     - off
   * - ``+AXIL_DELAY=N``
     - random wait of 0 to N cycles before ``bready`` and ``rready``
     - 0
   * - ``+RESET_AT=C``, ``+RESET_LEN=L``
     - reset for L cycles at cycle C, then the whole case again
     - off, 3

Case replay
~~~~~~~~~~~

Cycle 0 of the input timeline is the first rising edge after reset. A beat
with IDLE n is offered n cycles after the previous beat was taken (the first
beat at cycle n) and held until ``o_spec_tready``. A register access with ordinal k is issued
once k spectra have been sent, and spectrum k is not started before it has
completed. Ordinals -1 and 0 both come before the first beat. In the
sink-stall case ``tready`` is low from cycle ``stall_from`` of the input
timeline for ``stall_cycles`` cycles. The
ordinal in ``triggers.txt`` is decimal.

We check:

* every record against ``records.txt``, in order and bit for bit;
* ``tlast`` on the second beat only, and the beat held until ``tready``;
* record spectrum counters never going backward, unless the input restarts
  its numbering (a first-beat counter more than 8 below the highest so far);
* each ``o_trig`` pulse no later than its bound, one cycle wide, and the
  number of pulses;
* the counters of ``counters.txt``, read over AXI4-Lite after the drain;
* every register read of ``regs.txt`` and an OKAY response to every access;
* ready outputs low in every reset cycle (from the second cycle of the
  reset at power-up), the other outputs low from the second reset cycle,
  and no unknown control output out of reset.

A case ends after ``drain`` cycles past its last beat. The watchdog stops the
run at twice the cycles of the input, drain and stall plus 20,000, or at
``max_cycles`` when the bundle gives it.

Sink stall
~~~~~~~~~~

The received
records must be the expected ones with some dropped. The first record after
each gap must carry ``OVERFLOW``, ``CL_FIFO_DROP`` must equal the model's
count plus the records dropped, and ``CL_RECORDS`` must fall by the same
number.

Reset in mid-case
~~~~~~~~~~~~~~~~~

The model does not cover a reset inside a case, so the bench cuts the case,
applies reset, and in the first cycle after it offers an AXI4-Lite write, a
read of ``ID`` and a one-beat spectrum together. It then checks every
register against its reset value (``FE_SHORT`` reads 1), clears the
counters and replays the whole case, which must match the bundle exactly. A
record or trigger before the first spectrum of the replay is a leak.

Register tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - reset values
     - every register after reset, with the first-cycle accesses above
   * - access types
     - RW fields and unused bits, RO and WO registers, W1C, byte strobes, AW
       and W apart by up to 3 cycles in either order, ``COEF`` and ``MASK``
       beyond ``NCHAN``, a read beside a write of the same register
   * - decode errors
     - DECERR for reads and writes in every hole of the map
   * - refusals
     - each ``CAUSE``, each pair of neighbouring causes for the priority
       order, a largest delay of 2,041 refused and ``MAX_DELAY``
   * - busy plan
     - a largest delay of 2,040 accepted and pending without input, then
       shadow writes and APPLY back to back while spectra flow: SLVERR and
       ``REG_REFUSED`` for each until ``BUSY`` clears, the shadow unchanged,
       ``REG_REFUSED`` read beside its increment
   * - clear race
     - ``CYCLES`` after ``CNT_CLEAR`` at six spacings
   * - interrupt race
     - ``PLAN_ERROR`` raised under back-to-back W1C writes at eight phases,
       ``o_irq`` seen high after every refusal

The testbench runs under the simulator and under Verilator 5.052, which
measures coverage. From the ports the same-cycle rule of a counter clear can
only be seen as a fixed offset between the clear and the read, so a clear
that wins over the increment is not caught at the top level.

Top-level tests of the stream variant
-------------------------------------

Every case runs at the test build (32 channels, 64 trials) with the watchdog
on unless stated. The testbench compares records, trigger count and bounds,
and the final counters of each bundle.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - ``pulse_widths``
     - pulses on the DM grid at widths 1 to 16, records and S/N bit-exact
   * - ``latency_decim1``, ``latency_decim8``
     - trigger within ``W + 8`` periods at DECIM 1 and 8, pulses at every
       lane and at both ends of a decimation group
   * - ``back_to_back``
     - bursts that fill staging so sweeps run back to back, S/N bit-exact
       (the group written back at a sweep turnaround is read at once)
   * - ``bright_flood``
     - a bright width-16 pulse and a flood in which every value passes, no
       hit lost
   * - ``table_full``
     - more than 16 unrelated hits in one batch, early close, release queue
       drops, ``OVERFLOW``
   * - ``storm``
     - storm lead-in at 4 hits per DM, storm record, no trigger for dropped
       hits
   * - ``plan_midstream``
     - plan applied mid-stream with a DECIM change, epoch bit, blanking
   * - ``sink_stall``
     - sink stalled past FIFO overflow, 33 records held, ``OVERFLOW`` on the
       first record after the drops
   * - ``dm0_zerodm_on``, ``dm0_zerodm_off``
     - a DM-0 pulse removed by zero-DM subtraction and found without it
   * - ``wrap_deep``
     - the deepest accepted delay (2,040) and pulses crossing the delay-line
       wrap
   * - ``gapped_bursty``
     - idle cycles inside spectra, long gaps and bursts (watchdog off)
   * - ``bad_spectra``
     - short, long, out-of-sequence and duplicate spectra
   * - ``counter_gaps``
     - counter gaps of 1, ``GAP_FILL_MAX`` and ``GAP_FILL_MAX + 1``
   * - ``outage_8``, ``outage_20``
     - outages of 8 and 20 spectra just after a pulse, trigger within
       ``W + 8``
   * - ``restart_stray``
     - a source restart from 0 and single stray counters far above and far
       below
   * - ``arrival_restart``
     - a stray and an out-of-order spectrum, each followed by an outage of 3,
       restart the watchdog interval, so fills replace only the missing
       numbers and the spectrum after the outage is accepted
   * - ``decim3``
     - DECIM 3 with pulses at every phase of a decimation group
   * - ``cw_sk``
     - CW in 8 channels flagged by SK
   * - ``sk_boundary_burst``
     - bursts of back-to-back spectra across SK block ends with zero-DM on
       and CW flagged, results independent of spacing
   * - ``impulses_sk``
     - impulses every 1,000 spectra with M = 256 and no other RFI: blanked,
       and no SK flag raised
   * - ``all_masked``
     - every channel masked: no hit, no record
   * - ``dead_channel``
     - a channel that goes flat is marked dead and counted once

Planned tests of the packet variant
-----------------------------------

The packet variant is specified in the interface note and not yet built. Its
tests will replay frames built with scapy, with loss, reordering, duplicates
and bad checksums, and will add these cases to the list above:

* every drop cause of the frame checks, one frame each, with the counters;
* displacement 2 reordered at ``DECIM`` 1 and displacement 8 at ``DECIM`` 8,
  and displacement 3 at ``DECIM`` 1 counted as a loss and a late drop, with
  the trigger of a pulse behind the lost packet within ``W + 8``;
* two adjacent losses at ``DECIM`` 1, where each number's deadline advances by
  one period, so the second loss costs no more than the first;
* two stale packets far below ``E`` arriving back to back while live traffic
  flows: both are dropped, ``E`` does not move and the search is not blanked;
* a source restart from 0, a single stray packet far above and far below,
  and a loss of the first packets after reset;
* a SymbiYosys proof at a window of 2 to 4 that every sequence number from
  ``E`` onward leaves exactly once, as data or as fill, and in order.

Model self-tests
----------------

``python3 -m pytest dv/model/tests`` checks the model on its own in a few
seconds: the delay formula and its rounding, the accumulator stepping over
three sweeps, plan refusal causes, the sum over channels against a direct
loop, every sequence rule, resynchronization runs, counter wrap, the watchdog
deadline and its restart by every complete spectrum (also one that ends in the
cycle of a fill), boxcars and the S/N arithmetic against floating point, the
group update against a scalar copy of its formula at every age, with values
clipped at three deviations either way, an entry held with every field
unchanged when 1 to 32 of its 64 values pass the threshold, updated when none
or more than 32 pass or while the age is below 2, decided per width and
whatever the floor and the blanking, the requantization against ``NORM_GAIN
(P - mean) / sigma``, the zero-DM table, clustering on hand-worked cases
(join, merge, fired clusters, early close, release order, storm, queue drop),
and whole-chain runs in which a clean pulse is found at its trial.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - invariant
     - where it is checked
   * - each dedispersed sample sums every channel exactly once at the
       model's delay
     - model self-test against a direct loop, the dedispersion unit
       testbench, the round counter assertion in the sum unit, and every
       top-level case through the bit-exact S/N
   * - no sample is overwritten before its last read
     - pointer assertion in the buffer, the SymbiYosys proof, ``wrap_deep``
   * - the accumulator equals ``COEF * (DM0 + d)`` at every use
     - assertion in the delay unit, model self-test
   * - candidate spectrum counts never go backward within one numbering
     - clusterer assertion, top-level scoreboard on every case
   * - each cluster gives exactly one trigger
     - clusterer assertion, ``CL_TRIGGERS`` against ``CL_CLUSTERS`` and the
       trigger count of every case
   * - a front-end spectrum number leaves exactly once, as data or as fill
     - ``FE_SPECTRA``, ``FE_GAP_FILL`` and ``FE_TIMEOUT_FILL`` against
       ``NORM_SPECTRA`` in every case
   * - no group's statistics are read before their write-back
     - snr assertion, ``back_to_back``

Cover points
------------

Coverage will count these points on the top-level run, each at least once.

* Front end: each row of the sequence table, a resynchronization with
  ``RESYNC_RUN`` 1 and above 1, a watchdog fill, the watchdog stopping at its
  limit, a spectrum ending in the cycle of its deadline, short and long
  spectra, ``tready`` low.
* Normalization: a plan taken at a batch boundary, a statistics restart by
  DECIM change and by resynchronization, a clipped sample at each end, a
  channel marked dead and revived.
* RFI: every channel excluded, an impulse blanked, an SK flag raised and
  cleared, a block that ends while the input waits.
* Dedispersion: both sweep directions, a window with offset 0 and with each
  nonzero offset, the write pointer wrapping, a plan load.
* Detection: each blanking phase, a hit at each width code, a tie between
  widths, S/N saturation, a deviation under the floor.
* Clustering: a merge of two unfired clusters, a hit joining a fired cluster
  while another fired friend is left alone, an early close, a ``SPAN_MAX``
  close, a release queue drop, a FIFO drop, a storm start and end, two
  triggers due in one cycle.

Target measurements
-------------------

Both measurements run on the model alone, so they stand for the RTL only
through the bit-exact cases above. Each prints its figures and ends with
``PASS`` or ``FAIL``.

.. code-block:: sh

   export PYTHONPATH=dv/model
   python3 -m igz_model snr-target    # about 50 s on 8 cores
   python3 -m igz_model rfi-target    # about 30 s

S/N. We inject 200 top-hat pulses on the DM grid of a full-width
build (256 channels, ``NDM = 256``, deepest delay 500 samples), with widths 1
to 16 in turn and ideal S/N drawn between 15 and 25. They run in 8 streams,
384 samples apart, with zero-DM and impulse excision off, ``W = 4``,
``SNR_THR = 8`` and ``SNR_WARM = 8``. The float ideal dedisperses the
unquantized powers with the delays of the injection (the cold-plasma delay of
the trial rounded to a sample), sums a boxcar of the true width and divides by
the true noise. The model's peak is the highest hit S/N within 3 samples
before and 18 samples after the pulse end, at any trial. Every pulse must
reach 0.80 of its ideal. The script lists each pulse under that and prints
the mean and lowest ratio for every width.

RFI. At the test build (32 channels, 64 trials) we add on-off
carriers of 3 sigma in 8 channels and a broadband impulse of 5 sigma every
1,000 spectra, with zero-DM subtraction, impulse blanking (threshold 2.0) and
SK (M = 256, bounds six estimator deviations either side of the Gaussian
value) on, ``W = 4`` and ``SNR_WARM = 96``. 100 pulses at ideal S/N 15 with
widths 1 to 16 are injected 384 samples apart, each at a trial drawn
uniformly from 0 to 63. A pulse is found when a record's best member lies
within 20 samples before and 8 after its end, with its trial inside the
record's DM range widened by 2. For every missed pulse the script prints the
zero-DM loss that *RFI excision* states for it (with the CW channels out of
use) and how many of its own spectra were blanked as impulses. A second run
of 50,000 spectra of noise and RFI at threshold 8 counts every non-storm
record after the first 1,024 spectra (one SK block, its flag lag and the
warm-up) as a false candidate. The packet variant, with 1% loss and 0.5%
reordering on top, is not measured because the model has no packet front
end, so the script fails the RFI target until it has one.

.. list-table:: Results of the last run
   :header-rows: 1

   * - measurement
     - figure
     - target
     - result
   * - pulses whose model peak S/N reaches 0.80 of the float matched filter
     - 119 of 200 (mean ratio 0.820, lowest 0.582, every pulse has a hit)
     - 200 of 200
     - missed
   * - pulses at ideal S/N 15 found under RFI, stream variant
     - 74 of 100
     - 95
     - missed
   * - false candidates in 50,000 spectra of noise and RFI, stream variant
     - 0
     - at most 2
     - met
   * - both RFI figures, packet variant
     - not run
     - as above
     - missed

.. list-table:: S/N ratio per injected width (last run)
   :header-rows: 1

   * - width
     - pulses
     - mean ratio
     - lowest ratio
     - under 0.80
   * - 1
     - 13
     - 0.913
     - 0.845
     - 0
   * - 2
     - 13
     - 0.923
     - 0.876
     - 0
   * - 3
     - 13
     - 0.811
     - 0.688
     - 6
   * - 4
     - 13
     - 0.903
     - 0.850
     - 0
   * - 5
     - 13
     - 0.835
     - 0.779
     - 3
   * - 6
     - 13
     - 0.827
     - 0.655
     - 2
   * - 7
     - 13
     - 0.869
     - 0.806
     - 0
   * - 8
     - 13
     - 0.908
     - 0.789
     - 1
   * - 9
     - 12
     - 0.808
     - 0.685
     - 6
   * - 10
     - 12
     - 0.790
     - 0.703
     - 6
   * - 11
     - 12
     - 0.775
     - 0.690
     - 9
   * - 12
     - 12
     - 0.733
     - 0.655
     - 10
   * - 13
     - 12
     - 0.726
     - 0.582
     - 11
   * - 14
     - 12
     - 0.748
     - 0.609
     - 10
   * - 15
     - 12
     - 0.797
     - 0.676
     - 6
   * - 16
     - 12
     - 0.724
     - 0.608
     - 11

The group update now holds an entry while 1 to 32 of its values pass the
threshold, so a pulse no longer raises the deviation it is scored against.
Over the 200 pulses, the deviation used for the peak hit has a median of 1.005
times its own median over the run. Width 16 stands out at 1.11. Most pulses
of width 12 to 16 pass in more than 32 of their group's 64 values in two or
three batches, and those updates go ahead as if the level had moved. Pulses
with such updates do no worse than those without at widths 12 to 16, so this
is not the main loss.

Three effects account for most of what remains:

* Only widths 1, 2, 4, 8 and 16 are searched, so a top-hat of width 3, 6 or
  12 reaches at best 0.87 of its matched filter and one of width 11 at best
  0.85, before any quantization.
* The normalization mean follows every sample with a weight of 1/64, so it
  rises during a pulse and removes about ``(W - 1) / 128`` of the amplitude
  of a pulse of width ``W`` (12% at width 16).
* The same running mean adds slow noise to the wide boxcars. In one stream
  the median deviation at width 16 is 7% above four times the width-1
  deviation (the white-noise value), while the float ideal divides by the
  true noise.

Even pulses of width 1 and 2, which need no width match, reach only 0.91 and
0.92 on average.

Under RFI, 12 of the 100 pulses have a stated zero-DM loss above 0.47, which
alone takes an ideal S/N of 15 under the threshold of 8. They lie at trials 1
to 8, where the delay across the band is at most 25 samples, and 10 of them
(all at trials 1 to 5) are missed. Nine of those 10 also had some of their own
spectra blanked as impulses. Of the other 16 misses, 13 are pulses of width 9
to 16, which carry a stated zero-DM loss of 0.08 to 0.46 as well as the S/N
loss above, and 3 are pulses of width 3 to 7 at trials 3 and 4 with a loss of
0.28 to 0.46. Leaving out the 12 pulses with the largest stated loss would
still give only 72 of 88 (0.82).
