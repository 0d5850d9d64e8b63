Verification
============

We verify Iguazu-FRB against one transaction-level reference model written
from the specification: the *Iguazu-FRB interface specification* and the unit
notes (*Front end and normalization*, *RFI excision*, *Dedispersion*, *Boxcar
and S/N*, *Clustering and trigger*). The model is bit-exact for both input
variants, except that it only estimates slot use in the packet input (see
*Packet cases*). It turns timed input beats and register accesses into
the candidate records, the trigger pulses and the final counter values that
the block must produce. A case generator builds the stimulus of each top-level test from a
short JSON description, runs the model on it and writes a bundle of plain text
files that the SystemVerilog testbench replays and checks. Expected values
never come from the RTL.

Reference model
---------------

The model is the Python package ``igz_model`` under ``dv/model``, with one
module per stage. It needs Python 3.11, NumPy, SciPy and, for the packet
variant, scapy.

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
   * - ``packet``
     - packet front end: frame building with scapy, frame checks, reorder
       window, hold timeout, resynchronization runs
   * - ``stimulus``, ``gen``
     - synthetic sky, RFI and input timing, case generator and bundles
   * - ``beams``, ``gen4``
     - the four-beam chain and its case generator (see *Four-beam cases*)
   * - ``sk_cases``
     - builders of the four-beam cases at SK block ends, which work out the
       slots and phases that each one aims at (see *Four-beam cases*)
   * - ``scr``
     - time-scrunching of tiers 1 to 3 (see *Tiered cases*)
   * - ``targets``, ``targets4``, ``targets_tiers``
     - the two target measurements, for one beam, for four beams and for
       four tiers

The per-channel work of every stage is vectorized over channels, so a test
build run of a few thousand spectra takes a few seconds. The front end is fed
whole input spectra with the cycle of their last beat, and the watchdog
makes its fills at their deadlines between arrivals. Everything after the
front end is processed in data order, which decides every record, count and
S/N value. Cycle timing enters only through the watchdog, the sink stall and
the trigger bounds. The packet front end is a second module beside
``frontend`` that feeds the same ``Search`` object (see *Packet cases*).

Where the unit notes leave a choice, the model takes the following one, and a
testbench failure on one of these points is first checked against the note.

* The RFI unit samples the dead-channel vector as it stood after the previous
  decimated sample.
* The watchdog is allowed to continue while the clusterer holds an unfired
  cluster. The model evaluates this with every spectrum already processed,
  while the clusterer lags by up to one sweep. The cases keep every cluster
  fired well before the watchdog reaches its fill limit.
* A late, duplicate or stray spectrum restarts the stream watchdog, and a
  late packet within the restart reach ``M`` restarts the hold deadline, only
  while no cluster of its beam waits to fire. The model's clusterer changes
  in the cycle in which the last spectrum of a batch is sent, the RTL's by
  the end of that batch's sweep, and the interface leaves the outcome free in
  between. The model records every arrival whose restart the clusterer alone
  decides, with the earlier of the two deadlines it could leave. For an
  arrival from the last spectrum of such a batch to 256 cycles after the
  model's sweep end, the free span of the interface, the generator runs the
  model again with the other decision, unless the front end sends data
  before that earlier deadline. It refuses the case when the counters, the
  spectra passed to the search or the number of records then differ. At four
  beams this is done for every checked beam against its own clusterer. The
  model takes the sweep to end 2 + 35 + 16 ``NDM_MAX`` cycles after that
  spectrum (1,061 on the test build), and the RTL's trigger was seen 1,178
  (stream) and 1,189 (packet) cycles after it, inside the window. A first
  window of 64 cycles missed that, and every listed case was generated again
  with the wider one and none was refused.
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
predicts a trigger later than its bound or refuses the case, for example by
the restart rule above.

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
     - seed of the noise, the beat filler and the model's start state, mixed
       with the run seed (see *Seeds*)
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
       and registers, then writes ``APPLY``. With ``spread`` (slots) the
       rewrites are spread evenly over that many slots before ``after``, and
       only ``APPLY`` is left in slot ``after``.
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
       value between the beats of a spectrum), ``stalls`` (``at``, ``idle``:
       extra cycles before the last beat of a slot's spectrum), ``jitter``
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
   * - ``expect_counters``
     - counter name and the final value that the case works out from the
       specification. The generator fails the case when the model ends on
       another value, and the testbench compares the RTL with the model.
   * - ``accesses``
     - register accesses in list order: ``after`` (slot), ``kind`` (``R`` or
       ``W``), ``reg``, ``data`` and, for reads, ``mask``. A read whose
       ``data`` is ``"model"`` expects a counter's value from a model run of
       the input and writes before it, a word of ``DEAD`` or ``SKFLAG``
       from such a run (the RTL may be up to a spectrum behind it, so the read
       is placed away from a mark or a block end), or the contents of a
       register that only the case writes.
   * - ``bench``
     - testbench plusargs by name (``sink_ready``, ``reset_at``, ...), written
       to ``plusargs.txt`` in the bundle and placed after those of the test
       list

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
     - at least ``nchan``, ``ndm_max``, ``variant`` (``stream`` or
       ``pkt``), ``period`` (decimal cycles between spectrum starts used by
       the generator),
       ``drain`` (decimal cycles to wait after the last input before the
       final checks) and ``sink_stall`` (0 or 1, with ``stall_from`` and
       ``stall_cycles`` in decimal when 1). The generator adds ``name``,
       ``tiers``, ``spectra``, ``records`` and ``triggers``.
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
   * - ``record_bounds.txt``
     - ``TIER ORD BOUND``
     - the trigger bound of the cluster behind the record on the same line
       of ``records.txt``, all decimal. ``TIER`` is the tier the cluster
       waited on when it fired, ``ORD`` the input spectrum that completed
       that tier's batch holding the cluster's first time, and ``BOUND`` the
       cycles allowed after its last beat. A storm record has ``-``.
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

Packet cases
------------

For the packet variant, ``gen --variant pkt`` turns every sent slot into one
Ethernet II, IPv4 and UDP frame built with scapy. The frame carries the slot's
powers and its counter as the sequence number, addressed to ``FE_DST_IP`` and
``FE_DST_PORT``, which the generator writes before any input. Outages,
gaps, bursts, duplicates, swaps, skips, restarts and strays act on frames as
they act on spectra. Short and long spectra have no packet form, and a case
that has them is refused. A case named ``pkt_*`` carries ``"variant": "pkt"``
and runs only in the packet variant.

.. code-block:: sh

   python3 -m igz_model gen --variant pkt --case dv/tests/cases/pkt_frame_checks.json --out build/cases/pkt_frame_checks

The packet front end of the model (``packet``) checks each frame in the
order of the interface note, then applies the reorder window, the hold
timeout and the resynchronization run at the cycle of the frame's last beat.
It feeds the same ``Search`` object as the stream front end. Where the
interface note leaves a point open, the model reads it as follows:

* The DUT applies the rules a fixed few cycles after the last beat, so the
  packet cases keep every deadline at least 90 cycles away from an arrival.
  The stream cases run in this variant keep their own ``FE_PERIOD`` and
  ``FE_TIMEOUT``, which leave 30 cycles or more.
* Slot use is followed with a search that takes one channel per cycle
  whenever it has one, so ``PKT_FULL`` is only estimated. The generator
  fails a case that comes within four slots of the 16 unless the case gives a
  range for ``PKT_FULL``.
* A packet dropped as ``PKT_FULL`` neither extends nor clears a
  resynchronization run, and this holds for the packet that would complete
  one.
* When a slide moves the window, only the numbers below its new first entry
  leave it, and they are due at the last beat of the packet that set off the
  slide. A held number that is then sent on as ``E`` is due one
  ``FE_PERIOD`` after its predecessor.
* Fills made by a slide or a resynchronization (``FE_GAP_FILL``) do not count
  towards the watchdog limits. A watchdog stopped at its limit starts again
  only when a packet is sent as data, and every way of sending one sets a new
  due time, so a deadline is never found already past.
* ``E`` is overdue for a resynchronization run once its deadline has passed
  since the run started, whether the watchdog then filled it or had stopped.
  A stopped watchdog leaves ``E`` overdue until a packet is sent as data or a
  late packet restarts the deadline.
* A late packet that restarts the deadline of a stopped watchdog leaves it
  stopped, because ``R`` and the fill count behind the limit are cleared only
  by a packet sent as data.
* A fill never waits for the numbers of earlier decisions to leave, which
  can delay it only when ``FE_PERIOD + FE_TIMEOUT`` is 17 cycles or less, or
  ``FE_PERIOD`` is 1. No case sets such values.
* At four beams a fill waits up to two cycles only for a valid payload of
  its own beam. The fills of the other beams due before that payload's last
  beat are made before it.

Case keys
~~~~~~~~~

These keys come on top of those of the stream cases.

.. list-table::
   :header-rows: 1

   * - key
     - meaning
   * - ``variant``
     - ``pkt`` for a case of the packet variant only
   * - ``fe``
     - also ``dst_ip`` (dotted text or a number) and ``dst_port``, by default
       10.0.0.2 and 5000
   * - ``errors``
     - also ``displace``: the frame of slot ``at`` is sent after the frame of
       slot ``at + by``, and the frames between move up one slot
   * - ``packet.faults``
     - ``at`` (slot) and the faults of that slot's own frame, below
   * - ``packet.inject``
     - an extra frame after the frame of slot ``after``, with that slot's
       powers and the number ``seq_offset`` above its own (1 by default, the
       number expected next, so the frame would take it if it passed),
       ``gap`` idle cycles before it (40) and its faults
   * - ``packet.noise``
     - random ``tkeep`` and ``tuser`` on every beat but the last, in every
       frame
   * - ``packet.reset``
     - a reset inside the input: ``at`` (slot), ``byte`` (a multiple of 8,
       the number of bytes of that slot's frame sent before the reset, 0 for
       none), ``idle`` (cycles before the reset, 0) and ``cycles`` (3)
   * - ``nominal_origin``
     - the trigger bound starts at the nominal end of the last spectrum of
       the batch, so a hold or a loss in that batch must fit inside ``W + 8``
   * - ``counter_ranges``
     - counter name and ``[low, high]``, for a counter that the
       specification bounds but does not fix
   * - ``deadline_margin``
     - cycles that every hold-timeout deadline of the model, whether it
       makes a fill or not, must keep from the last beat of every valid frame
       (off by default)

.. list-table:: Frame faults
   :header-rows: 1

   * - key
     - frame
     - expected
   * - ``mac_err``
     - ``tuser`` set on the last beat
     - ``PKT_MAC_ERR``
   * - ``runt``, ``length``
     - the frame cut or padded with zeros to this many bytes
     - ``PKT_LENGTH`` below 58 or above 1,518
   * - ``cut``
     - this many bytes taken off the end
     - ``PKT_LENGTH`` (frame ends early)
   * - ``pad``
     - this many bytes added after the IPv4 datagram
     - valid
   * - ``ethertype``
     - EtherType
     - ``PKT_ETHERTYPE``
   * - ``ip_version``, ``ip_options``
     - IPv4 version, words of NOP options (IHL above 5)
     - ``PKT_IP_HDR``
   * - ``mf``, ``frag_offset``, ``df``
     - flags and fragment offset
     - ``PKT_FRAGMENT``, DF alone valid
   * - ``bad_csum``
     - header checksum off by one bit
     - ``PKT_IP_CSUM``
   * - ``proto``
     - IPv4 protocol
     - ``PKT_PROTO``
   * - ``dst_ip``, ``dst_port``
     - destination address and port
     - ``PKT_DST``
   * - ``ip_len_delta``, ``udp_len_delta``
     - IPv4 total length and UDP length moved by this many bytes
     - ``PKT_LENGTH``
   * - ``magic``, ``version``, ``nchan``
     - payload header fields
     - ``PKT_PAYLOAD``
   * - ``seq_high``, ``beam``, ``tos``, ``ident``, ``ttl``, ``src_ip``,
       ``src_port``, ``udp_csum``
     - fields that are not checked
     - valid
   * - ``noise``
     - random ``tkeep`` and ``tuser`` on every beat but the last
     - valid
   * - ``null_last``
     - one more beat after the last with no ``tkeep`` bit set, so the beat
       before it counts eight bytes
     - as for the frame so lengthened

Bundle of the packet variant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bundle is that of the stream variant with these differences.

* ``meta.txt`` has ``variant pkt`` and adds ``frames`` (decimal number of
  frames in ``frames.txt``) and ``restart`` (1 when the numbering goes back by
  more than 8, which turns the record order check off).
* ``frames.txt`` replaces ``input.txt``, one beat per line as ``IDLE TLAST
  TUSER TKEEP TDATA``: ``IDLE`` decimal idle cycles before the beat, ``TLAST``
  and ``TUSER`` 0 or 1, ``TKEEP`` two hexadecimal digits and ``TDATA`` 16,
  frame byte ``8k+i`` in bits ``8i+7:8i`` of beat ``k``. Bytes past the end
  of the frame on its last beat are random.
* ``ORD`` in ``regs.txt`` and ``triggers.txt`` counts frames (beats with
  ``TLAST``), dropped ones included.
* A line of ``counters.txt`` may read ``INDEX LOW HIGH``, in which case the
  counter must lie between ``LOW`` and ``HIGH`` inclusive (hexadecimal).
* ``reset_beat`` and ``reset_cycles`` (decimal) in ``meta.txt`` ask for a
  reset inside the input. The bench sends the beats before beat
  ``reset_beat``, waits its ``IDLE`` count, holds ``i_rst_n`` low for
  ``reset_cycles`` cycles and offers beat ``reset_beat`` from the first
  cycle after reset ends. Nothing is expected before the reset. Accesses with
  ``ORD`` -1 set the addresses and front-end settings before it, and
  ``regs.txt`` then repeats every access of the case with ``ORD`` one past
  the first frame after the reset, so that frame meets reset values. The
  records, triggers and counters are those after the reset.

Four-beam cases
---------------

A case with ``"beams": 4`` describes an input of the four-beam build. Its
build is ``test4`` unless it names ``layout4`` or ``full4``, and its plan
takes ``NDM`` = ``NDM_MAX`` / 4 unless it gives one. Each beam has a sky and a
slot schedule of its own, made as for a single-beam case, and the generator
merges the four schedules on one input by start cycle. A spectrum or frame is
never split, so a start that falls inside the one before moves to just after
it. ``slots`` and ``period`` are per beam: beam ``b`` sends its slot ``k`` at
``lead_in + k period`` plus its phase. ``FE_PERIOD`` is the case period
unless ``fe`` says otherwise.

.. list-table::
   :header-rows: 1

   * - key
     - meaning
   * - ``beams``
     - 4 for the four-beam form, 1 (default) for one beam
   * - ``interleave``
     - ``order``: ``fixed`` (default, beam ``b`` a quarter period after beam
       ``b - 1``) or ``random`` (the four beams take the four quarter-period
       positions of every round in a random order), ``phase``: a list of
       four cycle offsets or ``random`` (one drawn offset per beam under
       ``fixed``), ``idle``: beams that send nothing, ``packed``: a spectrum
       whose start falls inside the one before follows it with no idle
       cycle, in place of ``NCHAN / 8`` idle cycles (stream only, a frame
       always follows at once)
   * - ``beam``
     - one object per beam with any of ``pulses``, ``rfi``, ``flood``,
       ``dead``, ``noise``, ``errors``, ``timing``, ``first_count``,
       ``count_step``, ``period`` and ``packet``. A key given there replaces
       the top-level key for that beam, and slot numbers in it are the
       beam's own.
   * - ``count_step``
     - counter step from one slot to the next (1), so 3 gives a source that
       jumps by 3 on every spectrum
   * - ``unchecked_beams``
     - beams whose results depend on cycle timing, such as drops from full
       input slots. Their records and triggers are left out of the bundle and
       every counter they add to becomes a range. The case description says
       why.
   * - ``counter_ranges``
     - also ``B<b>_<NAME>`` for counter ``NAME`` of beam ``b``

``after`` of plans and register accesses counts slots of the common grid,
``lead_in + after period``, and ``ORD`` is the number of spectra or frames of
all beams that start before that time. The accesses are therefore made right
after the last spectrum that starts before the grid time, however long the
idle time after it is. A payload carries its beam in byte 5,
and the frame fault ``beam`` sets another value (4 or more is dropped as
``PKT_BEAM``). A random order moves a beam's spectra by up to three quarters
of a period, so such a case keeps ``FE_TIMEOUT`` above that. After a
watchdog fill the next number is due one ``FE_PERIOD`` later, so a random
order with fills gives chains of fills and late spectra, as the front-end
rules say.

The cases ``fb_sk_plan_switch``, ``fb_sk_bunched`` and
``fb_sk_resync_pending`` are written by ``python3 -m igz_model sk-cases``
from the builders in ``sk_cases``, which place each block end from the SK
rules and say in their comments what order at excision they aim at. We
change the builders and write the files again, and
``dv/model/tests/test_sk_cases.py`` checks both that the files match the
builders and that the model sees that order. Note that the first plan marks
samples 0 to 3 with ``restart``, and each marked spectrum starts a block, so
a beam's first block at ``SK_LOG2M`` 4 ends at ``t = 18``, not 15.

The bundle has these differences from a single-beam one.

* ``meta.txt`` adds ``beams 4`` and ``unchecked_beams`` (a comma list, or
  ``-``).
* ``TUSER`` of ``input.txt`` has 50 bits, the beam in bits 49:48 above the
  counter, on the first beat of a spectrum.
* ``records.txt`` holds the records of every beam, with the beam in bits
  62:61 of the first beat. The lines of one beam are in that beam's order,
  and the order across beams is free because the FIFOs are read
  round-robin.
* ``triggers.txt`` has a third column, the beam (decimal). A beam's pulses of
  ``o_trig`` match its lines in number and each meets its bound, which is
  ``W + 8`` decimated periods of that beam.
* ``counters.txt`` holds the global counters, which count the events of all
  beams, including ``PKT_BEAM`` and ``FE_SLOT_DROP``. A line may be a range
  in either variant.
* ``beam_counters.txt`` holds ``BEAM INDEX VALUE`` or ``BEAM INDEX LOW
  HIGH`` for every per-beam counter, read at ``0x200 + 0x80 BEAM + 4 INDEX``.

The model (``beams``) runs one front end, one search chain and one
candidate FIFO per beam. The frame checks and the plan are shared. Norm
takes the front ends' outputs in the order of the cycles at which they were
decided, which is its order whenever no two beams contend for its input.
The plan switches for every beam at the first batch boundary that any beam
reaches. A beam caught inside a batch takes the plan there, drops a partial
decimation sum if ``DECIM`` changes (and restarts its statistics), and its
batch carries the new epoch. The samples of that batch normalized before the
switch went through excision under the old plan, and the beam's spectral
kurtosis block starts again at its first sample of the new epoch. Every
sweep runs upward. Where the specification leaves the result to cycle
timing, the model takes these readings, and a case keeps away from the rest:

* No input slot is ever full. The generator estimates slot use per beam,
  with norm taking one spectrum at a time, and fails a case in which a
  checked beam could find its two stream slots full, or more than 12 of its
  16 packet slots in use. For the stream slots every complete batch waits
  three other sweeps before its own. For the packet slots, which the model
  follows as it runs, a payload holds its slot until norm has taken it, norm
  holds back a beam whose four staging slots wait for their sweeps, and the
  sweeps of all beams take the engine in the order their batches complete.
  A beam that is meant to overflow is listed in ``unchecked_beams``. A
  payload dropped because its beam's slots are full counts under
  ``PKT_FULL`` and ``FE_SLOT_DROP``.
* The first batch boundary of any beam takes a plan switch, so an unchecked
  beam decides it for the others as often as a checked one. The generator
  fails a packet case with a plan switch in which an unchecked beam comes
  near a slot drop, because the drop would move the switch by an amount that
  the model only estimates.
* With the sink stalled, each beam's FIFO holds 32 records and the shared
  output stage holds the first record that leaves in the stall.
* A read of ``DEAD`` or ``SKFLAG`` with model data gives the beam of the
  latest ``BEAM_SEL`` write. ``IRQ_BEAM`` and the per-beam bits of
  ``STATUS`` have no model value, so a case gives them itself.

Tiered cases
------------

A case whose ``build`` is ``testt``, ``layoutt`` or ``fullt`` runs on a
tiered build. Its plan has one tier unless it says otherwise, and such a plan
gives exactly the records, triggers and counters of the same case on the
one-tier build of that size. The keys below are added, and a one-tier build
refuses them.

.. list-table::
   :header-rows: 1

   * - key
     - meaning
   * - ``plan``: ``tiers``
     - ``PLAN_TIERS``, 1 by default
   * - ``plan``: ``tier_ndm``, ``tier_dm0``, ``tier_region``
     - ``NDM_k``, ``DM0_k`` and ``REGION_k`` from tier 0 up. Entry 0 of the
       first two repeats ``ndm`` and ``dm0``, either of which may be left
       out, and the case fails when both are given and differ. Missing
       entries are zero, and ``tier_region`` is ``[2048]`` when absent. The
       fields of tiers at or above ``tiers`` are written as given, so a case
       can plan a refused plan of any cause.
   * - ``band``: ``coef_max``
     - the largest ``COEF`` in samples per DM step at the first plan's
       ``DECIM``, in place of ``dm_step`` or ``max_delay``
   * - ``pulses``: ``position``
     - the pulse's DM as a one-tier trial position ``2^k (DM0_k + d) -
       DM0_0``, fractional allowed, in place of ``trial``
   * - ``pulses``: ``tier`` and ``trial``
     - the same position given as trial ``d`` of tier ``k``
   * - ``pulses``: ``time``
     - decimated sample in which the pulse ends in the channel of zero
       delay, in place of ``at``. It is slot ``(time + 1) DECIM - 1`` of the
       first plan. ``width`` stays in decimated samples.

``example_tier_plan`` in ``gen`` returns the plan and band keys of the
far-reaching example of the interface specification scaled to a tiered
build: regions of 256, 256, 512 and 1,024 samples, ``NDM_MAX / 4`` trials
per tier, each tier continuing the one below, and the DM step that brings
the tier nearest its limit to a chosen fraction of it.

The bundle is that of a one-tier case. ``regs.txt`` writes the tier block
at ``0x800``, the records follow the tiered layout, and a trigger's bound is
``W + 8`` sample periods of the tier that its cluster waited on, counted
from the last input spectrum of that tier's batch holding the cluster's
first time.

The model adds ``scr`` between excision and the delay lines. Every tier has
its own staging, its own write pointer in its region, its own blanking and
its own trial rows and S/N groups, and the clusterer places every hit on the
common axes. Where the specification leaves a choice, the model takes
these readings:

* A refused plan forms the largest delays of tier 0 and of the tiers below
  ``PLAN_TIERS`` that the build has, so ``TIER_MAX_DELAY_k`` reads zero for
  every other tier. With ``PLAN_TIERS`` of 0 only tier 0 is formed.
* A one-tier plan starts its sweeps upward after every plan switch, as at
  ``TIERS = 1``.
* ``SPAN_MAX`` and the early close of a full table count decimated samples,
  whatever the tiers of the members.

Top-level testbench
-------------------

The top-level testbench (``dv/tb``) drives the top of either variant
through its ports only. It holds an input source, an AXI4-Lite master, a
candidate sink, a passive scoreboard and a module of port assertions. Every
bus model drives on the falling edge and samples on the rising edge. The
sources are listed in ``dv/tb/files.f``.

The DUT, its clock and reset, the bus models and the port assertions are
placed in ``igz_tb_harness``, which is instantiated as ``u_harness`` by both
``tb_top`` and the occupancy bench (``dv/tests/targets``). The scoreboard is
kept in ``tb_top`` because the occupancy bench has no model to compare with.
The DUT is therefore reached as ``tb_top.u_harness.g_one_beam.u_dut``, as
``g_beams.u_dut`` in the four-beam bench and as ``g_tiers.u_dut`` in the
tiered bench. The single-beam instance passes no ``BEAMS`` or ``TIERS``, so
the gate-level wrappers can stand in for the top. The directed
register tests are in ``dv/tests/regs`` and are included into the
testbench.

The variant is chosen at compile time. With ``IGZ_VARIANT_PKT`` defined the
harness holds ``igz_frb_pkt`` and the frame source ``igz_tb_frame_src``,
which replays ``frames.txt``. Otherwise it holds ``igz_frb_stream`` and the
spectrum source ``igz_tb_spec_src``, which replays ``input.txt``. In the
packet variant the port assertions also require ``o_frame_tready`` to be low
in the first cycle after reset and high at every other time out of reset.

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
   * - ``+CLUSTER_CHECKS=0|1``
     - the trigger checks that need no model (see *Tiered bench*)
     - 1 in the tiered bench, else 0
   * - ``+STALL_EXACT=0|1``
     - in a sink-stall case, only the records the model drops may be missing
     - 0

Running the tests
~~~~~~~~~~~~~~~~~

``dv/tests/tests.txt`` lists every test as name, kind, variant and target.
The variant column holds ``stream`` or ``pkt`` for a row that simulates that
top, and ``-`` for a unit bench, the model self-tests or a target script,
which simulate no top. ``dv/run_tests.py`` compiles a top-level or system
row with ``rtl/igz_frb_<variant>.f`` and passes ``+define+IGZ_VARIANT_STREAM``
or ``+define+IGZ_VARIANT_PKT``, and it asks the case generator for the bundle
of that variant.

.. code-block:: sh

   make test                          # stream rows and the rows marked -
   make test VARIANT=pkt              # packet rows and the rows marked -
   make test VARIANT=stream,pkt       # both, as in CI, each row once
   make test TEST=top_pkt_restart     # one test, in the variant of its row
   make test SEED=3                   # another run seed (see *Seeds*)
   make test VARIANT=stream,pkt BEAMS=4   # the four-beam list on test4
   make test VARIANT=stream,pkt TIERS=4   # the tiered list on testt
   make test VARIANT=stream,pkt KINDS=unit,system   # rows of these kinds only

A missing top file list fails every top-level and system row of its
variant. A test that fails stays in the list and is entered in
``dv/tests/known_issues.txt`` with a reason. It still runs, and its failure
is reported without failing the run.

A failing bench can print an assertion message in every cycle, so
``dv/run_tests.py`` keeps only the first and the last 16 MB of a test's
output in its log (``--log-limit``, in bytes, where 0 keeps the whole
output). In place of the part left out it writes the number of bytes left
out and the ``PASS`` and ``FAIL`` lines that part held, so the log gives the
verdict of the whole output. The output is copied in blocks of whole lines,
which keeps the copy from slowing the simulator.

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
* ready outputs low from the second reset cycle on and in the first cycle
  after reset, the other outputs low from the second reset cycle, and no
  unknown control output out of reset.

For every checked trigger the scoreboard prints how many cycles before its
bound it came, from which the latency in periods can be read.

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

With ``+STALL_EXACT=1``, which a case asks for through its bench settings,
every record the model keeps must arrive, so ``OVERFLOW``, ``CL_FIFO_DROP``
and ``CL_RECORDS`` match the model exactly. This is meant for a case whose
records all leave well away from both ends of the stall.

Reset in mid-case
~~~~~~~~~~~~~~~~~

The model does not cover a reset given by ``+RESET_AT``, so the bench cuts
the case, applies reset, and in the first cycle after it offers an AXI4-Lite
write, a read of ``ID`` and a one-beat input together. In the stream variant
that beat is a short spectrum, which reads 1 in ``FE_SHORT``. In the packet
variant it is a runt frame, which reads 1 in ``PKT_FRAMES`` and in
``PKT_LENGTH``. The bench then checks every register against its reset
value, with those counters at 1, clears the counters and replays the whole case, which must match the
bundle exactly. A record or trigger before the first spectrum of the replay
is a leak. A reset that a packet case places inside its input
(``packet.reset``) is part of the model run instead (see *Bundle of the
packet variant*).

Four-beam bench
~~~~~~~~~~~~~~~

With ``BEAMS=4`` the runner takes ``dv/tests/tests4.txt`` instead of
``dv/tests/tests.txt`` and passes ``+define+IGZ_BEAMS4``, which gives
``tb_top`` the test4 build (32 channels, 128 DMs, four beams). The bench
refuses a bundle whose ``beams``, ``nchan`` or ``ndm_max`` differ from its
own. The stream source drives the beam in ``tuser`` bits 49:48, and the
packet bundles carry it in payload byte 5. The checks differ from the single
beam as follows:

* records are split by beat 0 bits 62:61 and compared per beam, in order
  within a beam and in any order across beams, and a record with bit 63 set
  or a beam of 4 or more fails;
* the spectrum counter order and the restart rule apply per beam;
* ``o_trig`` is checked bit by bit, each bit against the trigger lines of its
  beam, for count, pulse width and bound;
* the counters of ``beam_counters.txt`` are read at
  ``0x200 + 0x80 b + 4 i``, and in a sink-stall case the records dropped in a
  beam are added to that beam's ``CL_FIFO_DROP`` and taken from its
  ``CL_RECORDS``;
* records and triggers of the beams in ``unchecked_beams`` are counted but
  not compared;
* ``o_spec_tready`` must be high except in reset and the cycle after it, as
  ``o_frame_tready`` is;
* after a reset in mid-case the bench also expects ``BUILD`` [13:12] = 3,
  ``IRQ_BEAM`` and ``BEAM_SEL`` at zero and every counter of every beam at
  zero, except beam 0's ``FE_SHORT`` after the short spectrum of the stream
  variant.

``make test BEAMS=4 TEST=top_random SEED=n`` draws a four-beam case from seed
``n`` with ``dv/tests/random_four_beam.py``: the plan, ``DECIM`` from 1 to 8,
a fixed or random order and phase, sometimes an idle beam, one to three
pulses per beam, in some draws a plan switch to another ``DECIM`` with
pulses after its blanking, and in most draws a fault in one beam (a jump, an outage, a
restart, a storm, a stepping source, and for packets reordering or a beam id
out of range). Packet draws then add, in beams without that fault, a pause
longer than ``FE_TIMEOUT`` with the numbering kept in one or two beams at
once (1 to 16 fills, never past the fill limit, clear of the beam's pulses,
and left out with a plan switch) or one packet sent 2 to 15 positions early.
These come after every other draw, so the rest of a seed's case is kept.
The cases of seeds 3 and 4 gained a pause and an early packet in beam 3 when
they were added. Seeds 5 to 40 were run once each with these draws (10
paused beams, 5 early packets). All passed with their first draw except
seeds 25 and 32, which failed also without the new draws and the new rule.
Both had a stepping source in an unchecked beam and a plan switch, and
records of clean beams after the switch differed from the model. They are
kept as the rows ``fb_pkt_random_s25`` and ``fb_pkt_random_s32``, which
were taken off the known issues once the model followed packet slot use
through norm and the sweeps and refused a plan switch near a slot drop of an
unchecked beam (see *Four-beam cases*). A beam with a stepping source is
left unchecked. When the model refuses a draw, the next attempt of the same
seed is drawn, up to six, and the log names the attempt used.

The in-step bench (``tb_in_step`` in ``dv/tests/targets``) drives the four
beams at the fastest rate the *Four-beam build* allows, all in step. Every
round of ``6144 / DECIM`` cycles holds its idle cycles and then one complete
spectrum of each beam, beams 0 to 3 back to back with no idle cycle between
them. Each beam's counter starts at a value drawn from the seed and steps by
one per round, and the powers are Gaussian noise. The plan has ``NDM`` 32,
``DM0`` 0, ``COEF`` of channel ``c`` equal to ``64 c``, ``SK_LOG2M`` 4 with
bounds of 0 and 0xFFFF, an ``SNR_THR`` of 127.0 (no hits) and the largest
storm limits, and it is applied before the input starts. The watchdog is
off. A run lasts three SK blocks of decimated samples per beam and one
sample more. The bench then expects every spectrum accepted in every beam,
no slot drop, fill, late or stray spectrum, ``NORM_SPECTRA`` equal to the
decimated spectra sent, and ``o_spec_tready`` high throughout. It prints
the round in which a beam's ``FE_SLOT_DROP`` moves.

.. list-table::
   :header-rows: 1

   * - row
     - build
     - ``DECIM``, ``SK_EN``
     - round
   * - ``fb_sk_in_step``
     - full4
     - 8, 1
     - 768 cycles, spectra in the last 128
   * - ``fb_sk_in_step_off``
     - full4
     - 8, 0
     - as above
   * - ``fb_sk_in_step_decim4``
     - full4
     - 4, 1
     - 1,536 cycles, spectra in the last 128
   * - ``fb_sk_in_step_decim1``
     - full4
     - 1, 1
     - 6,144 cycles, spectra in the first 128, 56 rounds
   * - ``fb_sk_in_step_test4``
     - test4 (``tb_in_step_test4``)
     - 8, 1
     - 100 cycles, spectra in the last 16

The specification gives the allowed rate for the full build only. The test4
row takes the round of 100 cycles that ``fb_rate_decim8`` uses at that
build.

Tiered bench
~~~~~~~~~~~~

With ``TIERS=4`` the runner takes ``dv/tests/tests_tiers.txt`` and passes
``+define+IGZ_TIERS4``, which gives ``tb_top`` the testt build (32 channels,
64 DMs, four tiers). A bundle of the test build replays on testt unchanged,
with the tier block left at its reset values (``PLAN_TIERS`` 1,
``PLAN_REGION_0`` 2,048). That plan is searched exactly as the single-beam
build searches it, so the bench expects the released records, triggers and
counters, and only adds ``BUILD`` [15:14] = 3 to each read of ``BUILD``.
Bundles of testt carry the tier block in ``regs.txt`` as the generator
writes it, and ``tiers 4`` in ``meta.txt``, so the bench of a one-tier
build refuses them before reset. The checks differ from the single-beam bench as follows:

* beat 0 bits 62:61 give the tier of the best member, which must be below
  the largest ``PLAN_TIERS`` of the case, and the lowest position of a
  record must not lie above its highest;
* where every plan of the case has the same ``DM0`` in every tier, the best
  member's position ``2^k (DM0_k + d) - DM0_0`` must lie within the record's
  range, and records of one spectrum counter must leave in ascending
  position and then tier (storm records aside);
* after a reset in mid-case the bench also expects ``BUILD`` [15:14] = 3,
  ``PLAN_TIERS`` at 1, ``PLAN_REGION_0`` at 2,048 and every other word of
  the tier block at zero;
* the register tests expect the tier count in ``BUILD`` and take 0x840 in
  place of 0x800 as an address outside the map.

Three checks need only the records, the trigger pulses and the input, so
they can run before the model follows a case. They are on by default in the
tiered bench.

* ``CL_TRIGGERS`` must equal the pulses seen and ``CL_RECORDS`` the records
  seen.
* Each cluster gives one pulse. The pulses must equal the records without
  ``STORM``, plus ``CL_QUEUE_DROP`` and ``CL_FIFO_DROP``, less at most the
  storm records that were dropped.
* Each pulse must come within ``W + 8`` periods of its tier. For every
  record without ``STORM`` the bench finds the tier the cluster waits on,
  from the record's tier and highest position, and the last input spectrum
  that the batch of that tier can end with. The record gives only the
  counter of its best member, so the batch is taken to end as late as it
  can, ``4 x 2^k x DECIM - 1`` spectra later. The bound is therefore looser
  than the target by up to that many spectra. A spectrum that never arrived
  is allowed one period and ``FE_TIMEOUT`` past the last one that did.
  Pulses carry no cluster, so the n-th pulse must come by the n-th earliest
  of these cycles.

Where the bundle has ``record_bounds.txt``, as every single-beam and tiered
bundle of the generator has, the bench also judges each pulse against the exact bound. It takes the
cycle in which spectrum ``ORD`` of each record's line ended in the bench and
adds ``BOUND``, and the n-th pulse must come by the n-th earliest of these
cycles. The model gives ``W``, ``DECIM`` and the tier from the plan and the
cluster as they were at the firing, so this check does not widen its bound
for a plan switch, and it also runs where the source numbering restarts.
Its deadlines are those of ``triggers.txt``, counted from the last spectrum
of the batch instead of the spectrum before the model's firing, so a
hold-up of the input between the two moves them as it moves the input. It
prints the pulses judged under each tier's bound and the least margin in
cycles. A line that cannot be parsed, a file that does not have one line
per record, or an ``ORD`` that never ended in the bench fails the case.

The plan fields of these checks are taken over every APPLY of the case: the
largest ``W``, ``DMWIN``, ``DECIM`` and ``PLAN_TIERS`` and the lowest
position of each tier, so a plan switch can only loosen the bound. The
latency check is off where the source numbering restarts, and the counter
checks are off in a case that clears the counters or is reset inside its
input.

We ran the three checks with ``+CLUSTER_CHECKS=1`` over the 148 single-beam
case rows of ``dv/tests/tests.txt`` (both variants, seed 1, released RTL).
All passed except ``top_back_to_back``, whose bursts come at ten times the
nominal rate. Its sweeps fall behind the input, and the target states its
bound for input at the nominal rate, so the model gives that case a slack of
its own. Its tiered row runs with ``+CLUSTER_CHECKS=0``. In the single-beam
list the rows ``top_pause_trig``, ``top_timeout_max``,
``top_pkt_pause_trig``, ``top_pkt_timeout_max`` and
``top_pkt_timeout_max8`` turn the checks on, because their cases test the
trigger bound.

``make test TIERS=4 TEST=top_random SEED=n`` draws a tiered case from seed
``n`` with ``dv/tests/random_tiers.py``: two to four planned tiers of 16
rows (32 in tier 0 in some draws), one of four region layouts, ``DM0`` of
each tier continuing the tier below, ``DECIM`` from 1 to 4, a largest
``COEF`` between 15% and 60% of the tightest tier's limit, ``W`` from 1 to 8
and ``DMWIN`` from 1 to 6, two to six pulses in random tiers after every
tier's blanking, and in some draws a sink stall, a counter jump, an outage or
a flood. A draw longer than 7,000 spectra takes a lower ``DECIM`` and then
shorter delays. Some draws then switch to another tier count whose rows and
delays fit, with one to three pulses after its blanking. The switch is drawn
last, so the rest of a seed's case is kept.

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
   * - plan limits (``+TEST=plan_limits``)
     - ``MAX_DELAY`` from a refused plan, of a zero ``DM0 + NDM`` and
       saturated past 16 bits (65,535, 65,536, 65,550 and the largest
       ``COEF``, ``DM0`` and ``NDM``), each ``RATE`` refusal and its
       neighbours, ``NDM`` above the build in the high bits of its field,
       ``SPAN_MAX`` one below ``W`` 255, ``CTRL`` without ``wstrb[0]``, then
       a plan at the top of every range with a delay of 2,040 at ``NDM_MAX``
       and one at the bottom with ``DM0`` 65,520. While the first is busy,
       ``COEF`` is read during validation, writes above ``NCHAN`` are
       refused and front-end, ``IRQ_ENABLE`` and ``CNT_CLEAR`` writes are
       taken. Every ``COEF`` word is read and ``PLAN_APPLIED`` cleared back
       to back while each plan switches, and ``o_irq`` must be seen high.
   * - COEF write at reset (``+TEST=coef_reset``)
     - reset falling 0 to 3 cycles after both beats of a ``COEF`` write,
       for one cycle at offset 0: the word lands and no response comes.
       Then a reset in the middle of a validation: reset values, and the
       next APPLY validated from them
   * - register access (``+TEST=rw_race``)
     - a read and a write of two ``COEF`` words, ``MASK[0]``, ``PLAN_DM0``
       and ``FE_TIMEOUT`` offered 3 cycles apart to 3 cycles apart, with
       the write beats together or 2 cycles apart: the old value when AR is
       taken no later than the last write beat, else the new one. Then every
       strobe pattern on two ``COEF`` words and three plan registers, a W1C
       without its strobe, ``o_irq`` following ``IRQ_ENABLE`` over a pending
       bit, the two low address bits set, ``rvalid`` 3 and
       ``bvalid`` 2 cycles after their requests while the other response
       waits, and a second write held off until the first response is taken

The testbench runs under the simulator and under Verilator 5.052, which
measures coverage. From the ports the same-cycle rule of a counter clear can
only be seen as a fixed offset between the clear and the read, so a clear
that wins over the increment is not caught at the top level.

Top-level tests of the stream variant
-------------------------------------

Every case runs at the test build (32 channels, 64 trials) with the watchdog
on unless stated, and test ``top_<case>`` replays case ``<case>``. A case
whose name starts with ``top_`` is replayed by the row of that name. The
testbench compares records, trigger count and bounds, and the final counters
of each bundle.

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
   * - ``fill_counter``
     - DECIM 4 with a lost spectrum at the start of a pulse's decimation
       group at each phase, so a record's counter comes from a gap fill
   * - ``outage_shadow_plan``
     - shadow ``W`` and ``DECIM`` rewritten while a plan with ``W`` 1 is
       active, then an outage of 12: the watchdog stops after the 9 fills of
       the plan in force, and 3 gap fills follow
   * - ``stalled_spectrum``
     - a spectrum stopped for 1,000 cycles before its last beat: three
       fills at their deadlines, then that spectrum and the two queued
       behind it dropped as late
   * - ``count_wrap``
     - the spectrum counter crossing 2^48 with a swap, a gap fill, a
       duplicate and a pulse across the wrap
   * - ``dm0_high``
     - ``DM0`` 65,472, so ``DM0 + NDM - 1`` is 65,535
   * - ``wrap_deep_decim8``
     - the deepest accepted delay at ``DECIM`` 8, pulses at trials 0 and 63
       in one batch and across the delay-line wrap
   * - ``cluster_w0``, ``cluster_wmax``, ``span_min``, ``dmwin_max``
     - ``W`` 0, ``W`` 255 with ``SPAN_MAX`` equal to it (a merged cluster
       closed by ``SPAN_MAX``), ``SPAN_MAX`` and ``W`` of 1, ``DMWIN``
       1,023
   * - ``storm_zero``, ``storm_stall``, ``storm_plan``
     - ``STORM_HITS`` 0 with ``STORM_BATCHES`` 1, a storm that starts and
       ends while the sink is stalled past FIFO overflow, a plan with new
       storm limits applied during a storm, with the interrupt status read
   * - ``decim_plans``, ``decim_all``, ``ndm_plans``, ``mask_plans``
     - plans applied mid-stream at ``DECIM`` 1, 8, 3, 3 and 1, at every
       ``DECIM`` from 1 to 8 in turn, with ``NDM`` and ``DM0`` changed, and
       with every channel and then half masked
   * - ``sk_plans``
     - CW in 8 channels while plans change the SK block in mid-block (M 64,
       256, 16, SK off, 64)
   * - ``storm_edge_start``, ``storm_edge_end``
     - a batch with exactly ``STORM_HITS`` hits, which is not stormy, in the
       lead-in and at the end of a storm (the counts hold at run seed 1)
   * - ``plan_resync``
     - a source restart two spectra after a plan change and another while
       a plan is pending
   * - ``resync_run_max``
     - ``RESYNC_RUN`` 15: two strays, then a restart taken on the sixteenth
       spectrum of its numbering
   * - ``gap_clamp``, ``fe_retune``
     - ``GAP_FILL_MAX`` 15 acting as 8 and ``RESYNC_RUN`` 0 as 1, front-end
       settings changed under traffic
   * - ``fe_retune_live``
     - ``FE_TIMEOUT`` cut below the time already waited, then raised, and
       ``FE_PERIOD`` raised, each while a watchdog deadline runs: the
       deadlines already set hold (one gap fill, two timeout fills, two late)
   * - ``watchdog_limit``
     - outages that reach the watchdog's fill limit exactly and exceed it by
       one, without a plan (``GAP_FILL_MAX``) and with one
       (``DECIM x (W + 8)``)
   * - ``deadline_tie``, ``deadline_miss``, ``deadline_straddle``
     - every spectrum ends in the cycle of its watchdog deadline (no fill),
       or one cycle after it (a fill, then the spectrum late), and spectra
       with idle cycles between their beats that start before the deadline
       and end after it
   * - ``long_spectra``
     - long spectra of 8 to 2,048 beats, each dropped whole (watchdog off)
   * - ``snr_saturate``
     - ``NORM_GAIN`` 0.3 and ``SNR_FLOOR`` 1: a bright width-16 pulse
       saturates S/N at 255.996 in many members, so the best member is
       decided by time and DM
   * - ``skflag_status``
     - ``SKFLAG`` read in the middle of SK blocks while CW in 8 channels is
       flagged, against the model
   * - ``dead_status``
     - ``DEAD``, ``STATUS.BLANK`` and the interrupt status read while two
       channels go dead, each ``DEAD`` read 45 slots or more from the marks
       the model gives at run seeds 1 to 20
   * - ``top_pause_trig``
     - ``DECIM`` 1 with ``FE_TIMEOUT`` equal to ``FE_PERIOD`` (400): the
       source pauses right after the batch of a pulse whose cluster waits
       two more batches (``W`` 5) and resumes with its own counters between
       the fills. These late spectra restart nothing while the cluster
       waits, so the fills keep the nominal pace and the trigger meets
       ``W + 8``. A second pause of 1,600 cycles keeps the input clear of
       the firing sweep, and the late spectra after it restart the watchdog
       until the source reaches ``N``
   * - ``top_timeout_max``
     - ``FE_TIMEOUT`` at its limit of ``(DECIM + 1) x FE_PERIOD`` (800 at
       ``DECIM`` 1) and one spectrum missing in the batch of each of three
       pulses. Twice the source comes back 600 cycles late, so the watchdog
       fills the spectrum at its deadline, and once the next spectrum comes
       on time and gap-fills it. Every trigger within ``W + 8`` of the
       nominal end of its batch
   * - ``random:1`` to ``random:4``
     - constrained-random cases, below

Other rows replay a case with bench options:

* ``top_regs``: the register tests;
* ``top_pulse_backpressure`` and ``top_storm_backpressure``:
  ``pulse_widths`` and ``storm`` with the sink ready in 40% and 50% of
  cycles and AXI4-Lite waits of up to 3 and 2 cycles;
* ``top_reset_mid_case``, ``top_outage_reset`` and ``top_cw_sk_reset``:
  ``plan_midstream``, ``outage_20`` and ``cw_sk`` with a reset in mid-case;
* ``top_cluster_w0_backpressure``: ``cluster_w0`` (63 records) with the
  sink ready in 30% of cycles and AXI4-Lite waits of up to 3 cycles, also
  in the packet variant;
* ``top_reset_one_cycle``: ``plan_midstream`` with a reset of one cycle;
* ``top_reset_pending``: ``plan_midstream`` with a reset about 800 cycles
  after the APPLY of its plan change, while that plan is pending;
* ``top_sink_stall_reset``: ``sink_stall`` with a reset while the sink is
  stalled and records are held;
* ``top_plan_limits``, ``top_coef_reset`` and ``top_rw_race``: the register
  tests above that run on their own.

The stream watchdog's restart rule is also driven in the unit testbench of
the stream front end (``dv/unit/srx``), phase ``pending restart``. Every beam
stops for ten periods while its source sends a duplicate, two late and two
stray spectra. Beams 0 and 2 have ``i_trig_pending`` high through the
outage, and beams 0 and 1 get one accepted spectrum in it. The bench
compares the cycle of every timeout fill with its reference and expects the
outage fills of beam 2 to keep ``FE_PERIOD`` spacing, those of beam 0 to
move only for the accepted spectrum, and those of beams 1 and 3 to follow
the dropped spectra.

Seeds
~~~~~

``make test SEED=n`` (1 by default) gives one run seed to every random
element of the run:

* the simulator and the random start state, of the DUT under the simulator
  and of the whole top-level build under Verilator;
* the testbench (``+SEED``), which draws the source gaps, the sink
  backpressure and the AXI4-Lite response waits from it;
* the case generator. A directed case keeps its own ``seed`` while the run
  seed is 1. Any other run seed is mixed into it (a NumPy ``SeedSequence`` of
  both), which changes the noise, the beat filler and the model's start
  state;
* the choice of the constrained-random case for ``TEST=top_random``.

Every log starts with the run seed, and the generator prints the case seed
and the noise seed it used. The model predicts the outcome for any seed, so
every directed case must pass at every seed.

Constrained-random cases
~~~~~~~~~~~~~~~~~~~~~~~~

``igz_model.randcase`` draws a whole case description from one seed and hands
it to the generator, which keeps it in the bundle as ``case.json``. The rows
``top_random_s1`` to ``top_random_s4`` draw from seeds 1 to 4, and
``make test TEST=top_random SEED=n`` draws from ``n`` and runs with run seed
``n``. A seed that fails stays in the list as a known issue until it is fixed.
These cases run in the stream variant only, because they draw short and long
spectra, which have no packet form. The packet variant draws cases of its own
(see *Packet random cases*).

.. list-table::
   :header-rows: 1

   * - part
     - drawn
   * - plans
     - a legal first plan (``DECIM`` 1 to 8, ``NDM`` 16 to 64, ``DM0`` up to
       40, ``NORM_SHIFT`` 3 to 10, SK on or off with M of 16 to 256, zero-DM,
       impulse blanking, threshold 6.5 to 12, ``W`` and ``DMWIN`` 1 to 16,
       storm settings, up to four masked channels), and one change of two to
       eight fields mid-stream, with a new ``DECIM`` half the time
   * - input
     - ``450 + 80 DECIM`` slots of 350 to 600 cycles, two to seven errors
       (short, long, duplicate, swap, stray, counter skip, at most one skip
       beyond ``GAP_FILL_MAX``), up to two outages shorter than the
       watchdog's fill limit, gaps, idle cycles inside spectra, jitter, and a
       burst only with the watchdog off. The watchdog is turned off after
       the last spectrum, because after the input ends it may run on for an
       unfired cluster, which the model sees fire up to a sweep earlier than
       the RTL.
   * - sky
     - three to eight pulses at ideal S/N 12 to 45 outside the blanked
       stretches, CW and impulses in some cases, a dead channel in some
   * - registers
     - reads of the plan, ``MASK``, front-end, ``COEF``, ``ID`` and ``BUILD``
       registers under traffic, writes of ``FE_DST_IP`` and ``IRQ_ENABLE``,
       and two quiet points that read every predicted counter and ``STATUS``,
       with a counter clear at one of them in two cases out of three
   * - testbench
     - sink ready 30 to 100%, AXI4-Lite waits of up to 3 cycles, source gaps
       in half the cases, and a reset of 1 to 20 cycles in the first half of
       the input

A counter read or clear is compared with the model only where the model's
data order and the RTL's cycle order agree. The case leaves a gap ahead of
the slot of each quiet point, and its accesses begin with enough reads, at
four cycles or more each, to outlast a sweep and the pipeline behind it
(``35 + 16 NDM + 700`` cycles). ``FE_TIMEOUT`` is set above the longest such
gap, so the watchdog makes no fill in it. The plan change gets a gap of its
own because its writes may take longer than one period. ``trigger_slack``
adds the gaps, the outages and two timeouts to every trigger bound, because
the latency requirement assumes input at the nominal rate.

Packet random cases
~~~~~~~~~~~~~~~~~~~

``igz_model.randcase`` also draws cases for the packet variant. Their plans,
sky, register reads and testbench settings are drawn as in the stream cases,
and they have as many slots, so a case simulates about as many cycles. The
rows ``top_pkt_random_s1`` to ``top_pkt_random_s4`` draw from seeds 1 to 4,
and ``make test VARIANT=pkt TEST=top_random SEED=n`` draws from ``n`` and runs
it as test ``top_pkt_random``. Each case has four to ten of the faults below,
30 slots or more apart:

* a single loss, two adjacent losses, a swap, a displacement of 2 to 7
  (within the window) or of 8 to 12 (beyond it), or a duplicate;
* an injected frame that is dropped under one or two drop causes, or a valid
  one whose number lies far below, just below, just above, one slide above or
  far above the slot's own;
* the slot's own frame dropped under one or two causes, which the window sees
  as a loss;
* a counter skip that the window or a slide absorbs, or a single stray far
  above or below.

Two to eight more dropped frames are injected between the other frames. The
drop causes are a MAC error, a runt, a frame over 1,518 bytes, the EtherType,
the IPv4 version or options, a fragment, the header checksum, the protocol,
the destination address or port, the IPv4 or UDP length or a cut frame, and
the payload header. A case may also have one large jump or source restart
after the blanking of the plan change, idle gaps (shorter than the hold
timeout when it is on), a burst of 3 to 8 frames, a reset within the first 25
slots that may cut a frame on any beat boundary, ignored fields varied on a
few frames, and random ``tkeep`` and ``tuser`` on the beats before the last.
The hold timeout is on in four cases out of five. ``FE_TIMEOUT`` is then 0 to
9 whole periods plus a phase that falls between the arrivals of the slot grid,
so short timeouts turn reordering into loss and long ones leave it to the
window.

Two rules keep the model's data order and the RTL's cycle order in step. The
plan change writes its registers over the 12 slots before the change and
leaves only ``APPLY`` in the change slot, so no frame waits for register
traffic. Every hold-timeout deadline of the model, with or without a fill,
must lie at least 100 cycles from the last beat of every valid frame. A draw
that breaks this rule is replaced by a new draw from the same seed, up to 20
times, and the log names the draw that was kept. So is a draw that comes
within four slots of ``PKT_FULL``, has a trigger miss its bound, or in which
the watchdog reaches its fill limit before the last frame, because only an
unfired cluster then decides whether it goes on, or that the restart rule
refuses (both in *Reference model*). The source gaps of the testbench are left
off, because arrivals that the model does not see would move against the
deadlines. No counter is read in mid-case. The records, the trigger count and
bounds, the register reads under traffic and the final counters are checked,
and the testbench reset in mid-case replays the whole case as in the stream
cases.

After the draws above, a case with the hold timeout on gets up to two pauses
of the source longer than ``FE_TIMEOUT`` with the numbering kept, and any case
may get one packet sent 2 to ``7 + GAP_FILL_MAX`` positions early, which is
held or slides the window. A pause makes 1 to 16 timeout fills, never more
than the watchdog's limit, and ends between two of their deadlines, 140
cycles or more (plus three times the jitter) from either. These draws come
last, so the earlier draws of a seed are kept. The cases of seeds 2, 3 and 4
gained such faults when they were added. With them, seeds 1 to 40 were run
once each as ``make test VARIANT=pkt TEST=top_random SEED=n`` runs it, on
the RTL and model of the late-packet restart, and all 40 passed with their
first draw. They held 25 pauses and 12 early packets.

We ran seeds 1 to 300 once, each as ``make test VARIANT=pkt TEST=top_random
SEED=n`` runs it, and all 300 passed. The first draw was kept for 263 seeds,
the second for 33 and the third for 4. Every drop cause, a resynchronization,
a hold-timeout fill and a slide occurred in 98 cases or more. No record was
expected in 107 cases, so records were compared in the other 193. An
earlier version of the generator failed seed 33 with two extra timeout fills,
in a case whose watchdog reached its fill limit mid-case. That was a fault of
the generator and led to the last redraw rule above.

Top-level tests of the packet variant
-------------------------------------

The packet variant replays the cases below through the frame source. Every
case runs at the test build with the hold timeout on unless stated, and test
``top_pkt_<case>`` replays case ``<case>``. A case whose name starts with
``top_pkt_`` is replayed by the row of that name.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - ``pkt_frame_checks``
     - each drop cause once and each neighbouring pair of causes, every
       injected frame carrying the number expected next, then valid frames
       with DF, trailing bytes, every last-beat ``tkeep`` length, 1,518
       bytes, high sequence bits and unchecked fields varied
   * - ``pkt_reorder_window``
     - displacements of 1, 3 and 7 reordered, 8 slides the window with one
       fill and leaves a stray, a duplicate of a sent and of a held packet
       (``FE_TIMEOUT`` of 9.5 periods)
   * - ``pkt_loss_decim1``
     - one loss and two adjacent losses at the end of a pulse's last batch at
       ``DECIM`` 1, trigger within ``W + 8`` of the nominal arrival
   * - ``pkt_displace_decim1``
     - displacement 2 reordered and 3 filled by the hold timeout and then
       late, at the end of a pulse's last batch, same bound
   * - ``pkt_displace_decim8``
     - displacement 7 reordered across the whole window and 8 sliding it, at
       ``DECIM`` 8
   * - ``pkt_restart``
     - single strays far above and far below, a restart from 0 that
       resynchronizes once ``E`` of the old numbering is overdue
   * - ``pkt_outage_resync``
     - an outage of 60 packets that stops the hold timeout at its fill
       limit, then the source 1,000,000 numbers ahead: resynchronized on its
       second packet
   * - ``pkt_swap_deadline``
     - packets 11 and 12 swapped at ``FE_TIMEOUT`` 100: one fill for 11 and
       11 late, then 387 packets in order with no fill or late packet, as the
       deadlines follow the arrivals of ``E`` and not the early send of 12
   * - ``pkt_slide_drain``
     - a burst holds 22 and 24 behind a lost 21, then 31 slides the window
       and sends 24 behind the leaving 23: the fill of 25 comes one
       ``FE_PERIOD + FE_TIMEOUT`` after the slide, so 33, late behind a lost
       32, is held and slides nothing
   * - ``pkt_fe_retune_live``
     - ``FE_TIMEOUT`` cut below the time already waited, then raised, and
       ``FE_PERIOD`` raised, each while a hold deadline runs: the deadlines
       already set hold (packet 100 taken, 151 and 201 filled and late),
       and a period owed for a held packet takes the ``FE_PERIOD`` written
       before it starts (packet 302 taken)
   * - ``pkt_slow_source``
     - a source period of 404 cycles against ``FE_PERIOD`` 400 for 400
       packets: no timeout fill and no late packet while the source runs
   * - ``pkt_pause_2t``, ``pkt_pause_5t``, ``pkt_pause_20t``
     - the source pauses for 2, 5 and 20 times ``FE_TIMEOUT`` (180, and 160
       for the pause of 5, under ``FE_PERIOD`` 400) and resumes with its numbering unchanged: only the
       1, 2 and 9 numbers filled by their deadlines are lost, they come back
       late and restart the deadline, and the next number is taken. The 9
       of the longest pause reach past ``E - 8``. A pulse before the pause
       and two after it are found, and the loss counters are those of
       ``expect_counters``.
   * - ``pkt_early_slide``
     - packets 8 and 10 places early slide the window at ``FE_TIMEOUT`` 180
       under ``FE_PERIOD`` 400: the 1 and 3 numbers filled by the slides
       come late and restart the deadline, and no timeout fill follows
   * - ``top_pkt_stale_source``
     - at the settings of ``pkt_early_slide``, the source stops and sends one
       stale copy a period, four of the last number sent as data, then
       twelve of the first number filled, then a new numbering. A copy of a
       number sent as data restarts nothing, the first copy of the filled
       number restarts the deadline once (``M`` 4) and later copies do not,
       so the watchdog stops at its fill limit of 12 and the new numbering
       resynchronizes on its second packet
   * - ``top_pkt_dup_before_deadline``
     - at the same settings, two numbers lost, each replaced by a copy of
       the number before it, which was sent as data, ending 8 and 40 cycles
       before the lost number's deadline. The copies restart nothing
       (``M`` 0), so each fill is made at its deadline and the next packet is
       taken on time
   * - ``top_pkt_resume_loss``
     - at the same settings, a pause of 780 cycles beyond the period, after
       which the source resumes with its numbering and loses its second
       packet. The first, late, restarts the deadline with ``M`` 2, so the
       number after the lost one is filled before it arrives and comes late
       too, the extra fill of ``pkt_restart_one_period`` in
       ``dv/tests/known_issues.txt``
   * - ``top_pkt_pause_trig``
     - the packet form of ``top_pause_trig``. The late packets restart
       nothing while the cluster waits, and after the second pause each
       restarts the deadline once and puts it back in step
   * - ``top_pkt_timeout_max``
     - ``FE_TIMEOUT`` at its limit at ``DECIM`` 1, as in
       ``top_timeout_max``, with the last packet of a pulse's batch held
       (displaced by 2 and ending in the cycle of its deadline) in two
       batches and lost in two others. Every trigger within ``W + 8`` of the
       nominal end of its batch
   * - ``top_pkt_timeout_max8``
     - ``FE_TIMEOUT`` at its limit at ``DECIM`` 8 (1,080 with a period of
       120). In the batches of three pulses a packet displaced by 7 across
       the whole window is held, a lost packet is gap-filled by a slide,
       and a lost packet is filled at its deadline while the packets behind
       it, sent 240 cycles late, are held
   * - ``pkt_resync_count``
     - hold timeout off: a run of two does not complete ``RESYNC_RUN`` 3, a
       restart does by its count alone
   * - ``pkt_stale_pair``
     - two stale packets in a row far below ``E`` and a pair far above while
       live traffic flows: strays, no resynchronization, no blanking
   * - ``pkt_first_lost``
     - the first packets after reset lost or bad, no fill for them, an older
       number late and one stray
   * - ``pkt_back_to_back``
     - bursts of nine frames with no idle cycle, no ``PKT_FULL``, S/N
       bit-exact
   * - ``pkt_reset_mid_frame``
     - reset after three beats of a frame, the tail parsed as a frame from
       the first cycle after reset (``PKT_ETHERTYPE``), hold timeout off
   * - ``pkt_first_cycle``
     - a valid frame offered in the first cycle after reset is taken one
       cycle later and sets ``E``, hold timeout off
   * - ``pkt_full``
     - 40 frames with no idle cycle and no plan: ``PKT_FULL`` between 4 and
       24, every number sent once (``NORM_IDLE_DROP`` exact)
   * - ``pkt_count_wrap``
     - sequence numbers crossing 2^48, a displacement of 4 held across the
       wrap
   * - ``pkt_resync_held``
     - hold timeout off, ``RESYNC_RUN`` 2: a restart completes while three
       packets wait behind a lost one, which is filled before them
   * - ``pkt_dst_change``
     - ``FE_DST_PORT`` and ``FE_DST_IP`` changed under traffic with the hold
       timeout off: 6 and then 11 frames dropped as ``PKT_DST``, the window
       slides over both gaps
   * - ``pkt_null_keep``
     - frames that end in a beat with no ``tkeep`` bit set (fault
       ``null_last``), so every earlier beat counts eight bytes: valid at
       90, 96 and 1,512 bytes, dropped at 56, 64, 88 and 1,520 bytes and
       under a bad checksum and a MAC error
   * - ``pkt_jumbo``
     - frames of 1,519 bytes to 128 KiB whose length modulo a power of two
       is that of a valid frame, each carrying the number expected next:
       ``PKT_LENGTH`` for every one
   * - ``pkt_reset_one_frame``
     - as ``pkt_reset_mid_frame`` with a reset of one cycle

The stale-source, duplicate and resume cases read ``FE_TIMEOUT_FILL``, and
some of them ``FE_LATE``, ``FE_STRAY`` and ``FE_RESYNC``, partway through
the case, so the counts show when each fill was made and not only how many
there were. Each read comes one frame after the frame whose outcome it
shows.

The stream cases without short or long spectra also run in this variant,
as ``top_pkt_all_masked`` and so on, except ``back_to_back``,
``sk_boundary_burst`` and ``gapped_bursty``, whose bursts run ahead of the
search far enough to use up the slots, ``arrival_restart``, which tests a
rule of the stream watchdog, ``stalled_spectrum``, whose stall inside a
spectrum has no frame form, ``count_wrap``, ``long_spectra`` and the
three ``deadline_*`` cases, and ``top_pause_trig`` and ``top_timeout_max``,
which have packet cases of their own. More rows run packet cases with bench
options:

* ``top_pkt_regs``: the register tests on the packet top;
* ``top_pkt_backpressure``: ``pkt_reorder_window`` with the sink ready in
  40% of cycles and AXI4-Lite waits of up to 3 cycles;
* ``top_pkt_reset_mid_case``: ``pkt_loss_decim1`` with a reset in mid-case
  and the sink ready in 60% of cycles;
* ``top_pkt_reset_one_cycle``: ``pkt_loss_decim1`` with a reset of one
  cycle, and ``top_pkt_sink_stall_reset`` and ``top_pkt_reset_pending`` as
  in the stream variant;
* ``top_pkt_plan_limits``, ``top_pkt_coef_reset`` and ``top_pkt_rw_race``.

The packet-rate bench (``tb_pkt_rate`` in ``dv/tests/targets``) sends valid
frames in order, evenly spaced, with the plan of the in-step bench at
``NDM`` 16 and ``DECIM`` 1, and expects every frame accepted with no
``PKT_FULL`` drop and no fill. ``pkt_rate_bound`` sends 400 frames one every
276 cycles at the full build and ``pkt_rate_bound_long`` 10,000 at that
spacing, and ``pkt_rate_bound_test`` sends 400 one every 37 cycles at the
test build (``tb_pkt_rate_test``). The last two are known issues: 276
cycles lies under the rate of *Packet input*, which the first two rows
showed to be stated too fast before it was corrected, and at the test build
the sweeps do not keep up with 37 cycles. ``pkt_rate_spec``,
``pkt_rate_spec_m256`` and ``pkt_rate_spec_decim8`` send 10,000 frames at
that rate, rounded up, at the full build with ``DECIM`` 1 and ``SK_LOG2M``
4 (320 cycles), ``DECIM`` 1 and ``SK_LOG2M`` 8 (290) and ``DECIM`` 8 and
``SK_LOG2M`` 4 (292).

The parser and the reorder window also have unit testbenches (``prx_parse``
and ``prx_win``, and ``prx_beams`` at four beams), which *Front end and
normalization* describes in its section *Verification*, together with
their phases for the restart rules.

Four-beam top-level tests
-------------------------

Every case of ``dv/tests/tests4.txt`` runs at the test4 build (32 channels,
128 trials, 32 per beam) with a pulse of its own in every active beam. Row
``fb_<case>`` replays case ``fb_<case>`` on the stream top and
``fb_pkt_<case>`` on the packet top, except the packet-only cases, whose
names already start with ``fb_pkt_``. A beam named as faulty is left out of
the comparison only where the case lists it in ``unchecked_beams``.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - ``interleave_fixed``, ``order_random``, ``phase_random``
     - beams in fixed order and phase, in a random order in every round, and
       at random fixed phases, records and triggers bit-exact in every beam
   * - ``jump_decim1``, ``jump_decim8``
     - a jump of ``GAP_FILL_MAX`` in beam 1 at DECIM 1 and 8, no fill or
       drop in the clean beams (FB-1)
   * - ``outage``, ``resync``, ``storm``
     - an outage of 20 spectra in beam 2, a restart from 0 in beam 3, a
       storm in beam 2, the other beams bit-exact, the faulty beam in
       ``STATUS`` and ``IRQ_BEAM``
   * - ``step3``, ``jumps8``
     - a source stepping by 3 in beam 1 and four jumps of 8 in beam 2, the
       faulty beam unchecked, the others bit-exact within ``W + 8`` (FB-3)
   * - ``stop_restart``
     - beams 1 to 3 stop and restart while beam 0's pulses give equal S/N at
       neighbouring trials (``max_delay`` 12), records bit-exact (FB-4)
   * - ``plan_switch``
     - DECIM 1 to 2 with beams at three batch phases and beam 3 idle
   * - ``pkt_step_switch``
     - a source stepping by 3 in beam 3, within the rate the search keeps up
       with, whose batch boundary takes a switch from ``DECIM`` 3 to 8 while
       beams 0 to 2 are inside a batch, every beam checked and bit-exact
   * - ``sink_stall_flood``
     - the sink stalled past overflow while beam 0 floods just under its
       storm limit, each beam's records kept or dropped as the model gives
       (FB-5)
   * - ``pkt_held_decim1``, ``pkt_held_decim8``
     - a pulse in beam 0 behind a held packet with all four beams in phase,
       so four sweeps queue, trigger within ``W + 8`` (FB-6)
   * - ``pkt_timeout_max``
     - ``FE_TIMEOUT`` at the one-beam limit at ``DECIM`` 1 (1,640 with a
       period of 820), with beam 0's pulse batches ending in a held and in a
       lost packet as in ``top_pkt_timeout_max``, and beams 1 to 3 phased so
       that three sweeps queue ahead of beam 0's late batch. Beam 0's
       triggers within ``W + 8`` of the nominal end of the batch
   * - ``rate_decim1``, ``rate_decim6``, ``rate_decim8``
     - the fastest input rate of four beams at each DECIM, no spectrum lost
       (FB-2)
   * - ``pkt_reorder_beyond``, ``pkt_beam_id``
     - displacements of 8 and 12 in beam 1, and payload beam ids 4, 7 and 255
       counted in ``PKT_BEAM``
   * - ``pkt_pause2``, ``pkt_pause5``, ``pkt_pause20``
     - a pause of 2, 5 and 20 times ``FE_TIMEOUT`` (840 cycles, period 1,200)
       in beam 0, 3 and 2, numbering kept, while the other beams carry
       pulses: 1, 3 and 12 timeout fills and as many late packets, the
       pause of 20 stopping at the fill limit and its first four late
       packets dropped by the reach of ``E - R``
   * - ``pkt_pause_two_beams``
     - pauses of 20 and 5 times ``FE_TIMEOUT`` in beams 1 and 3 at once
   * - ``pkt_early_slide``
     - with ``FE_TIMEOUT`` under ``FE_PERIOD``, a packet of beam 1 sent ten
       positions early slides the window (3 gap fills, 3 late packets), and
       one sent three positions early is held (1 timeout fill, 1 late)
   * - ``pkt_stale_source``, ``pkt_dup_before_deadline``
     - ``top_pkt_stale_source`` in beam 3 and ``top_pkt_dup_before_deadline``
       in beam 1, at the settings of the pause cases, with their counter
       reads on the beam's own counters. In the first, the clusters of
       beams 1 and 2 wait to fire while beam 3 restarts and while it reaches
       its fill limit, which changes nothing for beam 3
   * - ``dead_beam``
     - a channel dead in beam 1 only, ``DEAD`` read through ``BEAM_SEL``
   * - ``rfi_one_beam``
     - CW flagged by SK in beam 1 and impulses blanked in beam 2 with
       zero-DM subtraction on, ``SKFLAG`` of beams 1 and 0 through
       ``BEAM_SEL``
   * - ``sk_plan_switch``
     - two plan switches taken by beam 1, whose batch start follows beam
       0's block-end spectrum with no idle cycle at the input, the first
       moving ``SK_HI`` and the second ``SK_LOG2M`` from 4 to 8, so a test
       of that block under the new plan gives wrong ``RFI_SK_FLAG`` and
       ``SKFLAG`` (SK-1)
   * - ``sk_bunched``
     - the next spectrum of a beam right behind its own block end, with the
       other beams packed behind it: the block ends of beams 0 and 1 sent a
       period late just ahead of their next spectra, beam 2's followed at
       once by three gap fills (stream only, the packet window fills them at
       their deadlines) and beam 3's by an early spectrum, a second pulse in
       every beam after these, and ``SKFLAG`` of every beam in mid-block
       (SK-3)
   * - ``sk_resync_pending``
     - a resynchronized spectrum of beam 3 right behind beam 0's block end
       and of beam 2 right behind beam 1's, CW in every beam so that the
       clear shows in ``SKFLAG`` (SK-4)
   * - ``plan_refused``
     - ``NDM`` above 32 and a largest delay above 504 refused with their
       causes, the old plan running on
   * - ``bad_spectra``, ``count_wrap``, ``gapped_bursty``
     - short, long, duplicate and swapped spectra in two beams, numberings
       far apart with a 48-bit wrap in beam 2, gapped beats with a long gap
       and a burst

The pause, early-packet, stale-source, duplicate and largest-timeout cases
give every beam's ``FE_SPECTRA``, ``FE_LATE``, ``FE_TIMEOUT_FILL``,
``FE_GAP_FILL``, ``FE_STRAY``, ``FE_RESYNC`` and ``FE_SLOT_DROP`` as exact
ranges worked out from the interface's rules, so the model must agree with
them before the RTL is compared. The clean beams lose nothing, and every
beam's ``FE_TIMEOUT_FILL`` includes the ``DECIM x (W + 8)`` fills that
follow its last packet.

The rows ``fb_interleave_backpressure`` and ``fb_storm_backpressure`` add
sink and AXI4-Lite backpressure, ``fb_reset_mid_case`` and
``fb_reset_one_cycle`` a reset in mid-traffic followed by an access in the
first cycle after it, ``fb_random_s1`` to ``fb_random_s4`` the four-beam
draws of seeds 1 to 4, and ``fb_pkt_random_s25`` and ``fb_pkt_random_s32``
the packet draws of seeds 25 and 32 (see *Four-beam bench*).

Tiered top-level tests
----------------------

Every row of ``dv/tests/tests_tiers.txt`` runs on the testt build. The
``one_tier_`` rows replay 21 stream and 12 packet cases of the test build
with the reset tier block, one of each top with a reset in mid-case, the
register tests of both tops and the plan-limit tests, and expect the
released results bit for bit. ``one_tier_status_blank`` is a stream case of
the test build that is listed only here. It reads ``STATUS`` during and
after the warm-up of a one-tier plan and expects only tier 0's blanking bit
during it (TS-5). The ``tier_`` rows replay the cases below
on the stream top, and ``tier_pkt_`` rows the same cases on the packet top.
Except for ``tier_delay_limit``, ``tier_region_wrap`` and
``tier_region_fill``, the tiered cases use the example plan of
the interface specification scaled to testt (regions of 256, 256, 512 and
1,024 samples, 16 trials per tier, ``DM0`` of 0, 8, 12 and 14), so tier
boundaries sit at positions 16, 48 and 112. Records, triggers and counters
come from the model. The trigger checks of *Tiered bench* run on every row
except ``one_tier_back_to_back``.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - ``tier_pulse_each``
     - a pulse in every tier at ``DECIM`` 1, away from the boundaries
   * - ``tier_same_time``, ``tier_same_time_stall``
     - pulses in the four tiers within six samples of each other, with the
       sink free and stalled, records in ascending counter order (TS-1)
   * - ``tier_switch_414``
     - plans of 4, 1 and 4 tiers, with a tier-3 pulse that completes just
       before the first switch, one trigger and one record (TS-2)
   * - ``tier_boundary``
     - pulses at positions 16, 47 and 110, one trigger and one record each,
       within ``W + 8`` periods of the coarser tier (TS-3)
   * - ``tier_limits``
     - each tier at its delay limit and one sample over, rows over 64,
       regions over 2,048 and of 384 samples, ``PLAN_TIERS`` of 5 and 0, and
       a plan of three tiers whose fourth tier is left invalid, with
       ``STATUS`` and ``TIER_MAX_DELAY_k`` read after each (TS-4)
   * - ``tier_scrunch_faults``
     - a counter jump of 3, an outage of 2 and a jump of 1,000 that
       resynchronizes, each inside a tier-3 sample
   * - ``tier_storm``
     - a flood that starts and ends storms at a ``STORM_HITS`` of 32 (a
       16-trial sweep gives at most 64 hits per batch), with pulses of four
       tiers around it, storm records and ``CL_STORM_HITS`` from the model
   * - ``tier_decim8``
     - a pulse in every tier at ``DECIM`` 8
   * - ``tier_decim_change``, ``tier_decim2_4``, ``tier_decim6_7``
     - a pulse in every tier at ``DECIM`` 3, 2 and 6, then the plan applied
       again mid-stream at ``DECIM`` 5 (with ``W`` 3), 4 and 7 and a pulse in
       every tier after its blanking. The switch waits for a multiple of 32
       decimated samples, and the tier grids and trigger bounds follow each
       plan's ``DECIM``
   * - ``tier_cause_order``
     - refused plans that break the ``DECIM`` and ``TIERS`` rules together
       (``DECIM`` of 9, 0 and 15, the last with every later rule broken too)
       report ``DECIM``, and one that breaks ``TIERS`` and every later rule
       reports ``TIERS``
   * - ``tier_fill_flag``
     - a watchdog fill inside the tier-1 and tier-3 samples that hold the
       best members of two pulses, not in their last decimated sample. Both
       records carry ``FILL`` and the counter of the tier sample's last
       decimated sample, and a tier-2 record between them does not
   * - ``tier_status_blank``
     - ``STATUS`` [23:20] and ``BLANK`` through the warm-up of a four-tier
       plan, after a resynchronization and after a switch to the example
       plan, clearing one tier after another, with a tier-0 and a tier-3
       pulse ending together while only tier 3 is blanked
   * - ``tier_position_clip``
     - tiers off the continuation rule, tier 1 below tier 0 and tier 3 past
       8,191, with two pairs of pulses that end together and stay two
       clusters each, positions clipped to 0 and 8,191 and records in the
       order of the unclipped positions (also ``tier_pkt_position_clip``)
   * - ``tier_deep``
     - a largest ``COEF`` of 9.5, which puts tier 1 within 29 samples of its
       region and tier 3 at 276 samples (2,208 decimated), with a pulse at
       the deepest trial of each tier
   * - ``tier_latency_decim1``, ``tier_latency_decim8``
     - two pulses in every tier at ``DECIM`` 1 and 8, ending in the first
       and the last lane of a batch, placed so that the latency check meets
       the bound of each tier at least once
   * - ``tier_delay_limit``
     - all four tiers at their delay limit in one plan, with regions of 256
       samples, ``DM0`` of 233 in every tier and a largest ``COEF`` of 1.0,
       so each largest delay is 248. ``TIER_MAX_DELAY_k`` is read, and a
       pulse lies at the deepest trial of each tier
   * - ``tier_input_stop``
     - a tier-0 pulse, then an input stop of 200,000 cycles with the
       watchdog off. The trigger fires before the stop, and the record
       waits for the tier-3 batch that covers the pulse, so reads at the stop
       expect one trigger and no record and the record leaves once the input
       resumes
   * - ``tier_sink_overflow``
     - bright pulses in every tier with ``W`` 1 and ``DMWIN`` 0 while the
       sink is stalled past the candidate FIFO, with the dropped records,
       ``CL_FIFO_DROP`` and ``OVERFLOW`` exactly as the model gives them
       (``+STALL_EXACT=1``)
   * - ``tier_pkt_loss_reorder``
     - packet top only, a pulse in every tier with packets displaced by one
       and by two, a duplicate, and single and double losses near the pulses
   * - ``tier_drop_status_blank``
     - a four-tier plan switched to one tier while tiers 1 to 3 are still
       blanked, with ``STATUS`` read long after the warm-up of the one-tier
       plan (TS-5)
   * - ``tier_switch_424``
     - plans of 4, 2 and 4 tiers. The two-tier plan switches at sample 704
       while a tier-2 cluster waits, so the dropped tier fires and closes it
       at the next batch end (8 members where four tiers give 16). A tier-1
       cluster near position 48 waits only on tier 1 meanwhile
   * - ``tier_switch_add``
     - plans of 2 and then 4 tiers with ``W`` 8, switching at sample 704
       while a tier-1 cluster at position 46 waits. The added tier 2 starts
       searched up to 703, and the cluster waits on it and fires at 735
       instead of 711
   * - ``tier_region_wrap``
     - every tier at its delay limit in the example regions (248, 248, 504
       and 1,016 with a largest ``COEF`` of 1.0), so tier 3 reaches 8,128
       decimated samples and its region ends at the end of the delay line,
       with a pulse at each tier's deepest trial across its region wrap
   * - ``tier_region_fill``
     - two tiers of 1,024 samples and 32 trials, then three tiers of 512, 512
       and 1,024 samples, each filling the delay line and the rows with
       ``DM0`` on the continuation rule and invalid fields in the unplanned
       tiers. Between them, seven refused plans fail two causes each and
       report the first, and three tiers one region over are refused with
       ``REGION``. Writes to the read-only tier words, one while ``BUSY``,
       answer OKAY and change nothing
   * - ``tier_all_masked``
     - every channel masked with four tiers and a bright pulse in each: no
       hit, record or trigger, 12 watchdog fills after the input, and
       ``DD_SWEEPS`` of 1,129 (603, 301, 150 and 75 batches)
   * - ``tier_queue_burst``
     - short pulses at separate trials of tiers 0 to 2 with ``W`` 1 and
       ``DMWIN`` 0, closing many clusters within one tier-3 batch, some of
       them early on a full table. Their records wait for tier 3's searched
       time and the release queue drops 27 of 68, with three records carrying
       ``OVERFLOW`` (TS-7)
   * - ``tier_queue_span``
     - wide tier-3 pulses every 24 samples at one trial with ``W`` 4 and
       ``DMWIN`` 2, so a tier-3 cluster stays open for about 200 samples and
       holds the horizon while single pulses of tiers 0 to 2 close clusters
       behind it. The queue drops 9 of 31 records, the tier-3 record among
       them (TS-7)

The expected ``STATUS`` and ``TIER_MAX_DELAY_k`` values of ``tier_limits``
are worked out in the case from its ``COEF`` of 0.75 samples per step and the
rules of the interface specification. The generator's register model gives
the same causes and delays. The rows ``tier_backpressure``,
``tier_reset_mid_case`` and ``tier_reset_one_cycle`` add sink and AXI4-Lite
backpressure and a reset in mid-traffic followed by an access in the first
cycle after it, ``tier_queue_backpressure`` adds the same backpressure to
``tier_queue_burst``, and ``tier_random_s1``, ``tier_random_s2`` and
``tier_pkt_random_s1`` are the tiered draws of those seeds.

``tier_first_reads`` (``+TEST=tier_first_reads``, both tops) moves every
word of the tier block off its reset value, with a plan that ``DELAY``
refuses so that the largest delays are not zero, and then resets once per
word and reads that word in the first cycle after reset. The read must
return the reset value and be taken one cycle later. Before the first reset
it writes all ones to the four largest delays and to 0x804 and expects OKAY
and no change, with ``PLAN_DM0`` left at its own value.

``tier_validation_time`` (``+TEST=tier_validation_time``) applies plans of
one to four tiers that ``DELAY`` refuses and counts the cycles from the
APPLY write to the plan error interrupt at ``o_irq``. Only the step of 18
cycles per planned tier after the first is specified exactly, so the row
checks the differences to the one-tier time (on seed 1, 56, 74, 92 and 110
cycles). ``top_tier_block_absent`` in the single-beam list
(``+TEST=tier_block_absent``) expects DECERR and zero from every word of the
tier block at ``TIERS = 1``, before and after a write of all ones.

Two clusterer bench rows run in the tiered list. ``clus_tiers_wide`` drives
plans off the continuation rule (tier 0 away from trial 0, wide windows,
free first trials) against the model, and ``clus_tier_skip`` a pulse seen by
tiers 0 and 2 but not tier 1 with ``DMWIN`` 9. The latter expects one
cluster and fails as a known issue (TS-8). The script row
``elab_tiers_beams`` elaborates both tops of the test build with
``TIERS = 4`` and ``BEAMS = 4`` as ``make elab`` does and expects a stop
whose message names both parameters, and expects each parameter alone to
elaborate.

The tiered bench prints how many records the latency check judged under the
bound of each tier. In ``tier_pulse_each``, ``tier_decim8``, ``tier_deep``
and ``tier_boundary`` no record is judged under tier 0's bound. With
``DMWIN`` 4, a tier-0 cluster whose highest position is 8 or more comes
within ``DMWIN x 2`` of tier 1's lowest position (16) and waits on tier 1.
The latency cases put the tier-0 pulses at trials 0 to 2 for that reason.
On seed 1 (``make test TIERS=4 TEST=tier_latency_decim1`` and the same with
``tier_latency_decim8``) they judge 2, 2, 2 and 2 records under the bounds
of tiers 0 to 3 at ``DECIM`` 1 and 2, 1, 2 and 4 at ``DECIM`` 8. The
record bounds of the model judge 2, 2, 2 and 2 at ``DECIM`` 1 and 2, 3, 1
and 3 at ``DECIM`` 8. Two clusters there grew toward or into a higher
tier after they fired. They keep the bound of tier 1, on which they fired,
where the record's highest position sends the check from the records to
tiers 2 and 3. With ``W`` 4 the bound is 12 periods of the tier, and the
latest pulse of each tier came 5.0, 4.9, 4.7 and 4.4 periods after its
batch at ``DECIM`` 1 and 4.5, 4.5, 4.3 and 4.2 at ``DECIM`` 8.

Two system rows run the occupancy bench on the fullt build (256 channels,
1,024 rows) with a four-tier plan over all 1,024 rows, one spectrum every
6,144 cycles for 300 measured spectra. ``target_t_occupancy`` gives every
tier 256 rows in regions of 512 samples. ``target_t_occupancy_tier0`` gives
tier 0 976 rows and the others 16 each, in regions of 1,024, 512, 256 and
256 samples, which is the busiest four-tier split. Each tier continues the
positions of the one below, and the largest ``COEF`` is set so that the
tightest tier's deepest trial fills its region. The bench reads ``DD_BUSY``,
``CYCLES`` and the front-end and normalization counters through the
registers, checks every ``TIER_MAX_DELAY_k``, expects ``DD_SWEEPS`` within
four of the sum over tiers of spectra / ``(4 x 2^k)``, and fails above 70%
occupancy or on any spectrum lost.

Model self-tests
----------------

``python3 -m pytest dv/model/tests`` checks the model on its own in a few
seconds: the delay formula and its rounding, the accumulator stepping over
three sweeps, plan refusal causes, the sum over channels against a direct
loop, every sequence rule, resynchronization runs, counter wrap, the watchdog
deadline and its restart by every complete spectrum (also one that ends in the
cycle of a fill), boxcars and the S/N arithmetic against floating point, the
group update against a scalar copy of its formula at every age, values beyond
two deviations censored, the wider widths derived from width 1, an entry held
when 1 to 32 of its 64 values lie three deviations above the mean (never
before the eighth update, never four times in a row, whatever the floor and
the blanking) and updated when none or more than 32 do, a group under the
floor restarted, a plan apply restarting the statistics, the requantization
against ``NORM_GAIN (P - mean) / sigma``, the zero-DM table, clustering on
hand-worked cases (join, merge, fired clusters, early close, release order,
storm, queue drop), and whole-chain runs in which a clean pulse is found at
its trial. For the packet front end it checks frames built with scapy against
every drop cause, the reorder window and its slide, the hold-timeout deadlines
(an arrival as ``E``, a held packet, a swapped pair, a source 1% off the
period, the stop at the fill limit) and resynchronization runs that wait for
``E`` to be overdue.
For the packet random cases it checks that every drawn fault is dropped under
its own cause and a pair under the first cause in check order, that the
ignored fields leave a frame valid, the constraints of 40 drawn cases, the
spread plan writes and the record of deadlines and arrivals.
For the four-beam model it checks that every beam finds its own pulses and
tags its records, that a beam's records and counters stay the same when the
other beams go idle, shift their phase or carry faults, that the per-beam
counters add up to the global ones, the drop of a payload beam id of 4 or
more, the validation limits of four beams, every sweep upward, and the plan
switch at the first batch boundary of any beam with a beam caught inside its
batch.
For the restart rules it checks that a late packet restarts the deadline
only within ``M``, once per filled number and in ascending order, that the
fills of a slide add to ``M`` and that ``M`` saturates, that stale copies of
a filled number restart once and the fills and the resynchronization still
come, that a duplicate of a number sent as data never delays the fill of a
lost ``E``, that neither a late packet nor a late spectrum restarts while a
cluster waits and the first one after the firing does, that each beam's
restarts follow its own clusterer, and that the generator flags an
uncertain restart only when the other decision changes the outcome.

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
     - pointer assertion in the buffer, the buffer proof, ``wrap_deep``
   * - the accumulator equals ``COEF * (DM0 + d)`` at every use
     - assertion in the delay unit, model self-test
   * - candidate spectrum counts never go backward within one numbering
     - clusterer assertion, top-level scoreboard on every case
   * - each cluster gives exactly one trigger
     - clusterer assertion, the trigger proof, ``CL_TRIGGERS`` against
       ``CL_CLUSTERS`` and the trigger count of every case
   * - a front-end spectrum number leaves exactly once, as data or as fill
     - ``FE_SPECTRA``, ``FE_GAP_FILL`` and ``FE_TIMEOUT_FILL`` against
       ``NORM_SPECTRA`` in every case, and in the packet input the
       reorder-window assertions and their proof
   * - no group's statistics are read before their write-back
     - snr assertion, ``back_to_back``

Formal proofs
-------------

``make formal`` runs every SymbiYosys job under ``dv/formal`` except those
named ``*_long``, which ``make formal-long`` runs. Every job but the three
``clus_tiers`` jobs proves its properties for all time, by PDR or by
k-induction of the stated depth, at a small size. Those three look only at
the first cycles after reset. The buffer and
reorder-window jobs prove the concurrent assertions of the RTL itself, which the simulator also checks in
every test. The other jobs state their properties in a harness beside the
unit and follow one tracked entry where order matters.

.. list-table::
   :header-rows: 1

   * - job
     - unit and size
     - proved
     - method
   * - ``dbuf``
     - ``igz_dbuf``, test build
     - no sample is overwritten before its last read, and the write phase
       of a sweep ends
     - PDR
   * - ``dbuft``
     - ``igz_dbuf``, testt build with four tiers, regions 1:1:2:4 and
       4:2:1:1 switched between plans
     - as for ``dbuf``, in the region of each tier
     - k-induction, depth 4
   * - ``fifo``
     - ``igz_fifo``, depth 2 with 4-bit words and depth 4 with 2-bit
       words
     - level, ``ready`` and ``valid`` agree with the count, every word leaves
       once and in order, the output is held while stalled
     - PDR
   * - ``skid``
     - ``igz_skid``, 3 bits
     - as for the FIFO, and ``o_ready`` depends on registered state only
     - PDR
   * - ``clus_release``
     - ``igz_clus_release``
     - records leave in wrap-safe time order, and a record is dropped only
       when the queue is full
     - k-induction, depth 2
   * - ``clus_trig``
     - ``igz_clus`` with a stub in place of its cluster table
     - every firing gives exactly one ``o_trig`` pulse, pulses never come in
       consecutive cycles or in the first cycle after reset, and a pending
       firing waits at most one cycle
     - PDR
   * - ``clus_trig4``
     - as ``clus_trig`` at four beams, the firings of a cycle counting for the
       beam being swept
     - the properties of ``clus_trig`` for each bit of ``o_trig``
     - k-induction, depth 4
   * - ``clus_tiers``
     - ``igz_clus`` at ``TIERS = 4``, one plan of two to four tiers of 16
       trials with ``DM0`` of 0, 8, 12 and 14, at most two hits a sweep,
       ``W`` and ``DMWIN`` up to 3, the storm detector off, a stub in place
       of the candidate FIFO
     - records leave the release queue in wrap-safe time order across the
       tiers, in the first 29 cycles only
     - bounded, depth 29
   * - ``clus_tiers_long``
     - as ``clus_tiers``
     - as ``clus_tiers``, in the first 35 cycles
     - bounded, depth 35, outside CI
   * - ``clus_tiers_cover``
     - as ``clus_tiers``
     - records of two tiers leave one after the other within the depth
     - cover, depth 40
   * - ``prx_win_w2``, ``prx_win_w4``
     - ``igz_prx_win`` with windows of 2 and 4, twice as many slots, 6- and
       7-bit sequence numbers
     - every slot in use has one owner, numbers leave in order, a fill never
       takes the number of a held packet, and every valid packet is taken or
       counted under exactly one drop cause
     - k-induction, depth 3
   * - ``regs_cnt``
     - ``igz_regs_cnt`` with 4-bit counters (one index unused) and with
       32-bit counters, from any start state
     - reset clears a counter, an event adds one below all ones and a
       counter at all ones stays there, a clear leaves zero or, meeting an
       event, one, and a read returns the value before that cycle's event
     - PDR

``clus_tiers`` and ``clus_tiers_long`` are bounded checks. CI runs
``clus_tiers`` at depth 29, which says nothing about cycles after the first 29
from reset. ``make formal-long`` runs ``clus_tiers_long`` at depth 35. Its
file list had been left from before the clusterer was split into sub-units,
so it stopped at elaboration until the list was brought in line with
``clus_tiers``. The job then passed at depth 35, on the tree before the last
renames in ``igz_clus_horizon``, which changed no logic.

The harness starts on the grid where the first tier-0 batch completes a
batch of every tier of the plan. The clusterer takes the plan at that first
batch, so every tier starts with a searched time one sample before the
start, while the first batches of tiers 1, 2 and 3 begin 4, 12 and 28
decimated samples before it. The interface specification rules this out,
because a plan of more than one tier starts at a multiple of
``4 x 2^(T-1)`` and tier batches never straddle it.

We simulated the harness under Verilator with random inputs within its
assumptions, using a driver that is not kept in the tree and counting the
reset cycle as cycle 0:

- Within cycles 0 to 28 only the batch ends of the first two sweeps (tier 0
  at the start, then tier 1) release records. With two tiers the order
  assertion meets records of both tiers. With three or four tiers it meets
  only tier-1 records of samples before the start, which leave because
  tiers 2 and 3 count as searched up to the start.
- Cycles 29 to 34 add the release of a third sweep (the second tier-0 batch
  with two tiers, the first tier-2 batch with three or four) only when the
  first three sweeps hold at most one hit, so no record released there is
  compared with another. With two tiers the release of the second sweep
  gave three records instead of two.
- With three or four tiers the assertion fails from cycle 36, when a tier-2
  record of a sample before the start leaves after a later tier-1 record.
  Each of the 2,575 failing releases in 20,000 runs of 200 cycles had its
  later record before the start. None of 900,000 runs of 36 cycles failed.
- Started at a multiple of 32 instead, as the specification requires, the
  harness gave no failure in 40,000 runs of 300 and 400 cycles, and its
  first records left in cycles 32, 68 and 140 with two, three and four
  tiers.

A bound that reaches cycle 36 therefore fails on the harness's start alone.
The order across three and four tiers is not checked formally at any depth
that has been run, and it rests on the simulated cases and the ``clus`` unit
bench.

The cover job was reported to reach records of two tiers one after the
other in cycle 28, and an earlier simulated run gave the first records in
cycles 27, 39 and 51 with two, three and four tiers. Both figures were
taken before the clusterer was split. Our simulation of this tree gives
cycle 27 for the two tiers and 26, 38 and 50 for the first records with one
hit a sweep in lane 3 and ``W = 0``. The cover job has not been run again
to settle the difference.

.. list-table::
   :header-rows: 1

   * - job
     - processor time (s)
     - wall time (min)
   * - ``clus_tiers``, depth 29
     - 329
     - 12, on the shared machine at a load average of about 33
   * - ``clus_tiers_long``, depth 35
     - 735
     - 86, run at the lowest priority beside four layouts and CI
   * - ``clus_tiers_cover``
     - 237
     - 7, beside that run

The window-4 job took 514 s of processor time (10 to 40 minutes of wall time
on a loaded machine). The environment of the window proofs and what they
leave out are given in *Front end and normalization*, section *Verification*, and those of the buffer proof in *Dedispersion*.

The concurrent twins of the counter job's properties sit in its harness. The
unit row ``regs_cnt`` of the test list drives that harness with random
events, resets, clears and reads for 40,000 cycles, so the twins also run in
the simulator.

When ``igz_prx_win``, ``igz_norm`` and ``igz_snr`` were split into modules of
their own, and the fill-limit logic of ``igz_srx`` and the packet window
became one module, each changed unit was proved equivalent at its ports to
its form before the split with eqy, at the test and layout builds, every
partition by induction of depth 5 or by PDR. The RAMs were compared as their
behavioural models and the assertion blocks were left out. ``igz_srx`` was
proved from a reset, because its fill limit register is no longer reset. This
was a one-time check against the earlier source, so its jobs are not kept in
the tree.

Continuous integration
----------------------

CI runs its steps side by side. Every top-level row of the one- and four-beam
lists runs once, under Verilator. The unit and system rows run under both
simulators, under Verilator for their coverage. Every row of the tiered list,
its top-level rows and its two occupancy rows, runs under both simulators, so
that the simulator also sees the tiered build. The list also holds two
clusterer bench rows and a script row that runs no simulator.

.. list-table::
   :header-rows: 1

   * - step
     - rows
     - simulator and states
     - start state
   * - ``make coverage``
     - every unit, top-level and system row of the three lists, both variants
     - Verilator, two states, assertions on
     - random for top-level rows, zero for unit and system benches
   * - ``make test VARIANT=stream,pkt KINDS=unit,system,pytest,script``, and
       the same with ``BEAMS=4``
     - every unit and system row, the model's tests and the target scripts
     - the simulator, four states, assertions on
     - unknown until reset
   * - ``make test VARIANT=stream,pkt TIERS=4``
     - every row of the tiered list (a test step that finds no row fails)
     - the simulator, two states for top-level rows, four for the others,
       assertions on
     - random in the DUT for top-level rows, unknown for the others
   * - ``make mutants``
     - the test of each planted fault, on a copy of the RTL
     - the simulator, as ``make test`` runs that test
     - random in the DUT for top-level tests, unknown for unit benches
   * - ``make formal``, ``make lint``, ``make elab``
     - every job but ``clus_tiers_long``, both tops at one and four beams
       and at four tiers
     - no simulation
     -

We take the results of the top-level rows from the Verilator run that also
counts coverage, because CI used to run those 222 cases twice, once under
each simulator, and the two runs checked the same thing. The top-level rows
ran the DUT in two states under the simulator as well, since its random start
state makes the DUT a two-state part, so they lose no four-state check by
moving. The unit benches and the system benches stay with the simulator. They
start from unknown values and compare outputs with ``!==``, so a register
left without reset or an undriven output fails them in four states, where the
same fault could pass under Verilator. Every planted fault still runs under
the simulator, including the top-level tests that the faults name.
``make test`` without ``KINDS`` runs the whole list under the simulator, as
before.

``.ci/run`` starts the steps in the background and waits for their
processes alone. While they run it samples the disk use of ``build/`` and
the free space of its file system every 30 seconds, and at the end it prints
the largest use and the least free space it saw. These figures are reported
only and fail no step. The limits on test logs and the removal of build
files are given in *Running the tests*, *Line and branch coverage* and
*Planted faults*.

The simulator's tiered step runs the whole tiered list, which now has 99
rows over both tops. CI once ran only a sample of eight of them under the
simulator. When the list had 62 rows, all of them passed under the simulator
with one worker on the shared machine, in 845 s of processor time and 932 s
of wall time, against 92 s and 134 s for the sample. In the last CI run
before the newest rows were added (87 rows, two workers, on a machine also
running four layouts), the step took 1,544 s of wall time. In a whole CI
run of this tree on an otherwise idle machine (99 rows) it took 926 s, and
the whole run 2,298 s, of which the coverage step took 2,297 s.

CI's coverage step runs every top-level row of the three lists under
Verilator from the random start. Its first whole run found two unit benches
(``scr`` and ``norm_tiers``) failing under Verilator 5.052 and passing under
the simulator. Their drivers dropped valid at the end of a task and raised it
again at the start of the next call in the same time step, and that Verilator
keeps the first of two nonblocking writes of one variable in a time step, so
it saw a gap in valid that the drivers did not see. The drivers now drop
valid only where they go idle. The same release evaluates ``inside`` with a
negative bound wrongly, so the range check of the tier sums in ``igz_scr``
uses plain compares.

``.ci/run`` gives ``make coverage`` one worker a core and the other steps
one to three workers each, so the machine is overcommitted while the
Verilator builds compile, and the short steps fill the gaps. Before the
whole run of the final tree was timed (38 minutes, above), we timed single
jobs with ``JOBS=1`` and read their CPU time (user and system, case
generation included):

.. list-table::
   :header-rows: 1

   * - job
     - simulator or own tool (s)
     - Verilator (s)
   * - ``top_regs``, ``top_pulse_widths``, ``top_wrap_deep``
     - 2.8, 11.4, 19.4
     - 0.4, 11.2, 26.3
   * - ``top_pkt_random_s1``
     - 25.2
     - not timed
   * - ``fb_interleave_fixed``, ``fb_pkt_random_s1``
     - 14.1, 45.9
     - not timed
   * - unit benches ``snr``, ``regs``
     - 10.9, 4.4
     - 20.6, 0.9 (-O1), regs 3.0 at -O0
   * - system rows ``target1_occupancy``, ``target4_occupancy``
     - 19.8, 28.3
     - 85, 116
   * - target scripts ``target3_snr``, ``target4_rfi``, model tests
     - 614, 203, 48
     - not run there
   * - build of the top-level testbench, stream, one beam
     - none
     - 500
   * - builds of the unit benches ``snr`` and ``regs`` at -O1, ``regs`` at -O0
     - none
     - 135, 582, 230
   * - builds of the two system benches
     - none
     - 121, 134
   * - lint and elab of one top at one beam, at four beams
     - 19, 41
     -
   * - formal, all eleven jobs one after another, and ``prx_win_w4`` alone
     - 872, 514
     -
   * - tiered rows, the eight of CI and all 62, one worker
     - 92, 845
     - not timed
   * - formal, ``clus_tiers`` at depth 29 and ``clus_tiers_cover``
     - 329, 237
     -

From these we estimate the CPU time of a run:

* Verilator, about 136 minutes. The 159 single-beam and 63 four-beam
  top-level rows take about 80 (the simulator's means of 14.7 and 30 s a row,
  times the 1.13 that the three rows timed under both give), the four
  top-level builds 33 (the packet and four-beam builds taken as equal to the
  one timed), the ten unit benches about 15 with their runs (regs timed, the
  others scaled from snr by their source lines), and the two system benches
  8 with their runs.
* The simulator's part, about 17 minutes, most of it the two target scripts.
* The planted faults, about 7 minutes by the simulator times of the tests
  they name.
* Formal, about 15 minutes.
* Lint and elab, about 2 minutes.
* The tiered list, about 43 minutes: 16 for its 62 rows under Verilator
  (845 s times 1.13), 17 for the two testt builds (taken as equal to the one
  timed), 9 for the two ``clus_tiers`` jobs, and 1.5 for the simulator's
  sample.

The sum before the tiered list, about 177 CPU minutes, keeps 8 cores busy for
22 minutes, and with it about 220 CPU minutes keep them busy for 28. The
longest single jobs (a top-level build on two threads, about 4 minutes, the
window-4 proof, about 9, and the S/N target script, about 4) are shorter,
so we expected about 30 minutes for the whole run on an idle 8-core
machine, against the 54 that an earlier run without the tiered list, with
every row under both simulators and the steps one after another, took there.
The whole run of the final tree took 38 minutes, because the coverage step
alone, with the tiered rows and every bench built under Verilator, ran for
all of it.

Line and branch coverage
------------------------

``make coverage`` runs every unit, top-level and system row of both lists
under Verilator, with assertions on (``--assert``), and measures line and
branch coverage of ``rtl/igz_*.sv`` over both variants at one and at four
beams. Its pass or fail is the result of those rows in CI. It builds every
unit testbench once, the top-level testbench once per variant and beam count,
with that variant's define (and ``IGZ_BEAMS4`` for the test4 build), and each
system bench once, and all top-level rows of a build share its binary. One
pool of ``JOBS`` workers takes the builds and the runs, the longest expected
job first. A run is queued as soon as its build is done, and builds take at
most half of the workers. The run times of the last run, kept in
``build/coverage/times.txt``, order the next one, and a row that has not been
timed gets a fixed guess by its kind.

Once a build has compiled, only its binary is kept. A build that fails is
removed whole, because its log starts with the command that repeats it.
Once every row of a build has run and passed, its binary is removed too,
and the case bundle of a passing row is removed when the row ends. A
failing row keeps its bundle and its build's binary.

The top-level builds start from a random state (``--x-assign unique``,
``--x-initial unique``, and ``+verilator+rand+reset+2`` with the run seed).
Random register contents at time zero would send combinational logic down
arms that no reset state reaches, so a module bound into the harness
(``dv/coverage/reset_zero.sv``) clears the counts at the falling clock edge
after the first reset edge. The later cycles of that reset count the reset
arms again. Verilator counts the loop bodies of some combinational blocks
only in its evaluation at time zero, so each top-level build also runs its
shortest row once more from a zero start without clearing the counts (as
``<row>_zero_start``), as the unit and system builds do. On ``top_regs`` and
``top_pulse_widths`` the random-start runs with that zero-start run hit every
point that the two rows hit from a zero start, and three more. Unit benches
and system benches start from zero. The unit benches are compiled without
optimization, because each runs once for seconds.

Every binary writes all coverage points of its RTL, hit or not, so the merged
data also holds the lines and branches that no test reaches, and a file or a
beam branch that no row reaches still counts against the figure. The figure
is taken over the whole. The report also gives the top-level and system runs
of each variant and beam count alone, without the unit benches. The target
is 90% of lines and of branches after the exclusions of
``dv/coverage/exclusions.txt``, each of which carries its reason. Model
self-tests and target scripts simulate no RTL and run only under
``make test``. A failing run that is not a listed known issue, a failing
build or an exclusion that matches nothing fails ``make coverage`` whatever
the figures. ``make coverage TEST=a,b`` runs chosen rows only, and its
figures then stand for those rows alone.

Cover points
------------

Coverage will count these points on the top-level runs of both variants,
each at least once.

* Front end: each row of the sequence table, a resynchronization with
  ``RESYNC_RUN`` 1 and above 1, a watchdog fill, the watchdog stopping at its
  limit, a spectrum ending in the cycle of its deadline, short and long
  spectra, ``tready`` low.
* Packet input: each drop cause, a packet held and then sent, a slide of
  the window, a resynchronization, a hold-timeout fill, ``PKT_FULL``, a frame
  cut by reset, a frame offered in the first cycle after reset.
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

Planted faults
--------------

A planted fault is a deliberate test bug: one line of the RTL changed on a
copy of ``rtl/``, never in the product. Each row of
``dv/mutants/mutants.tsv`` gives the file, the line, the class (control or
data), the old and new text and the test that must catch the fault.
``dv/mutants/draw.py`` draws lines with ``shuf`` from a fixed seed, applies
the first operator of a fixed list that fits and appends the rows, so a
later draw never rewrites earlier rows. ``make mutants`` applies every row
whose test is listed in ``dv/mutants/enabled.txt`` and runs that test on the
copy. A row is applied at its line, or at the only line of the file that
holds the same text. A test whose name begins with ``fb_`` runs on the
four-beam test build, a test of the tiered list runs on the testt build, and
``make mutants IDS=37,38`` runs chosen rows, enabled or not.

A row is caught when its test fails by a check, an assertion or the cycle
watchdog of the testbench. A build error, a wall-clock time-out or a line
that is no longer found fails the row. A row whose test still passes counts
only if it is proved equivalent to the design (``dv/mutants/proved.txt``,
one or more eqy jobs per row under ``dv/mutants/proofs``, run by
``make mutant-proofs``) or waived with its reason in
``dv/mutants/waived.txt``. At most two rows may be waived.

A fault can make its test print gigabytes of assertion messages, so the
runner keeps 4 MB from each end of the test's log (``--log-limit`` of
``dv/run_tests.py``). Once a fault is killed, its copy of the RTL and its
case bundles are removed and only the test log is kept.

Rows 37 to 48 were drawn in the files that the four-beam build added or
changed, and their tests run at BEAMS = 4: the unit benches that instantiate
four beams (``srx``, ``prx_beams``, ``norm4``, ``dedisp``, ``clus``, ``snr``,
``regs``) or the four-beam top-level row ``fb_rfi_one_beam``. Rows whose
lines the four-beam changes moved or removed were moved with them, and the
comment block of the table names those that now change a different line.

Row 49 was chosen by hand, not drawn, for the rule that every old-epoch
batch of every beam is swept before the first new-epoch one. It makes the
sweep choice of ``igz_dbuf`` ignore the epoch. The ``dedisp`` bench catches
it by its model of the choice and by the old-epoch assertion of
``igz_dbuf``. The four-beam top-level row ``fb_plan_switch`` passes with
this fault (seed 1), because no sweep is chosen there while batches of both
epochs wait in different beams. Row 49 is not in the outcomes below.

``make mutants`` (seed 1, two jobs, 3 minutes 42 seconds on a shared
machine) gave these outcomes for the 46 rows of the table:

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - caught
     - 37
   * - proved equivalent
     - 7 (3, 12, 22, 26, 29, 35, 46)
   * - waived
     - 2 (7, 39)

After the four-beam changes the proofs of rows 3 and 22 were run again and
pass, and row 46 was proved on the four-beam test build. The files of rows
26 and 35 did not change.

When the SK test went inline, the lines of rows 7, 21 and 45 went away and
the rows left the table, and rows 1 and 39 moved. ``make mutants IDS=1,39``
(seed 1, two jobs) catches both. Row 39 is no longer waived. Its write-back
in the cycle after reset now also tests one channel when the random start
state marks it as a block's last, and ``fb_rfi_one_beam`` sees one
``RFI_SK_FLAG`` count too many.

Rows 50 to 61 were drawn in the lines that the tier work added or changed.
``draw.py --since`` keeps to the lines that ``git diff -w`` shows as added
since a revision, and the draw named the last commit before the tiers. The
files were ``igz_scr``, ``igz_norm_decim``, ``igz_dbuf``, ``igz_dly``,
``igz_box`` and the register, S/N and clusterer files, and each row's test is
the unit bench of its file (``dv/mutants/unit_tests_tiers.txt``). The
``dedisp``, ``snr``, ``clus`` and ``regs`` benches each hold a TIERS = 4
bench beside the one-tier ones, so these rows run like any other unit row.
The draw took no line of ``igz_scr``, which held 73 of the 391 lines in the
pools.

We ran the tier rows with ``make mutants IDS=50,...,61`` (seed 1, two jobs):

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - caught
     - 9 (50 to 55, 57, 58, 60)
   * - proved equivalent
     - 2 (59, 61)
   * - left the table, does not build
     - 1 (56)

Row 54 left the table after that run. The later split of the clusterer
refuses its fault at elaboration, so it no longer builds (the table's
comments give the reason), and the table keeps 8 caught tier rows.

Rows 59 and 61 let a loop of the slot control of ``igz_dbuf`` run one pass
past ``CONTEXTS``, and that pass only writes entries that do not exist. Row
61 is row 46 drawn again, because the tier work changed its line. Both were
proved on the tiered test build (NCHAN = 32, TIERS = 4), each with all 1,437
partitions passing by induction of depth 5 (5 and 4 minutes, two jobs).
Row 56 made the assignment to the tier field of a staged tag a bare
compare. The draw reads a ``<=`` after a field of an indexed name as a
compare, so such a line gets a fault that does not build.

The tier changes moved 22 rows. Twenty kept their line's text, and rows 9
and 43 keep their fault on a rewritten line (the table's comments give
both). We ran all 22 again on the tiered tree: 18 were caught, and 3, 12, 22
and 29 still pass their tests and count by their earlier proofs.

Row 12 lets the one-hot encoder of ``igz_clus_table`` read one bit past the
end of its input. That bit is out of range, and the only value it could add,
``idx_t'(ENTRIES)``, is zero because ENTRIES is a power of two, so no port
can show the fault in two-state or four-state simulation. After the beam
banks moved into ``igz_clus_park`` we proved it on that final file by PDR,
at the single-beam build (124 partitions, 5 minutes 45 seconds, two jobs)
and at BEAMS = 4 with the parking unit as a black box (174 partitions,
6 minutes 2 seconds).

Row 29 sets ``warm_log_r`` to all ones in reset. The value lasts until the
first clock after reset, and until then the input register, reset with it,
is empty, so no sample tag is written from it. We proved it again on the
current file at the single- and four-beam test builds (NCHAN = 32). Every
partition passed by induction of depth 5 (1,969 partitions in 5 minutes 41
seconds and 2,473 in 7 minutes 30 seconds, two jobs).

Target measurements
-------------------

Both measurements run on the model alone, so they stand for the RTL only
through the bit-exact cases above. Both use the plan that the *Iguazu-FRB
interface specification* recommends in its section *Search plan*, with
``SK_LO`` and ``SK_HI`` computed from the statistics of the synthetic sky.
Each prints the plan and the excision steps it ran, its figures and a loss
budget (the S/N of every pulse after each stage of the chain), and ends with
``PASS`` or ``FAIL``. The one-tier measurements take a few minutes each.

.. code-block:: sh

   export PYTHONPATH=dv/model
   python3 -m igz_model snr-target                # --seed N for another sky, --jobs N processes
   python3 -m igz_model snr-draws
   python3 -m igz_model rfi-target                # --no-packet leaves out the packet variant
   python3 -m igz_model snr-target --beams 4
   python3 -m igz_model rfi-target --beams 4
   python3 -m igz_model snr-target --tiers 4
   python3 -m igz_model rfi-target --tiers 4

``make targets1`` runs the single-beam S/N measurement on pulse seeds 1 to 10
and ``snr-draws``, and ``make targets4`` and ``make targetst`` run the
four-beam and the tiered pair of these commands, all outside CI. With ``JOBS=2`` on a loaded 8-core machine,
``make targetst`` took 872 seconds for S/N and 306 for RFI, and the two
commands of ``make targets4`` took 914 and 598 seconds. A later S/N part of
``make targets4`` took 215 seconds with ``--jobs 2``, and the ten seeds of
``make targets1`` took about 11 minutes with ``JOBS=3``.

With ``--beams 4`` either measurement runs every beam of a four-beam build
under one plan, each beam with its own pulses, sky and RFI (and in the packet
part its own loss and reordering), the beams interleaved on the input. The
S/N measurement runs on ``full4`` with 256 trials and its pulses per beam,
the RFI measurement on ``test4`` with 32 trials, its pulses and its spectra
of noise per beam. Every beam must meet the single-beam figures, and the
scripts print them per beam.

On the final model (``make targets4``, seed 11) the RFI measurement finds
100 of 100 pulses in every beam of both variants and gives no false
candidate, so the RFI target is met in every beam. A run with the plan's
storm values gave the same figures.

With ``--tiers 4`` the S/N measurement runs the far-reaching example plan of
the interface specification on ``fullt`` (trials 160, 80, 240 and 480,
``DM0`` 0, 80, 80 and 160, regions 256, 256, 512 and 1,024 samples, largest
``COEF`` 102,220). Each tier gets 200 pulses of its own in 4 streams, 384
decimated samples apart, on its own trial grid, with widths of 1 to 16 of its
samples. Each stream starts its pulses once tier 3 has left its blanking.
The float ideal of a tier dedisperses the unquantized powers at the
injection's delays in decimated samples, sums them on the tier's sample grid
and correlates them with the pulse as that grid sees it, so a pulse that
straddles tier samples loses what the grid costs and no more. The model's
peak is the highest hit of the pulse's tier within 3 trials, 3 tier samples
before and 18 after the pulse end. Tier 0 must reach 0.80 of its ideal for
every pulse. Tiers 1 to 3 are measured, and every pulse under 0.80 is listed
with its scrunch phase, the position of its first decimated sample in its
tier sample. Pulses of different tiers are kept in different streams,
because a pulse of another tier passes through a tier's highest trials and
raises its noise estimate.

The RFI measurement with ``--tiers 4`` runs the same plan scaled to ``testt``
(16 trials per tier, the DM step at 0.9 of the tier nearest its limit) with
the RFI, excision and loss of the one-tier measurement. Its 100 pulses take
the four tiers in turn, each at ideal S/N 15 at its tier's resolution, and a
pulse is found by a record within 20 tier samples before and 8 after it
whose position range, widened by 2 trials of the tier, holds the pulse.

Results on the model from ``make targetst``, seed 7 for S/N and 11 for RFI:

.. list-table::
   :header-rows: 1

   * - measurement
     - tier 0
     - tier 1
     - tier 2
     - tier 3
   * - S/N ratio, mean and lowest
     - 0.916, 0.811
     - 0.872, 0.692
     - 0.817, 0.621
     - 0.721, 0.533
   * - S/N pulses under 0.80, of 200
     - 0 (target met)
     - 14
     - 79
     - 173
   * - RFI pulses found, stream and packet
     - 24, 24 of 25
     - 24, 24 of 25
     - 25, 25 of 25
     - 25, 25 of 25

Both RFI variants find 98 of 100 pulses and give no false candidate over
50,000 spectra, so the RFI target is met. A run with the plan's storm values
gave the same figures and no storm. Both miss the same two pulses, the
tier-0 pulse of width 11 at spectrum 21,905 and the tier-1 pulse of width 1
at spectrum 31,511.

The losses of tiers 2 and 3 grow with the width. In a one-off run outside
the script, on one stream of 12 tier-3 pulses, we took the S/N of a float
search on the tier grid with the tier's delays after each stage. It is 0.872
of the ideal on the unquantized data, 0.808 after the running normalization
and 0.798 after both requantizations, so most of the extra loss comes from
normalization of pulses that last up to 128 decimated samples.

``make targetst`` prints every pulse of tiers 1 to 3 under 0.80 with its
stream, spectrum, trial, width and scrunch phase. Their count per scrunch
phase is given below. The script does not print how many pulses of each
phase were injected.

.. list-table::
   :header-rows: 1

   * - tier
     - scrunch phases
     - pulses under 0.80, by phase
   * - 1
     - 0, 1
     - 13, 1
   * - 2
     - 0 to 3
     - 28, 16, 12, 23
   * - 3
     - 0 to 7
     - 16, 19, 27, 27, 22, 22, 24, 16

S/N. We inject 200 top-hat pulses on the DM grid of the full build (256
channels, ``NDM = 1024``, deepest delay 2,006 samples, about 1.96 samples of
delay per trial), with widths 1 to 16 in turn and ideal S/N drawn between 15
and 25. They run in 8 streams, 384 samples apart, with ``SNR_WARM = 8`` so
that the first pulses of a stream are searched. Every other field is that of
the recommended plan, storm values included. The script takes the plan's
values from one table, and ``test_search_plan`` in ``make model`` checks that
table against the table of the interface specification. The float ideal
dedisperses the unquantized powers with the delays of the injection (the
cold-plasma delay of the trial rounded to a sample), sums a boxcar of the
true width and divides by the true noise. The model's peak is the highest
S/N among the candidate records, storm records aside, whose best member lies
from 19 samples before to 18 samples after the pulse end, at any trial, so a
pulse whose hits a storm drops counts as 0. Every pulse must reach 0.80 of
its ideal. The script lists each pulse under that and prints the mean and
lowest ratio for every width, the most hits one pulse gave in a batch, the
longest run of batches over ``STORM_HITS`` and the storms around pulses.
One seed takes 60 to 75 seconds on three processes (``--jobs 3``), against
28 seconds at the 256 trials of earlier runs.

A separate run, ``python3 -m igz_model snr-budget --seed 7 8 9`` (with
``--beams 4`` for ``full4``), repeats the pulses of the S/N measurement and
prints the S/N after every stage of the chain, so that a loss can be placed.
It is a measurement and never fails. Its stages are:

* ``box``: the best of the five boxcars on the unquantized data at the
  injected delays, over the true noise,
* ``delay``: the same at the rounded delays of the plan,
* ``fnorm``: the unquantized powers normalized by a running mean and variance
  kept in floating point with the model's weights,
* ``fquant``: ``fnorm`` rounded to 4 bits and clipped in floating point,
* ``requant``: the model's own 4-bit samples, all four over the noise of the
  same stage on the sky without pulses,
* ``truedev``: the model's dedispersed samples less the reference of the S/N
  stage, over the true deviation of the 4-bit samples,
* ``estimate``: the same over the deviation in force, ``hits``, the highest
  hit near the pulse, and ``model``, the highest record of the pulse.

It also prints the deviation in force over the true deviation per width, and
the stages of every pulse under 0.80. One seed took about eight minutes on
three processes (``--jobs``) at 256 trials, four beams about four times as
long. It has not been run at 1,024 trials.

The requirement allows any sky of this kind, so the target is met only if
every pulse of every seed reaches 0.80. ``make targets1`` runs pulse seeds 1
to 10 and the short streams below. The CI row ``target3_snr`` runs pulse
seed 7 alone and fails if any of its pulses is under 0.80. It passes, and so
it checks the model against the float ideal on that sky, but it does not
decide the target. Over the ten seeds the target is missed: 1,996 of 2,000
pulses reach 0.80. No storm started, no batch held more than 128 hits of
one pulse, and the records gave the same mean and lowest ratio per seed as
the best hits. With the storm values at reset (64 hits, 4 batches), seed 7
started 37 storms around its pulses, with up to 13 batches in a row over 64
hits, although every pulse of that seed still kept a record at 0.80 or
more.

.. list-table:: Model S/N over the float matched filter, 200 pulses per seed, 1,024 trials (``make targets1``)
   :header-rows: 1

   * - pulse seed
     - at 0.80 or more
     - lowest
     - mean
     - pulses under 0.80 (width, trial, ratio)
     - most hits of one pulse in a batch
   * - 1
     - 199
     - 0.788
     - 0.911
     - 3, 379, 0.788
     - 97
   * - 2
     - 200
     - 0.823
     - 0.913
     - none
     - 102
   * - 3
     - 199
     - 0.778
     - 0.914
     - 12, 219, 0.778 (first pulse of its stream)
     - 94
   * - 4
     - 200
     - 0.811
     - 0.911
     - none
     - 95
   * - 5
     - 200
     - 0.822
     - 0.914
     - none
     - 106
   * - 6
     - 200
     - 0.821
     - 0.912
     - none
     - 91
   * - 7
     - 200
     - 0.808
     - 0.913
     - none
     - 101
   * - 8
     - 199
     - 0.797
     - 0.909
     - 11, 304, 0.797
     - 98
   * - 9
     - 200
     - 0.802
     - 0.916
     - none
     - 102
   * - 10
     - 200
     - 0.818
     - 0.909
     - none
     - 101

Short streams fall further. ``python3 -m igz_model snr-draws`` (the last
step of ``make targets1``) reads the draws of
``dv/tests/cases/snr/draws.json``: streams of 7 pulses, 200 samples apart,
at ideal S/N 14 to 24 with widths 1 to 16, on the full-width sky with 64
trials and the recommended plan. The first family has a deepest delay of 89
samples and its first pulse at sample 150, 13 samples after the search goes
live. The second draws the deepest delay between 30 and 89 samples per
stream and puts the first pulse 10 samples after the search goes live. Each
family has 20 streams. Of the 30 pulses under 0.80, 13 are the first pulse
of their stream, which meets a noise estimate of 8 batches, and 17 have
widths 10 to 13, which fall between the boxcars of 8 and 16.

.. list-table:: Short streams on 64 trials (``snr-draws``)
   :header-rows: 1

   * - draws
     - at 0.80 or more
     - lowest (width, trial)
     - mean
     - first pulses of a stream under 0.80
     - most hits of one pulse in a batch
   * - deepest delay 89, first pulse at 150
     - 123 of 140
     - 0.633 (13, 60)
     - 0.870
     - 9 of 17
     - 115
   * - deepest delay 30 to 89, first pulse 10 after going live
     - 127 of 140
     - 0.687 (12, 3)
     - 0.883
     - 4 of 13
     - 218

The loss budget of seed 8 (``snr-budget --seed 8``) places the loss. It was
run on the 256-trial grid of earlier runs (deepest delay 500 samples, the
same DM step), with ``model`` taken from the hits and before the plan named
its storm values. The
table gives the mean ratio to the ideal after each stage, at the widths
between the boxcars of 8 and 16 and over all 200 pulses, against the cost
that each stage has by its nature.

.. list-table:: Mean S/N over the float matched filter after each stage, pulse seed 8
   :header-rows: 1

   * - stage
     - width 11
     - width 12
     - width 13
     - width 16
     - all
     - inherent cost
   * - ``box``
     - 0.881
     - 0.873
     - 0.910
     - 1.000
     - 0.942
     - boxcars of 8 and 16 only, 0.853, 0.866, 0.901 and 1 at these widths
   * - ``delay``
     - 0.881
     - 0.873
     - 0.909
     - 1.000
     - 0.942
     - none measurable
   * - ``fnorm``
     - 0.856
     - 0.842
     - 0.874
     - 0.962
     - 0.920
     - running mean raised by the stream's own pulses
   * - ``requant``
     - 0.848
     - 0.835
     - 0.865
     - 0.950
     - 0.910
     - 1.0% for 4-bit rounding at 0.5 sigma
   * - ``truedev``
     - 0.850
     - 0.840
     - 0.873
     - 0.960
     - 0.915
     - none, the reference takes back part of the mean's offset
   * - ``estimate``
     - 0.839
     - 0.820
     - 0.861
     - 0.942
     - 0.903
     - deviation in force 1.1 to 1.6% above the truth
   * - ``model``
     - 0.845
     - 0.834
     - 0.870
     - 0.943
     - 0.905
     - best hit over neighbouring trials and ends

Every stage is now at its inherent cost:

* The boxcars of 8 and 16 alone keep at most 0.866 of a width-12 pulse, so
  widths 11 to 13 start with a margin of 6 to 13% over the target.
* A pulse every 384 samples raises the running mean by about 0.009 sigma,
  which is 2.5% of a width-12 pulse at S/N 20 and 0.7% of a width-1 pulse.
  Any running mean has this cost on this sky, and it grows with the width as
  the measured loss does.
* Requantization loses 0.8 to 1.3% against ``fnorm`` at widths 8 to 16, as
  4-bit rounding of Gaussian noise does (1.04%). It loses 1.6% at width 1,
  where the clip at +3.75 sigma takes the peaks of the brightest pulses.
  Without the dither of *Front end and normalization*, section
  *Requantization*, it lost 1.8% at width 1, 3.9% at 12 and 4.7% at 16
  (``fquant`` gives the same figures in floating point), and 5 pulses of
  seed 8 were under 0.80.
* The deviation in force lies 1.1 to 1.6% above the true deviation of the
  4-bit samples over the 200 pulses.

These figures are of the final dither, which leaves channels of variance
under one input unit squared undithered and bit-reverses its channel term.
With the first form of the dither (``5 t + 9 c``), seed 8 had one pulse under
0.80, the first of its stream (spectrum 647, trial 139, width 12), which
arrives about 32 updates after the estimate restarts. Its ratio was 0.865 at
``box`` and 0.844 at ``truedev``, and dropped to 0.779 at ``estimate``, so the
deviation in force was 8% above the truth there. The two pulses under 0.80 of
seed 9 on the 256-trial grid with the final dither lose most at ``requant`` (width 12: 0.789
against 0.827 at ``box``), where one pulse draw meets a rounding loss above
the mean. The 64 values of a sweep
come from 16 neighbouring trials that share most of their channel samples,
so a young estimate spreads by several percent. This is the cost of starting
the search after 8 warm-up sweeps, which the measurement does so that the
first pulses are searched.

On the four beams of ``full4`` (``make targets4``, pulse seed 7, 256 trials
per beam) the final model puts 798 of 800 pulses at 0.80 or more, the lowest
at 0.782, so the target is missed there too. The mean ratio is 0.907, 0.907,
0.905 and 0.908 in beams 0 to 3. We ran it again with the plan's storm
values and the peak taken from the records, and every figure stayed the
same. Other pulse seeds have not been run at four beams. The two pulses under
0.80 are each the first pulse of their stream:

.. list-table:: Four-beam pulses under 0.80, pulse seed 7
   :header-rows: 1

   * - beam
     - spectrum
     - trial
     - width
     - ideal S/N
     - model S/N
     - ratio
   * - 1
     - 646
     - 233
     - 14
     - 20.09
     - 15.71
     - 0.782
   * - 3
     - 645
     - 104
     - 10
     - 23.01
     - 18.35
     - 0.797

The four-beam loss budget (``snr-budget --seed 7 --beams 4``) was run only
with the first form of the dither. There the same two pulses, and a third in
beam 2, lost 7 to 10% at the young estimate of the deviation. It has not
been run on the final form. The README lists the pulses under 0.80 as a
known issue.

RFI. At the test build (32 channels, 64 trials) we add on-off carriers of 3
sigma in 8 channels and a broadband impulse of 5 sigma every 1,000 spectra.
The plan leaves zero-DM subtraction off, so the carriers are left to SK and
the impulses to blanking. 100 pulses at ideal S/N 15 with widths 1 to 16 are
injected 384 samples apart, each at a trial drawn uniformly from 0 to 63. A
pulse is found when a record's best member lies within 20 samples before and
8 after its end, with its trial inside the record's DM range widened by 2.
For every missed pulse the script prints how many of its own spectra were
blanked as impulses, and, when the plan has zero-DM subtraction on, the loss
that *RFI excision* states for it. A second run of 50,000 spectra of noise
and RFI at threshold 8 counts every non-storm record after the first 1,024
spectra (one SK block, its flag lag and the warm-up) as a false candidate.
For the packet variant both runs are made again on the same sky with every
spectrum sent as a frame through the model's packet front end
(``FE_PERIOD`` 400, ``FE_TIMEOUT`` 1,000). Each packet is lost with a
probability of 1%, and 0.5% of them are moved one or two places later. The
script passes only when both variants meet both figures, so with
``--no-packet`` it always ends in ``FAIL``.

A storm on the test build needs more than 128 of the 256 hits that a batch
of 64 trials can hold, for 32 batches in a row. We ran the RFI measurement
again once the plan named these storm values (``make test
TEST=target4_rfi``, seed 11). Both variants found 100 of 100 pulses and gave
no false candidate, and the run of noise and RFI started no storm, as before
at the reset values.

The figures of the last run are kept in the results table of the README
(section *Measured results*), and a target that is missed is entered in
``dv/tests/known_issues.txt``.

Weakness runs
-------------

Three more model runs measure the weaknesses of the search plan that the
README lists and that the *Iguazu-FRB interface specification* quotes in its
section *Search plan*. They are measurements, not tests. They are not in
``dv/tests/tests.txt``, never fail, and print one line per seed. Each runs
seeds 1 to 3 in parallel on the test build with the recommended plan and
takes a few minutes, so we run them niced.

.. code-block:: sh

   export PYTHONPATH=dv/model
   nice python3 -m igz_model weakness --run gain-step       # --norm-shift 8 for the shorter baseline
   nice python3 -m igz_model weakness --run weak-impulses
   nice python3 -m igz_model weakness --run coloured-noise  # --seed sets other seeds

.. list-table::
   :header-rows: 1

   * - run
     - sky
     - figure per seed
   * - ``gain-step``
     - noise of mean 64 and sigma 8, every channel doubled from spectrum
       8,192 to the end at 16,384
     - non-storm records after the step and in the 7,168 spectra before it,
       the last one's distance from the step, widths
   * - ``weak-impulses``
     - the noise sky of the RFI target, 50,000 spectra after 1,024 of
       settling, with impulses of 1.5, 2.0 and 2.5 sigma added every 1,000
       spectra
     - non-storm records after settling, each assigned to the impulse up to
       215 spectra before it, with trials and widths
   * - ``coloured-noise``
     - the same sky without the added impulses, SK off
     - deviation in force over the measured spread per width, and non-storm
       records after settling

The measured spread of a width is the RMS of the model's own boxcars about
the reference in force, pooled over the 16 trials of a group and every end
time after settling. The deviation in force is averaged over the same times.
The model self-test ``test_weakness`` checks that over 3,000 spectra of white
noise this ratio lies within 10% of one at every width and group.
