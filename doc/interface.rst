Iguazu-FRB interface specification
==================================

Iguazu-FRB searches one formed beam for dispersed radio pulses. Spectra of
8-bit channel powers arrive on an AXI4-Stream, are decimated, normalized to
signed 4-bit samples and cleaned of RFI, and are written four at a time into
per-channel circular delay lines. A bank of engines sums every trial DM over
each batch of four samples, a boxcar filter scores five pulse widths, a noise
estimate per width and DM group turns the scores into S/N, and a clusterer
groups the detections, pulses ``o_trig`` once per cluster and emits one
candidate record per cluster.

This note specifies what is seen at the ports and registers of both shipped
tops. The exact arithmetic of each stage, which a bit-exact model needs, is
given in the unit notes: *Front end and normalization*, *RFI excision*,
*Dedispersion*, *Boxcar and S/N* and *Clustering and trigger*.

Builds
------

Every build is a parameter set of the same RTL. Channels per bank (16),
samples per delay line (2,048), channel rounds (16), lanes (4) and boxcar
widths (5) are fixed.

.. list-table::
   :header-rows: 1

   * - build
     - ``NCHAN``
     - engines
     - ``NDM_MAX``
     - use
   * - full
     - 256
     - 16
     - 1,024
     - product, synthesis and timing
   * - layout
     - 64
     - 4
     - 256
     - place and route
   * - test
     - 32
     - 2
     - 64
     - most simulation

The same RTL with the parameter ``TIERS = 4`` adds time-scrunched tiers of
higher DMs to the single beam (see *Tiered search*), in the builds fullt,
layoutt and testt of the sizes above.

The same RTL with the parameter ``BEAMS = 4`` searches four formed beams (see
*Four-beam build*). Its builds keep the single-beam sizes, so each beam gets
``NDM_MAX / 4`` trials and a quarter of every delay line.

.. list-table::
   :header-rows: 1

   * - build
     - ``NCHAN``
     - engines
     - ``NDM_MAX`` (per beam)
     - use
   * - full4
     - 256
     - 16
     - 1,024 (256)
     - synthesis and timing (``make synth BEAMS=4``)
   * - layout4
     - 64
     - 4
     - 256 (64)
     - place and route (``make pnr BEAMS=4``)
   * - test4
     - 32
     - 2
     - 128 (32)
     - four-beam simulation

Everything runs on one clock, ``i_clk`` (96 MHz in the product), with one
synchronous active-low reset, ``i_rst_n``. There is no clock crossing.

Ports
-----

``igz_frb_stream`` (stream variant) and ``igz_frb_pkt`` (packet variant)
differ only in the input stream. Both take the parameters ``NCHAN``,
``NDM_MAX`` and ``BEAMS`` (1 or 4, default 1). The tables give the ports at
``BEAMS = 1``; *Four-beam build* lists what changes at ``BEAMS = 4``.

.. list-table:: Common ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_axil_awvalid``, ``o_axil_awready``, ``i_axil_awaddr``
     - in, out, in
     - 1, 1, 12
     - AXI4-Lite write address (``i_axil_awprot`` is accepted and ignored)
   * - ``i_axil_wvalid``, ``o_axil_wready``, ``i_axil_wdata``, ``i_axil_wstrb``
     - in, out, in, in
     - 1, 1, 32, 4
     - AXI4-Lite write data
   * - ``o_axil_bvalid``, ``i_axil_bready``, ``o_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - AXI4-Lite write response
   * - ``i_axil_arvalid``, ``o_axil_arready``, ``i_axil_araddr``
     - in, out, in
     - 1, 1, 12
     - AXI4-Lite read address (``i_axil_arprot`` is accepted and ignored)
   * - ``o_axil_rvalid``, ``i_axil_rready``, ``o_axil_rdata``, ``o_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - AXI4-Lite read data
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, high while any enabled status bit is set
   * - ``o_cand_tvalid``, ``i_cand_tready``, ``o_cand_tdata``, ``o_cand_tlast``
     - out, in, out, out
     - 1, 1, 64, 1
     - candidate records, two beats each, ``tlast`` on the second
   * - ``o_trig``
     - out
     - 1
     - one-cycle pulse per cluster

.. list-table:: Input ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_spec_tvalid``, ``o_spec_tready``
     - in, out
     - 1, 1
     - stream variant: spectrum beats
   * - ``i_spec_tdata``
     - in
     - 64
     - eight channel powers, channel ``8k+i`` of beat ``k`` in bits ``8i+7:8i``
   * - ``i_spec_tlast``
     - in
     - 1
     - ends a spectrum
   * - ``i_spec_tuser``
     - in
     - 48
     - spectrum counter, read on the first beat of a spectrum only
   * - ``i_frame_tvalid``, ``o_frame_tready``
     - in, out
     - 1, 1
     - packet variant: Ethernet frame beats
   * - ``i_frame_tdata``, ``i_frame_tkeep``
     - in
     - 64, 8
     - frame bytes, first byte in bits 7:0, ``tkeep`` marks valid bytes on the last beat
   * - ``i_frame_tlast``
     - in
     - 1
     - ends a frame
   * - ``i_frame_tuser``
     - in
     - 1
     - MAC error, read on the last beat

Reset is synchronous and takes effect at the first rising edge of ``i_clk``
at which ``i_rst_n`` is low. Every ``ready`` output is driven from a register.
It is low from that edge on, in reset and in the first cycle after it, and can
rise in the second cycle after reset. No transfer is therefore taken in reset
or in the first cycle after it. A ``ready`` can still be high in the cycle in
which ``i_rst_n`` first falls, and a beat taken at that edge is lost with the
rest of the state. Outputs ``o_cand_tvalid``, ``o_axil_bvalid``,
``o_axil_rvalid``, ``o_irq`` and ``o_trig`` are low in reset.

Stream input
------------

A spectrum is ``NCHAN/8`` beats long. Only complete spectra are used: the
front end stores each spectrum whole before it passes it on, so a short or
long spectrum never reaches the search.

* A spectrum is short if ``tlast`` comes before beat ``NCHAN/8``. It is
  dropped and counted (``FE_SHORT``).
* A spectrum is long if beat ``NCHAN/8`` has no ``tlast``. The beats up to and
  including the next ``tlast`` are discarded, and it is counted (``FE_LONG``).

``o_spec_tready`` is low in reset and while both spectrum slots are full,
which happens only while the search applies backpressure.

Sequence rules
~~~~~~~~~~~~~~

The counter ``s`` of a complete spectrum is compared with the next expected
counter ``N``. The first complete spectrum after reset sets ``N = s``. Counters
are compared modulo 2^48.

.. list-table::
   :header-rows: 1

   * - case
     - action
     - counter
   * - ``s = N``
     - accepted, ``N = s + 1``
     - ``FE_SPECTRA``
   * - ``N - 8 <= s < N``
     - late or duplicate, dropped
     - ``FE_LATE``
   * - ``N < s <= N + GAP_FILL_MAX``
     - fill spectra for ``N .. s-1`` are sent ahead of ``s``, which is accepted
     - ``FE_GAP_FILL`` per fill, ``FE_SPECTRA``
   * - any other ``s``
     - resynchronization candidate, dropped (see below)
     - ``FE_STRAY``

A fill spectrum has zero powers and its fill flag set. It never updates a
statistic, and a candidate whose best member lies in one carries ``FILL``.

Resynchronization. A spectrum that falls under the last row starts a run
with candidate numbering ``c = s``. A following complete spectrum whose
counter is the run's next number (``c+1``, ``c+2``, ...) extends the run, and
every other one clears it (a spectrum accepted by the normal rules, or a new
jump, which starts a new run). When the run has been extended ``RESYNC_RUN``
times, the spectrum that extended it last is accepted with the resynchronized
mark, ``N`` continues from it, ``FE_RESYNC`` counts and ``IRQ_RESYNC`` is
raised. Spectra of a run that has not yet resynchronized are dropped and
counted as ``FE_STRAY``. With ``RESYNC_RUN = 1``, a lone stray counter
costs one spectrum and never moves ``N``, and a source restart costs one
spectrum. A resynchronization restarts the statistics of normalization and
RFI excision and blanks the search as a plan change does.

Watchdog
~~~~~~~~

The watchdog keeps the search moving through an outage. It is off while
``FE_PERIOD`` is zero. Each expected spectrum ``N`` has a deadline. A complete
spectrum whose last beat is in cycle ``L`` sets the deadline of the next ``N``
to its due time ``L + 1 + FE_PERIOD`` plus ``FE_TIMEOUT``. An accepted
spectrum always does so. A late, duplicate or stray spectrum does so only
while the clusterer holds no cluster that has not yet fired, so the fills of
an outage keep the nominal pace until a waiting cluster has fired. A fill
made by the watchdog in cycle ``f`` sets the deadline of the next ``N`` to
``f + FE_PERIOD``, so the fills of an outage keep the grace of the spectrum
before them. A complete spectrum that ends in the cycle of a fill counts as
the more recent. Outside a waiting cluster every arrival restarts the
interval because the source is then known to be alive, so one spectrum that
arrives early or out of order costs at most one fill. When spectrum
``N`` has not been completed and accepted by its deadline, a fill for ``N``
is sent at once, ``N`` advances and ``FE_TIMEOUT_FILL`` counts. A spectrum
``N`` that has started but not ended by then is treated as missing, and it is
dropped as late when it ends. Fills made by the watchdog therefore leave at the nominal rate once the
first one has gone.

A deadline takes ``FE_PERIOD`` and ``FE_TIMEOUT`` as they are in the cycle
that sets it, and a later write never moves it. A new ``FE_TIMEOUT`` is
therefore first used by the next complete spectrum, and a new ``FE_PERIOD``
by the next complete spectrum or fill. A timeout shortened below the time
already waited makes no fill before the deadline already set, and a longer
one does not delay it. A write that takes effect in cycle ``c`` (see *Access
timing*) is used by the deadlines set in cycle ``c + 2`` and later. Writing
zero to ``FE_PERIOD`` stops the watchdog from cycle ``c + 2``, and a nonzero
``FE_PERIOD`` written while it is off sets the deadline to ``c + 3 + FE_PERIOD +
FE_TIMEOUT``, as a complete spectrum ending in cycle ``c + 2`` would.

The watchdog makes at most ``GAP_FILL_MAX`` fills in a row, unless the search
still needs data to finish. It goes on making fills while the clusterer holds
a cluster that has not yet fired, or while fewer than ``DECIM x (W + 8)``
fills have been made since the last accepted spectrum, with ``DECIM`` and
``W`` from the active plan. After that it waits, and the next arrival is
handled by the sequence rules. With no plan active the watchdog stops after
``GAP_FILL_MAX`` fills.

The watchdog timer does not run while ``o_spec_tready`` is low, so spectra
held at the input by backpressure from the search never turn into fills.
Every cycle in which it is low moves the deadline one cycle later.

Packet input
------------

Frames are Ethernet II with IPv4 and UDP and no VLAN tag. Byte ``i`` of a
frame is carried in beat ``i / 8``, bits ``8(i mod 8)+7 : 8(i mod 8)``. The
frame length is eight bytes for every beat before the last plus the number of
set ``tkeep`` bits on the last beat, which must be contiguous from bit 0.
``tkeep`` of the other beats is ignored. ``o_frame_tready`` is low in reset and
in the first cycle after reset ends, and high at all other times, because a
MAC cannot be stalled. The first beat taken after reset starts a frame, so
the tail of a frame cut by reset is parsed as a frame of its own.

.. list-table:: Frame layout (multi-byte fields big-endian)
   :header-rows: 1

   * - bytes
     - field
     - checked
   * - 0-11
     - destination and source MAC addresses
     - no, the MAC filters
   * - 12-13
     - EtherType
     - ``0x0800``
   * - 14
     - IPv4 version and IHL
     - ``0x45``
   * - 16-17
     - IPv4 total length
     - ``44 + NCHAN``
   * - 20-21
     - flags and fragment offset
     - MF clear and offset zero, DF ignored
   * - 23
     - protocol
     - 17
   * - 24-25
     - header checksum
     - see below
   * - 30-33
     - destination address
     - ``FE_DST_IP``
   * - 36-37
     - UDP destination port
     - ``FE_DST_PORT``
   * - 38-39
     - UDP length
     - ``24 + NCHAN``
   * - 42-57
     - payload header
     - see below
   * - 58 on
     - ``NCHAN`` channel powers, channel 0 first
     -

Type of service, identification, TTL, source address, source port and the
UDP checksum are not checked. The header checksum is correct when the ones'
complement sum of the ten 16-bit words of the IPv4 header, the checksum word
included, is ``0xFFFF``. IP options (IHL above 5) are not supported and such
frames count as ``PKT_IP_HDR``. Fragments are never reassembled: a frame
with MF set or a nonzero offset counts as ``PKT_FRAGMENT``.

.. list-table:: UDP payload header
   :header-rows: 1

   * - bytes
     - field
     - value
   * - 0-3
     - magic
     - ``0x49475A50``
   * - 4
     - version
     - 1
   * - 5
     - beam id
     - ignored at ``BEAMS = 1``, the beam at ``BEAMS = 4``
   * - 6-7
     - channel count
     - ``NCHAN``
   * - 8-15
     - sequence number
     - the low 48 bits are the spectrum counter ``s``, the high 16 are ignored

A frame is dropped and counted under the first cause that applies, in this
order:

1. ``PKT_MAC_ERR``: ``tuser`` set on the last beat.
2. ``PKT_LENGTH``: a runt of fewer than 58 bytes, or a frame of more than
   1,518 bytes.
3. ``PKT_ETHERTYPE``: EtherType other than ``0x0800``.
4. ``PKT_IP_HDR``: version other than 4 or IHL other than 5.
5. ``PKT_FRAGMENT``: MF set or a nonzero fragment offset.
6. ``PKT_IP_CSUM``: bad header checksum.
7. ``PKT_PROTO``: protocol other than 17.
8. ``PKT_DST``: destination address other than ``FE_DST_IP`` or port other
   than ``FE_DST_PORT``.
9. ``PKT_LENGTH``: IPv4 total length other than ``44 + NCHAN``, UDP length
   other than ``24 + NCHAN``, or a frame shorter than ``14`` plus the IPv4
   total length.
10. ``PKT_PAYLOAD``: wrong magic, version or channel count.

A write of ``FE_DST_IP`` or ``FE_DST_PORT`` that takes effect in cycle ``c``
(see *Access timing*) is used for the beats taken in cycle ``c + 1`` and
later. Address bytes 30-31 come in beat 3, and bytes 32-33 and the port in
beat 4, so a frame whose beat 3 is taken by cycle ``c`` and beat 4 after it
is checked against the old upper half of the address and the new rest.

Every frame counts in ``PKT_FRAMES``. Bytes after the IPv4 total length
(Ethernet padding, or a frame check sequence the MAC passes on) are ignored.
A frame that passes every check is valid, and its sequence number is then
handled by the rules below at the cycle of its last beat. Sequence numbers
are compared modulo 2^48.

Reorder window. Valid payloads are held in 16 slots, and sequence numbers are
compared with the next expected number ``E``. ``R`` is the number of timeout
fills made since the last packet sent as data (see *Hold timeout*), so the
numbers ``E - R`` to ``E - 1`` are the ones the watchdog has just filled. The
first valid packet after
reset sets ``E = s``, so no fill is made for packets lost before it, and a
packet numbered below it that arrives later is handled by the rules below.

.. list-table::
   :header-rows: 1

   * - case
     - action
     - counter
   * - ``E - 8 <= s < E``, ``E - R <= s < E``, or ``s`` already held
     - duplicate or late, dropped
     - ``FE_LATE``
   * - ``E <= s < E + 8``
     - held; whenever ``E`` is held it is sent on and ``E`` advances
     - ``FE_SPECTRA`` when sent
   * - ``E + 8 <= s <= E + 7 + GAP_FILL_MAX``
     - the window slides so that ``s`` is its last entry; every number that
       leaves the window is sent in order, as data if held and as a fill if
       not
     - ``FE_GAP_FILL`` per fill
   * - any other ``s``
     - resynchronization candidate, dropped
     - ``FE_STRAY``
   * - a packet to be held (second and third rows, the first after reset,
       or one that completes a resynchronization run) finds every slot in use
     - dropped, nothing else changes
     - ``PKT_FULL``

A slot is claimed before the number is classified, but a late, duplicate or
stray packet that finds none still counts as ``FE_LATE`` or ``FE_STRAY``.

A slot is in use from the payload header of the packet written into it until
the search has read its last channel. The search reads one channel per cycle
while it is ready, but each SK block end holds it for about ``NCHAN``
cycles, and the slot writes of arriving frames, which come first, delay its
reads. The slots never run out while at most eight packets are held, the
sequence numbers, lost ones included, average no more than one per
``9 NCHAN / 8 + 2 NCHAN / (DECIM x 2^SK_LOG2M)`` cycles, and the sweeps keep
up with that rate.

Resynchronization. A candidate starts a run, and the run is extended by each
following valid packet that continues its numbering and cleared by any other
valid packet. Unlike the stream input, a run completes only when it has been
extended ``RESYNC_RUN`` times and ``E`` has been overdue (past its due time
plus ``FE_TIMEOUT``) at some time since the run started, which shows that the
old numbering has stopped. This holds whether or not the watchdog was still
allowed to make fills. Stale packets below ``E - 8`` from a delayed burst are
therefore dropped as strays while live traffic flows, however many arrive in a
row. With the watchdog off (``FE_PERIOD = 0``) the count alone decides. When a
run completes, the numbers from ``E`` up to the highest held one are sent in
order (held ones as data, the others as fills counted in ``FE_GAP_FILL``),
then the packet that completed the run is sent with the resynchronized mark,
``E`` continues from it, ``FE_RESYNC`` counts, ``IRQ_RESYNC`` is raised and the
search is blanked as after a plan change.

Hold timeout. Each number has a due time. A packet that arrives while its
number is ``E`` is due at its arrival, which keeps the deadlines in step with
the source. Every other number is due one ``FE_PERIOD`` after its
predecessor's due time. A packet that arrives ahead of ``E`` and is held never
moves a due time, so reordering cannot pull the deadlines early. When ``E`` has
not arrived by its due time plus ``FE_TIMEOUT``, it is sent as a fill, ``E``
advances and ``FE_TIMEOUT_FILL`` counts, whether or not later numbers are held.
Held numbers behind it are then sent at once. Because deadlines advance by one
period per number, two adjacent losses cost no more than one ``FE_TIMEOUT``.

A late packet whose number was sent as a fill shows that the source is alive
but behind the due times, for example after a pause longer than
``FE_TIMEOUT`` or after a slide set off by an early packet. Such a packet
(dropped as late, ``s < E``) restarts the running interval of ``E``, exactly
as an arrival as ``E`` would, so the deadline of ``E`` becomes ``FE_PERIOD +
FE_TIMEOUT`` after it, when all of the following hold:

* the running interval is the last of its chain (see below), or the deadline
  of ``E`` has passed and its fill waits;
* ``1 <= E - s <= M``, where ``M`` counts the numbers at the top of the run
  that have not yet restarted (below);
* the clusterer holds no cluster that has not yet fired, the condition that
  also lifts the fill limit of the watchdog.

``M`` is the count of numbers just below ``E`` that were sent as fills after
the last number sent as data and after the last number that restarted the
interval. It is formed at each decision from the numbers that the decision
sends, in their order: a number sent as a fill adds one (a timeout fill, or a
fill of a slide or a resynchronization), a number sent as data clears it, and
it stops at 8,191. A restart by ``s`` sets ``M`` to ``E - s - 1``, so each
filled number restarts the interval at most once, and only in ascending
order. A packet that does not restart changes neither ``M`` nor a deadline. A
duplicate of a number already sent as data, a duplicate of a held number and
a stray never move a deadline, because none of them is a filled number above
the last restart. Apart from restarts, ``M`` differs from ``R`` only after a
slide that sends fills, which ``R`` does not count.

After a pause the source's numbers that the watchdog filled are therefore
dropped as late, no further fill is made while they arrive, and the next
number in sequence is accepted as ``E``. Only numbers filled by their
deadline are lost, however long the pause, because the late rule reaches back
over every fill of the run. While a cluster waits to fire, late packets
restart nothing, so the fills go on at the nominal pace and the cluster
closes on time. The first late packet of the run after it has fired puts the
deadlines back in step with the source. Stale copies from a stopped source
restart the interval at most once each, so fills and a resynchronization still
come. The fills made while a cluster waits replace the source's numbers that
come behind them, so up to ``DECIM x (W + 8)`` real spectra after a pause are
dropped as late, and a second pulse in them is lost.

Whether a cluster waits is read at the packet's decision, six cycles after
its last beat. A cluster opens at a hit during a sweep and fires at the end
of one, so the outcome is free for a late packet whose decision comes after
the last spectrum of a sweep's batch has arrived and before 256 cycles after
that sweep has ended. Such a packet may restart the interval or not. The
same holds for a late, duplicate or stray spectrum at the stream input. The
same holds for the fill limit of the watchdog, so once the fills in a row
have reached ``GAP_FILL_MAX`` and ``DECIM x (W + 8)``, a fill due in that
time may be made or not.

``R`` is cleared by the decision that sends a packet as data, so a fill that
sends held numbers along leaves it at zero. It stops at 8,191. While the hold
timeout is off no fill adds to it, and a packet sent as data still clears
it. ``M`` follows the same rules, and a late packet restarts nothing and
leaves ``M`` as it is while the hold timeout is off. The restart is an interval of
``FE_PERIOD + FE_TIMEOUT`` that starts in the packet's cycle and takes the
settings as any such interval does (see below). An interval runs from the
cycle after its start up to the cycle in which it ends, so a late packet in
the cycle in which the last interval of the chain starts changes nothing. A
late packet also restarts the interval when the deadline of ``E`` has passed
and its fill waits, at the fill limit or otherwise. No fill is then made for
the old deadline, and ``E`` is not overdue again for a resynchronization run
until the new deadline has passed.

A valid packet whose last beat comes in the cycle of a fill's deadline or in
the two cycles after it is handled before that fill, with the ``R`` and
``M`` from before it. If the packet neither moves ``E`` nor restarts the interval, the
fill is made in the cycle after its last beat. A fill also waits until the
numbers sent by earlier decisions and fills have all left, one per cycle from
the cycle after each. This can delay a fill only when ``FE_PERIOD +
FE_TIMEOUT`` is 17 cycles or less, or ``FE_PERIOD`` is 1.

The watchdog limits on fills in a row are those of the stream input, with
"accepted spectrum" read as "packet sent as data". When the watchdog has
stopped at its limit, the next packet that arrives as ``E`` is due at its
arrival as above. Numbers that leave the window by a slide or a
resynchronization, and the held numbers sent at once behind them, take the
cycle of the last beat of the packet that set off the slide or
resynchronization as their due time, so the next ``E`` is due one
``FE_PERIOD`` after that cycle. With ``FE_PERIOD = 0`` there is no hold
timeout.

A write of ``FE_PERIOD`` or ``FE_TIMEOUT`` never moves a deadline that is
already counting, as on the stream input. The deadline of ``E`` is reached
through a chain of intervals. The first starts at the decision that moves
``E``. It lasts ``FE_PERIOD + FE_TIMEOUT`` after an arrival as ``E``, a slide
or a resynchronization, and ``FE_PERIOD`` after a fill. Each number that the
chain of due times puts between that decision and ``E`` adds an interval of
``FE_PERIOD``, which starts when the one before it ends. An interval keeps
the settings it starts with. A new ``FE_TIMEOUT`` is therefore not used by
the fills of an outage, only from the next arrival as ``E``, slide or
resynchronization. A write that takes effect in cycle ``c`` is used by the
intervals of ``FE_PERIOD + FE_TIMEOUT`` that start in cycle ``c - 1`` and
later, and by the intervals of ``FE_PERIOD`` alone that start in cycle
``c - 3`` and later. These cycles count at the last beats, which the window
handles six cycles later, so a write reaches intervals that start a few
cycles before it takes effect. Writing zero to ``FE_PERIOD`` stops the hold
timeout from cycle ``c - 1``, and a nonzero ``FE_PERIOD`` written while it is
off sets the deadline of ``E`` to ``c + FE_PERIOD + FE_TIMEOUT``, as an
arrival as ``E`` with its last beat in cycle ``c`` would.

``FE_TIMEOUT`` trades reorder depth against trigger latency. Within the
limit that *Latency* gives, a packet may come up to ``DECIM`` positions late
and still be sent as data, because it arrives at least one frame after its
due time plus ``DECIM`` periods. That is one position at ``DECIM = 1`` and
the whole window from ``DECIM = 7``. Deeper reordering is handled as loss.

A restart moves the deadline of ``E`` to ``FE_PERIOD + FE_TIMEOUT`` after the
late packet, which is at most ``FE_PERIOD + FE_TIMEOUT`` plus two cycles later
than before, unless the fill was waiting. Because no restart is made while a
cluster waits to fire, a restart never delays the trigger of an open
cluster.

Candidate output
----------------

Each record is two 64-bit beats on the candidate stream, with ``tlast`` on the
second. ``tvalid`` stays high and ``tdata`` stable until ``tready``. Records
leave in ascending order of the sample time of their best member, so their
spectrum counters never go backward within one numbering of the source.
Because sample time runs on through a resynchronization, every record of the
old numbering leaves before any record of the new one, and the counters step
back at most once per resynchronization.

.. list-table:: Record beat 0
   :header-rows: 1

   * - bits
     - field
   * - 47:0
     - spectrum counter of the best member (storm record: of the first batch)
   * - 57:48
     - DM index of the best member
   * - 60:58
     - width code of the best member, width ``2^code`` samples
   * - 62:61
     - beam, zero at ``BEAMS = 1``
   * - 63
     - zero

.. list-table:: Record beat 1
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - S/N of the best member, unsigned 8.8
   * - 31:16
     - cluster size in hits, saturating (storm record: length in batches)
   * - 32
     - ``STORM``: a storm record
   * - 33
     - ``TRUNCATED``: closed early by ``SPAN_MAX`` or a full table
   * - 34
     - ``OVERFLOW``: records were dropped before this one
   * - 35
     - ``FILL``: the best member's spectrum was a fill
   * - 36
     - plan epoch bit of the best member
   * - 39:37
     - zero
   * - 49:40
     - lowest DM index in the cluster
   * - 59:50
     - highest DM index in the cluster
   * - 63:60
     - zero

The spectrum counter of a sample is that of the first input spectrum of its
decimation group.

Trigger
-------

``o_trig`` is high for exactly one cycle for each cluster, and two pulses are
always separated by at least one low cycle, so a receiver can count them. A
cluster fires when every hit with a sample time up to its first time plus
``W`` has been searched, or when it closes, whichever comes first. A cluster
that merges with another fires at most once, and two clusters that have both
fired never merge. Storm records have no trigger.

Registers
---------

The AXI4-Lite slave has one outstanding read and one outstanding write. A
write needs its address and data beats, which may come in either order, and
its response completes before the next write is taken. Responses are OKAY
(0), SLVERR (2) for a write refused while the plan is busy, and DECERR (3) for
an address outside the map. Reads of unused bits return zero, and a DECERR
read returns zero. Writes obey the byte strobes. Writes to read-only
registers are ignored with OKAY. The two low address bits are ignored.

Access timing. A read samples its register in the cycle after the AR
handshake, and ``rvalid`` follows three cycles after AR (later for ``COEF``,
whose RAM port may be busy). A write takes effect in the cycle after the
later of its AW and W beats is taken (a ``COEF`` write waits for the RAM
port), and ``bvalid`` rises in the cycle after that. "The same cycle" in
*Concurrent requests* means these sampling and effect cycles. An event counts
in the cycle it is signalled inside the block, and ``o_irq`` rises in the
cycle after the event that sets its status bit.

``GAP_FILL_MAX`` and ``RESYNC_RUN`` read back as written, and the front end
uses the clamped values given below. A write of ``CTRL`` without ``wstrb[0]``
neither applies nor clears. While ``BUSY``, every write to the plan,
``MASK`` and ``COEF`` ranges is refused, words above ``NCHAN`` included.

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x49475A46
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [15:0] ``NCHAN``, [31:16] ``NDM_MAX``
   * - 0x008
     - ``CTRL``
     - WO
     - 0
     - [0] ``APPLY``, [1] ``CNT_CLEAR``; reads zero
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``PENDING``, [2] ``PLAN_ERR``, [3] ``ACTIVE``,
       [7:4] ``CAUSE``, [8] ``EPOCH``, [9] ``STORM``, [10] ``BLANK``
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - one bit per interrupt source
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one bit per interrupt source
   * - 0x018
     - ``MAX_DELAY``
     - RO
     - 0
     - [15:0] largest delay found by the last validation, saturating
   * - 0x040
     - ``PLAN_NDM``
     - RW plan
     - 0
     - [10:0] number of trial DMs
   * - 0x044
     - ``PLAN_DM0``
     - RW plan
     - 0
     - [15:0] first trial, in DM steps
   * - 0x048
     - ``PLAN_DECIM``
     - RW plan
     - 1
     - [3:0] input spectra per sample
   * - 0x04C
     - ``PLAN_NORM``
     - RW plan
     - 0x3000_0006
     - [3:0] ``NORM_SHIFT``, [31:16] ``NORM_GAIN`` (unsigned 4.12)
   * - 0x050
     - ``PLAN_DEAD``
     - RW plan
     - 0x0100_0000
     - [15:0] ``DEAD_FLOOR``, [31:16] ``DEAD_SPECTRA``
   * - 0x054
     - ``PLAN_SK``
     - RW plan
     - 0x0000_0008
     - [3:0] ``SK_LOG2M``, [8] ``SK_EN``
   * - 0x058
     - ``PLAN_SK_BOUNDS``
     - RW plan
     - 0xFFFF_0000
     - [15:0] ``SK_LO``, [31:16] ``SK_HI``, both unsigned 4.12
   * - 0x05C
     - ``PLAN_RFI``
     - RW plan
     - 0
     - [0] ``ZERODM_EN``, [1] ``IMPULSE_EN``, [15:8] ``IMPULSE_THRESH`` (unsigned 4.4)
   * - 0x060
     - ``PLAN_SNR``
     - RW plan
     - 0x0604_0800
     - [15:0] ``SNR_THR`` (unsigned 8.8), [23:16] ``SNR_WARM`` (batches),
       [27:24] ``SNR_RATE`` (6..10)
   * - 0x064
     - ``PLAN_SNR_FLOOR``
     - RW plan
     - 1
     - [15:0] deviation floor
   * - 0x068
     - ``PLAN_CLUS``
     - RW plan
     - 0x0004_0008
     - [7:0] ``W`` (samples), [25:16] ``DMWIN`` (trials)
   * - 0x06C
     - ``PLAN_SPAN``
     - RW plan
     - 256
     - [15:0] ``SPAN_MAX`` (samples)
   * - 0x070
     - ``PLAN_STORM``
     - RW plan
     - 0x0004_0040
     - [15:0] ``STORM_HITS``, [23:16] ``STORM_BATCHES``
   * - 0x080-0x09C
     - ``MASK[0..7]``
     - RW plan
     - 0
     - bit ``b`` of word ``k`` masks channel ``32k + b``
   * - 0x0A0
     - ``FE_GAP``
     - RW
     - 0x0000_0108
     - [3:0] ``GAP_FILL_MAX`` (0..8), [11:8] ``RESYNC_RUN`` (1..15)
   * - 0x0A4
     - ``FE_PERIOD``
     - RW
     - 0
     - [23:0] nominal input spectrum period in cycles, 0 turns the watchdog
       off. A deadline already set keeps its value.
   * - 0x0A8
     - ``FE_TIMEOUT``
     - RW
     - 0
     - [23:0] grace after the due time, cycles. A deadline already set keeps
       its value.
   * - 0x0AC
     - ``FE_DST_IP``
     - RW
     - 0
     - destination IPv4 address of the packet top. On the stream top it is
       stored and unused.
   * - 0x0B0
     - ``FE_DST_PORT``
     - RW
     - 0
     - [15:0] destination UDP port of the packet top. On the stream top it
       is stored and unused.
   * - 0x0C0-0x0DC
     - ``DEAD[0..7]``
     - RO
     - 0
     - channels marked dead, bit per channel
   * - 0x0E0-0x0FC
     - ``SKFLAG[0..7]``
     - RO
     - 0
     - channels flagged by SK in the current block
   * - 0x100-0x1FC
     - ``CNT[0..63]``
     - RO
     - 0
     - counters, below
   * - 0x400-0x7FC
     - ``COEF[0..255]``
     - RW plan
     - none
     - [23:0] delay per DM step of channel ``c`` at ``0x400 + 4c``, unsigned 8.16

``GAP_FILL_MAX`` values above 8 act as 8, and a ``RESYNC_RUN`` of 0 acts as 1.
``COEF`` words and ``MASK`` bits of channels at or above ``NCHAN`` read zero
and ignore writes. ``COEF`` has no reset value, so the host writes every word
before the first plan. The ``RW plan`` registers form the shadow plan.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bit
     - source
     - set when
   * - 0
     - ``PLAN_APPLIED``
     - a plan has switched in every unit
   * - 1
     - ``PLAN_ERROR``
     - a plan was refused
   * - 2
     - ``STORM_START``
     - a storm starts
   * - 3
     - ``STORM_END``
     - a storm ends
   * - 4
     - ``CAND_OVERFLOW``
     - a record was dropped by the release queue or the candidate FIFO
   * - 5
     - ``RESYNC``
     - a front end resynchronized
   * - 6
     - ``CAND_AVAIL``
     - a record entered the candidate FIFO

Counters
~~~~~~~~

Counters are 32 bits and saturate at all ones. Writing ``CTRL.CNT_CLEAR = 1``
clears them all.

.. list-table::
   :header-rows: 1

   * - index
     - name
     - counts
   * - 0
     - ``FE_SPECTRA``
     - spectra accepted in sequence
   * - 1
     - ``FE_SHORT``
     - short spectra
   * - 2
     - ``FE_LONG``
     - long spectra
   * - 3
     - ``FE_LATE``
     - late, out-of-sequence and duplicate spectra or packets
   * - 4
     - ``FE_GAP_FILL``
     - fills sent for a gap in the numbering
   * - 5
     - ``FE_TIMEOUT_FILL``
     - fills sent by the watchdog or the hold timeout
   * - 6
     - ``FE_RESYNC``
     - resynchronizations
   * - 7
     - ``FE_STRAY``
     - resynchronization candidates dropped
   * - 8-18
     - ``PKT_*``
     - packet variant: frames seen and frames dropped by cause, in the order
       ``FRAMES``, ``MAC_ERR``, ``ETHERTYPE``, ``IP_HDR``, ``FRAGMENT``,
       ``IP_CSUM``, ``PROTO``, ``DST``, ``LENGTH``, ``PAYLOAD``, ``FULL``
   * - 19
     - ``PKT_BEAM``
     - ``BEAMS = 4``, packet variant: frames dropped for a beam id of 4 or more
   * - 20
     - ``NORM_SPECTRA``
     - decimated spectra sent on
   * - 21
     - ``NORM_CLIP``
     - samples clipped in requantization
   * - 22
     - ``NORM_DEAD``
     - channels newly marked dead
   * - 23
     - ``NORM_IDLE_DROP``
     - spectra discarded while no plan was active
   * - 24
     - ``RFI_SK_FLAG``
     - channel blocks flagged by SK
   * - 25
     - ``RFI_IMPULSE``
     - spectra zeroed as impulses
   * - 26
     - ``FE_SLOT_DROP``
     - ``BEAMS = 4``: spectra or payloads dropped because their beam's input
       slots were full
   * - 28
     - ``DD_SWEEPS``
     - sweeps
   * - 29
     - ``DD_BUSY``
     - cycles in which a sweep (write phase, reads or plan load) is in progress
   * - 30
     - ``DD_STALL``
     - cycles in which excision waited on full staging (at ``TIERS = 4``,
       in which time-scrunching waited on it)
   * - 31
     - ``CYCLES``
     - clock cycles
   * - 32
     - ``SNR_HITS``
     - hits sent to the clusterer
   * - 33
     - ``SNR_BLANKED``
     - batches searched while blanked
   * - 36
     - ``CL_CLUSTERS``
     - clusters opened
   * - 37
     - ``CL_TRIGGERS``
     - trigger pulses
   * - 38
     - ``CL_RECORDS``
     - records that entered the candidate FIFO
   * - 39
     - ``CL_TRUNCATED``
     - clusters closed early
   * - 40
     - ``CL_QUEUE_DROP``
     - records dropped by a full release queue
   * - 41
     - ``CL_FIFO_DROP``
     - records dropped by a full candidate FIFO
   * - 42
     - ``CL_STORMS``
     - storms
   * - 43
     - ``CL_STORM_HITS``
     - hits dropped during storms
   * - 44
     - ``REG_REFUSED``
     - writes refused with SLVERR while the plan was busy
   * - 45
     - ``PLAN_APPLIED``
     - plans that switched
   * - 46
     - ``PLAN_REFUSED``
     - plans refused

Engine occupancy over an interval is ``DD_BUSY / CYCLES``.

Plans
-----

The host writes the shadow plan (every ``RW plan`` register, ``COEF`` and
``MASK``) and then ``CTRL.APPLY = 1``. Validation starts at once and ``BUSY``
rises before the response of the APPLY write. Validation reads every ``COEF``
word of the build once, finds the largest, and forms the largest delay
``(COEF_max x (DM0 + NDM - 1) + 2^15) >> 16``. The plan is refused, with the
first failing cause in this order, if:

.. list-table::
   :header-rows: 1

   * - cause
     - code
     - condition
   * - ``DECIM``
     - 2
     - ``DECIM`` outside 1..8
   * - ``NDM``
     - 3
     - ``NDM`` not a multiple of 16 in 16..``NDM_MAX``
   * - ``NORM``
     - 5
     - ``NORM_SHIFT`` outside 1..12
   * - ``SK``
     - 4
     - ``SK_LOG2M`` outside 4..8, or ``SK_LO > SK_HI``
   * - ``WINDOW``
     - 6
     - ``SPAN_MAX`` of zero, ``SPAN_MAX`` below ``W``, or ``STORM_BATCHES`` of zero
   * - ``RATE``
     - 7
     - ``SNR_RATE`` outside 6..10
   * - ``DELAY``
     - 1
     - largest delay + 8 > 2,048

Validation scans all ``NCHAN`` words and takes about ``NCHAN + 23`` cycles.
``MAX_DELAY`` is updated by every validation, refused ones included (a
``DM0 + NDM`` of zero gives 0). A refused plan clears ``BUSY``, sets
``PLAN_ERR`` with ``CAUSE``, counts in
``PLAN_REFUSED`` and raises ``IRQ_PLAN_ERROR``. ``PLAN_ERR`` and ``CAUSE``
stay until the next APPLY is taken. The active plan is unchanged.

An accepted plan is ``PENDING``. Normalization switches to it at its next
batch boundary (every four decimated samples) and tags that batch with a new
epoch. Each later stage switches when the tagged batch reaches it, so every
sample is processed under exactly one plan. When the clusterer has switched,
``BUSY`` and ``PENDING`` clear, ``ACTIVE`` and the ``EPOCH`` bit are updated,
``PLAN_APPLIED`` counts and ``IRQ_PLAN_APPLIED`` is raised. The switch needs
data to flow: with no input, a plan stays pending. Before the first plan,
spectra are accepted and counted by the front end and discarded by
normalization (``NORM_IDLE_DROP``), and nothing is searched. The epoch bit is
0 after reset and toggles with each plan.

While ``BUSY``, writes to the shadow plan and a second APPLY are refused with
SLVERR, leave every register unchanged and count in ``REG_REFUSED``.
Front-end settings, ``IRQ_*`` and ``CNT_CLEAR`` are taken at any time and do
not wait for a plan. A write of ``CTRL`` with ``APPLY`` set while ``BUSY`` is refused whole,
including a ``CNT_CLEAR`` in the same write.

Blanking. After a plan switch or a resynchronization the statistics of the
stages that restart (normalization when ``DECIM`` changed or after a
resynchronization, RFI excision, and the S/N noise estimate) need time, and
the delay lines hold data from before the switch. No hit is sent to the
clusterer for the batches whose times fall within the largest delay plus 16
samples of the switch, nor for ``SNR_WARM`` batches after that. ``STATUS.BLANK``
is high meanwhile and ``SNR_BLANKED`` counts them. ``STATUS.BLANK`` is low
while no plan is active.

Search plan
~~~~~~~~~~~

We recommend the plan below for a search at threshold 8. Fields that the
table leaves out keep their reset values. The S/N and RFI targets are
measured with it (``SNR_WARM`` aside, which the S/N target sets to 8 so that
its first pulses are searched). ``SK_LO`` and ``SK_HI`` depend on the power
statistics of the site and are computed by the host.

.. list-table::
   :header-rows: 1

   * - field
     - value
     - reason
   * - ``NORM_SHIFT``
     - 10
     - The baseline of 1,024 samples is 64 times the widest boxcar, so the
       running mean takes in under 1% of a width-16 pulse. It also sets how
       fast normalization follows a gain change (see below).
   * - ``NORM_GAIN``
     - 2.0 (0x2000)
     - Samples clip at +3.5 sigma, so a narrow bright pulse loses little to
       clipping. At 3.0 the clip sits at 2.3 sigma and width-1 pulses lose
       5 to 6%.
   * - ``SNR_THR``
     - 8.0 (0x0800)
     - The detection threshold in true standard deviations.
   * - ``SNR_RATE``
     - 10
     - A settled weight of 2^-10 averages the width-1 estimate over about
       1,000 sweeps of 64 values. In pure noise its deviation then lies
       within 2% of the truth in 80% of groups.
   * - ``SNR_WARM``
     - 96
     - The estimate has 96 updates before the first hit is sent.
   * - ``SK_EN``, ``SK_LOG2M``
     - 1, 8
     - The longest block gives the SK statistic its smallest spread, so the
       bounds can be tightest.
   * - ``SK_LO``, ``SK_HI``
     - 6 sigma
     - Bounds at six standard deviations of the SK statistic about its
       noise value flag the CW channels of the RFI target in every block and
       no channel of plain noise.
   * - ``ZERODM_EN``
     - 0
     - Zero-DM subtraction removes 55 to 100% of a pulse at trials 0 to 3
       (*RFI excision*, section *Cost of zero-DM subtraction at low DM*),
       and those trials become blind. CW is left to SK and impulses to
       blanking.
   * - ``IMPULSE_EN``, ``IMPULSE_THRESH``
     - 1, 5.0 (0x50)
     - At gain 2.0 the threshold is 2.5 sigma per channel. A 5-sigma impulse
       clips every channel to 7 and is blanked. On the test build a pulse
       of S/N 15 reaches the threshold only at trial 0 and width 1 or 2.
   * - ``W``
     - 4
     - A cluster triggers within 12 spectrum periods of the last spectrum
       of its sweep.
   * - ``STORM_HITS``, ``STORM_BATCHES``
     - 128, 32
     - At 1,024 trials a pulse of the S/N target gives at most 106 hits in
       a batch, and on 64 trials with a deepest delay of 30 samples more
       than 128 for a few batches in a row, far fewer than 32, so no pulse
       starts a storm, as bright wide pulses do at the reset values.

A ``PLAN_SNR`` write that leaves bits 27:24 at zero makes the next APPLY
fail with ``RATE``. ``SNR_RATE`` 6 gives a settled weight of 1/64.

Known weaknesses of this plan, measured on the test build with the model
on seeds 1 to 3. Each figure names the run that measures it, as in
``python3 -m igz_model weakness --run gain-step`` with
``PYTHONPATH=dv/model``:

* With zero-DM off, a broadband impulse between about 1.5 sigma per channel
  and the impulse threshold reaches the lowest trial as a width-1
  candidate. Adding impulses of 1.5, 2.0 and 2.5 sigma every 1,000 spectra
  each to the RFI sky gave 100 to 107 false candidates over 50,000 spectra,
  all at trial 0 (``weak-impulses``). Of these, 13 to 16 came from the 50
  impulses of 1.5 sigma and 39 to 48 from the 50 of each higher amplitude.
  An earlier run, whose script was not kept, had given 97. A site with such
  RFI should set ``ZERODM_EN`` and accept the loss at trials 0 to 3.
* A gain step of two in every channel gives false candidates, mostly at
  width 16, while normalization and the noise estimate follow it
  (``gain-step``). We counted 2 to 5 within 2,200 spectra of the step at
  ``NORM_SHIFT`` 10, and 2 to 3 within 320 spectra at ``NORM_SHIFT`` 8
  (``--norm-shift 8``), against a limit of 2 per 50,000 spectra, and every
  seed started one storm. None came in the 7,168 spectra before the step.
  With the storm values at reset (64 and 4), whose storms end after 4 quiet
  batches, the same runs gave 8 to 11 and 4 to 6.
* The wide widths are derived from width 1 on the assumption that the
  dedispersed noise is white. A periodic carrier that SK does not flag makes
  the derived deviations wrong. With SK off and a 3-sigma carrier of period
  16 left in 8 of 32 channels, the derived deviations against the measured
  spread of the boxcars were 12 to 13% low at widths 4 and 8, 6% low at
  width 2 and 8 to 11% high at width 16, and no false candidate appeared
  over 50,000 spectra (``coloured-noise``). A run before the final
  arithmetic had read widths 4 and 8 about 11% low.

Latency
~~~~~~~

A pulse triggers within ``W + 8`` decimated sample periods after the last
input spectrum of its sweep has arrived, when the input comes at one spectrum
per nominal period. The budget is ``W`` for the cluster window, 3 for the
batch wait, ``(DECIM - 1) / DECIM`` for the decimation wait, ``0.1`` in the
front end and up to ``2.7`` for the sweep and its queue. This leaves
``(1.2 x DECIM + 1)`` input periods for a spectrum held or lost in the
pulse's batch, which costs ``FE_TIMEOUT`` however many of the batch are held
or lost. The host therefore keeps ``FE_TIMEOUT`` at most ``(DECIM + 1) x
FE_PERIOD`` in both variants and at both beam counts. Across a plan change
that changes ``DECIM`` the smaller of the two limits applies until the new
plan is active (``PENDING`` clear).

After an outage or a pause of the source the fills keep the nominal pace
while a cluster waits to fire (see *Watchdog* and *Hold timeout*), so the
bound holds for an open cluster. A spectrum of the pulse's batch that comes
late because the source paused counts from its arrival. For example, at
``DECIM = 1`` with ``FE_TIMEOUT`` of two periods, a source that pauses just
after the pulse's last spectrum and resumes with the two numbers that were
filled restarts the deadline twice, because no cluster is open yet, and the
batch completes with the source's next spectrum. The bound is then counted
from that spectrum.

Four-beam build
---------------

At ``BEAMS = 4`` four beams share the engines. Each beam has its own input
slots, sequence state, statistics, delay-line region, S/N statistics,
clusterer and candidate FIFO, and the beams share one plan, one mask and the
engine time. Every rule of the single beam applies to each beam on its own,
and a fault in one beam (a counter jump, an outage, a resynchronization,
reordering beyond the window, a storm or a fast source) costs no other beam a
spectrum, a record or a trigger.

.. list-table:: Ports at ``BEAMS = 4``
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``i_spec_tuser``
     - 50
     - [47:0] spectrum counter, [49:48] beam, both read on the first beat
   * - ``o_spec_tready``
     - 1
     - high except in reset and the cycle after it
   * - ``o_trig``
     - 4
     - one bit per beam, each with the pulse rules of *Trigger*

Spectra of the four beams interleave whole on the stream (the beats of one
spectrum are contiguous), in any order and at any relative phase. Each beam
has two spectrum slots. A complete spectrum whose beam has no free slot is
dropped and counted in ``FE_SLOT_DROP`` and in that beam's counter. This
happens only when the search holds that beam back, for example after a
counter jump or with a source running faster than the plan allows.

In the packet variant the payload header's beam id selects the beam. A frame
whose beam id is ``BEAMS`` or more is dropped after the ``PKT_PAYLOAD``
checks and counted in ``PKT_BEAM``. Each beam has its own reorder window,
deadlines, resynchronization run and 16 payload slots, and a payload to be
held that finds its beam's slots full counts in ``PKT_FULL`` and in that
beam's ``FE_SLOT_DROP``.

Records carry the beam in beat 0 bits 62:61. Each beam has its own 32-record
candidate FIFO with its own overflow flag, and the FIFOs are read out
round-robin, so records of one beam leave in the order given in *Candidate
output*, while records of different beams interleave. At ``BEAMS = 1`` the
beam field reads zero and the payload beam id is ignored.

Plan. One plan serves every beam. Validation refuses ``NDM`` above
``NDM_MAX / 4`` (``CAUSE_NDM``) and a largest delay above ``2048 / 4 - 8``
(``CAUSE_DELAY``). All beams switch at one point, the first batch boundary of
any beam at normalization after the plan was accepted. A beam caught in the
middle of a batch switches there too: its batch carries the new epoch, a
partial decimation sum is dropped if ``DECIM`` changes, and its samples of
that batch normalized before the switch fall inside the beam's blanking. Every
batch completed before the switch point is searched with the old plan.
``PENDING`` and ``BUSY`` clear once every unit has switched. Each beam is
blanked after the switch, after its own reset and after its own
resynchronization, for the same interval as the single beam.

Registers. These exist only at ``BEAMS = 4``. At ``BEAMS = 1`` their
addresses answer DECERR and the other bits read zero. ``IRQ_BEAM`` and
``BEAM_SEL`` reset to zero, writes to ``IRQ_BEAM`` and to the beam counters
are ignored with OKAY, and counter indices without a name read zero.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x004
     - ``BUILD``
     - RO
     - [11:0] ``NCHAN``, [13:12] ``BEAMS - 1``, [31:16] ``NDM_MAX``
   * - 0x00C
     - ``STATUS``
     - RO
     - [19:16] storm per beam, [23:20] blanking per beam; ``STORM`` and
       ``BLANK`` are their OR
   * - 0x01C
     - ``IRQ_BEAM``
     - RO
     - beam of the latest event of each per-beam source: [1:0]
       ``STORM_START``, [3:2] ``STORM_END``, [5:4] ``CAND_OVERFLOW``, [7:6]
       ``RESYNC``, [9:8] ``CAND_AVAIL``; of two beams in one cycle the lower
   * - 0x020
     - ``BEAM_SEL``
     - RW
     - [1:0] beam whose channels ``DEAD`` and ``SKFLAG`` show
   * - 0x200-0x3FC
     - ``BEAM_CNT[b][0..31]``
     - RO
     - counters of beam ``b`` at ``0x200 + 0x80 b + 4 i``, below

The global counters count the events of all beams. The counters of one beam
follow the global rules of saturation, clearing and read timing.

.. list-table::
   :header-rows: 1

   * - index
     - counts, for its beam
   * - 0-7
     - as global counters 0-7 (``FE_SPECTRA`` to ``FE_STRAY``)
   * - 8
     - ``FE_SLOT_DROP``
   * - 16-23
     - as global counters 36-43 (``CL_CLUSTERS`` to ``CL_STORM_HITS``)

Latency. A pulse triggers within ``W + 8`` decimated periods of its beam. The
sweep of a beam's batch can wait behind the sweeps of the three other beams,
and the 2.7 periods of the budget in *Latency* cover the sweep and that queue,
so the limit of ``FE_TIMEOUT`` is the one of a single beam. The late packets
of a beam restart its deadline only while that beam's clusterer holds no
cluster that has not yet fired.

Rates. Each beam may deliver one spectrum every ``6144 / DECIM`` cycles at
the full build, as the single beam may. Normalization takes two channels per
cycle before decimation, so four beams at ``DECIM = 8`` fit.

Tiered search
-------------

With the parameter ``TIERS = 4`` the single-beam block also searches DMs
whose delays reach past a one-tier delay line, on time-scrunched data. Tier
``k`` (0 to 3) works on samples of ``2^k`` decimated samples and on trials
``2^k`` DM steps apart, with delays counted in its own samples through the
same ``COEF``. The tiers share the delay lines, the trial rows and the
engine time, each in a part set by the plan, and one clusterer serves them
all. ``TIERS = 4`` with ``BEAMS = 4`` is not a build, and elaboration stops
on it.

.. list-table::
   :header-rows: 1

   * - build
     - ``NCHAN``
     - engines
     - ``NDM_MAX`` (rows shared by the tiers)
     - use
   * - fullt
     - 256
     - 16
     - 1,024
     - synthesis and timing (``make synth TIERS=4``)
   * - layoutt
     - 64
     - 4
     - 256
     - place and route (``make pnr TIERS=4``)
   * - testt
     - 32
     - 2
     - 64
     - tiered simulation (``make test TIERS=4``)

The ports are those of the single-beam tops. A plan of one tier with
``REGION_0 = 2048`` is searched exactly as at ``TIERS = 1``, serpentine
sweeps included, so its records, triggers and counters are those of the
single-beam build. ``DD_STALL`` is the exception, because its cycles are
counted behind time-scrunching.

Tier plan
~~~~~~~~~

The plan gains ``PLAN_TIERS`` (1 to ``TIERS``) and, per tier, ``NDM_k``,
``DM0_k`` and ``REGION_k``. ``PLAN_NDM`` and ``PLAN_DM0`` are tier 0's
``NDM_0`` and ``DM0_0``. Trial ``d`` of tier ``k`` has, in tier-``k``
samples, the delay

.. code-block:: text

   delay_k(c, d) = (COEF[c] x (DM0_k + d) + 2^15) >> 16

and sits at the one-tier trial position ``r = 2^k (DM0_k + d) - DM0_0``.
The host continues tier ``k - 1`` with ``DM0_k = (DM0_(k-1) + NDM_(k-1)) /
2``, so that the positions run on without a gap, but the block never relies
on that relation.

Tier ``k`` owns a region of ``REGION_k`` samples of every delay line,
starting at sample ``REGION_0 + ... + REGION_(k-1)``, and the rows
``NDM_0 + ... + NDM_(k-1)`` to that sum plus ``NDM_k - 1`` of the boxcar
and S/N stages. Validation forms each planned tier's largest delay
``(COEF_max x (DM0_k + NDM_k - 1) + 2^15) >> 16``, one tier after another,
and checks the causes in this order, the first failing one refusing the
plan:

.. list-table::
   :header-rows: 1

   * - cause
     - code
     - condition
   * - ``DECIM``
     - 2
     - ``DECIM`` outside 1..8
   * - ``TIERS``
     - 10
     - ``PLAN_TIERS`` outside 1..``TIERS``
   * - ``NDM``
     - 3
     - an ``NDM_k`` of a planned tier not a multiple of 16 in 16..``NDM_MAX``
   * - ``ROWS``
     - 8
     - the ``NDM_k`` of the planned tiers sum to more than ``NDM_MAX``
   * - ``REGION``
     - 9
     - a ``REGION_k`` of a planned tier not one of 256, 512, 1,024 and
       2,048, or the planned regions sum to more than 2,048
   * - ``NORM``, ``SK``, ``WINDOW``, ``RATE``
     - 5, 4, 6, 7
     - as in *Plans*
   * - ``DELAY``
     - 1
     - a planned tier's largest delay + 8 > ``REGION_k``

Fields of tiers at or above ``PLAN_TIERS`` are kept but not checked or
used. Validation takes 18 cycles longer for each planned tier after the
first, so a one-tier plan is validated in the time of the one-tier build.

As an example, take regions of 256, 256, 512 and 1,024 samples and 160,
80, 240 and 480 trials, with ``DM0`` of 0, 80, 80 and 160 from the
continuation rule. With a largest ``COEF`` of 102,220 (1.5597 samples per
DM step) the largest delays are 248, 248, 498 and 997 tier samples, so
every tier fits its region with the margin of 8, and tier 3 reaches 997 x
8 = 7,976 decimated samples against 2,040 for a one-tier plan. With the
sweep length of *Dedispersion*, section *Tiers*, the plan's sweeps take
about 21.4% of the engine time at one decimated spectrum per 6,144 cycles.
That figure has not been measured.

No plan reaches past ``(1024 - 8) x 8 = 8128`` decimated samples. The three
lower regions take at least 768 samples, so tier 3's region is at most
1,024, and its largest delay at most 1,016 tier-3 samples.

Registers. The tier block exists only at ``TIERS = 4``. At ``TIERS = 1`` its
addresses answer DECERR and read zero, and only one tier exists. Its words
are ``RW plan`` registers, refused while ``BUSY`` as the others are, except
the read-only words (the largest delays and 0x804). ``MAX_DELAY`` reads
tier 0's largest delay. ``BUILD`` reads [11:0]
``NCHAN``, [13:12] zero, [15:14] ``TIERS - 1`` and [31:16] ``NDM_MAX``, and ``STATUS`` [23:20] gives the blanking of each tier, with
``BLANK`` their OR.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x800
     - ``PLAN_TIERS``
     - RW plan
     - 1
     - [2:0] tiers of the plan, 1..4
   * - 0x804
     - reserved
     - RO
     - 0
     - reads zero, writes ignored (tier 0's ``DM0`` is ``PLAN_DM0``)
   * - 0x808
     - ``PLAN_REGION_0``
     - RW plan
     - 2,048
     - [11:0] region of tier 0, samples
   * - 0x80C
     - ``TIER_MAX_DELAY_0``
     - RO
     - 0
     - [15:0] tier 0's largest delay, equal to ``MAX_DELAY``
   * - 0x800 + 16k, k = 1..3
     - ``PLAN_NDM_k``
     - RW plan
     - 0
     - [10:0] trials of tier ``k``
   * - 0x804 + 16k
     - ``PLAN_DM0_k``
     - RW plan
     - 0
     - [15:0] first trial of tier ``k``, in its DM steps
   * - 0x808 + 16k
     - ``PLAN_REGION_k``
     - RW plan
     - 0
     - [11:0] region of tier ``k``, samples
   * - 0x80C + 16k
     - ``TIER_MAX_DELAY_k``
     - RO
     - 0
     - [15:0] largest delay of tier ``k`` in its samples, formed by every
       validation, zero for tiers 1 to 3 at or above ``PLAN_TIERS``

Time-scrunching
~~~~~~~~~~~~~~~

Tier 0 is the cleaned 4-bit data of *RFI excision*. With ``t`` the sample
time counted from the first plan without wrapping, tier-``k`` sample ``j``
covers the decimated samples ``2^k j`` to ``2^k j + 2^k - 1``, so the tier
grids are fixed to the sample time through plan switches and
resynchronizations. Its value in channel ``c`` is formed from the sum ``S``
of the ``2^k`` cleaned samples of that channel:

.. code-block:: text

   q_k = clip((S x M_k + 2^(F_k - 1)) >> F_k, -8, 7)

   k    M_k   F_k
   1    181   8      (181 / 256 close to 1 / sqrt(2))
   2      1   1
   3    181   9

``>>`` is an arithmetic shift, so the rounding is half up. A tier sample is
a fill when any of its decimated samples was, and restarts when any of them
restarted. It carries the plan epoch and the spectrum counter of its last
decimated sample, and its time is ``j mod 2^32``. Only the tiers of the plan
in force are formed. A tier's data pass through the same delay lines,
boxcars and S/N stages as tier 0's, in its own region and rows.

Plan switch. When the plan in force or the new one has more than one tier,
normalization switches only at a sample time that is a multiple of ``4 x
2^(T-1)``, ``T`` the larger tier count, so no tier sample or batch of four
tier samples straddles the switch. With one tier on both sides the switch
comes at the next multiple of 4 as in *Plans*. The first plan after reset
starts at time 0.

Sweeps. A batch of tier ``k`` is four tier samples ``4b`` to ``4b + 3``.
Batches are swept in the order in which they complete, so old-epoch batches
always go first. With two or more tiers in the plan every sweep runs its
trials upward, and with one tier the sweeps stay serpentine. A sweep
reads only its tier's region, which wraps on its own.

Blanking. Each tier is blanked as in *Plans* for its own largest delay plus
16 samples and ``SNR_WARM`` batches, counted in its own samples and batches,
after a plan switch, after reset and after a tier sample that restarted.
``SNR_BLANKED`` counts the blanked batches of every tier.

Clustering and records
~~~~~~~~~~~~~~~~~~~~~~

One clusterer, release queue and candidate FIFO serve all tiers, with the
rules of *Clustering and trigger* applied on common axes. A hit of tier
``k`` at tier time ``j`` and trial ``d`` has

.. code-block:: text

   time      tau = 2^k j + 2^k - 1          (mod 2^32, decimated samples)
   position  r   = 2^k (DM0_k + d) - DM0_0   (one-tier trials)

and is a friend of a cluster when ``tau`` is within ``W x 2^k`` of the
cluster's span and ``r`` within ``DMWIN x 2^k`` of its position range, the
one-tier rule with the hit's own windows. Of two members with equal S/N and
time the one at the lower position is better, and at the same position the
one of the lower tier.

Each tier has a searched time ``S_k``, the last decimated sample of its last
swept batch, ``2^k (4b + 4) - 1`` after batch ``b``. A cluster waits on tier
``k_c``: the highest tier among its members, or the tier above it when that
tier is planned and the cluster's highest position + ``DMWIN x 2^(k+1)``
reaches that tier's lowest position ``2^(k+1) DM0_(k+1) - DM0_0``. At every
batch end a cluster fires when ``first + W x 2^(k_c)`` is not after
``S_(k_c)`` and closes when ``last + W x 2^(k_c)`` is not after it. The
horizon is the earliest of every planned tier's ``S_k + 1``, the earliest
first time of the open clusters and a storm's start. A tier that the new
plan drops counts as searched without bound from the first batch of the new
plan, which is swept after the last old-epoch batch of every tier, so its
clusters fire and close at the next batch end. A tier that the new plan adds
starts with ``S_k`` one before the switch time. The storm detector counts
every sweep as a batch, and a storm record takes the time of its first
batch's lane 0.

Records leave in ascending best time across the tiers, with ties to the
lower position and then the lower tier. A record gives the best member's
tier, its trial ``d`` within the tier, its width code in tier samples and
its spectrum counter, and the lowest and highest position of the cluster,
each clipped to 0..8,191.

.. list-table:: Record fields at ``TIERS = 4``
   :header-rows: 1

   * - beat, bits
     - field
   * - 0, 62:61
     - tier of the best member (the beam field, which has no beam here)
   * - 0, 57:48
     - trial of the best member within its tier
   * - 0, 60:58
     - width code of the best member, in its tier's samples
   * - 1, 49:40 and 39:37
     - lowest position, bits 9:0 and 12:10
   * - 1, 59:50 and 62:60
     - highest position, bits 9:0 and 12:10

The other fields are those of *Candidate output*. The high bits of the
positions sit where the one-tier record has zeros, so a tier-0 record with
positions below 1,024 has the one-tier layout.

``o_trig`` stays one bit and pulses once per cluster. A cluster triggers
within ``W + 8`` sample periods of the tier it waits on (``2^(k_c)``
decimated periods each) after the last spectrum of its sweep. A cluster
of tier ``k`` that waits on no other tier therefore triggers within
``W + 8`` of tier ``k``'s periods, and a cluster across or near a tier
boundary within ``W + 8`` periods of the coarser tier.

Reset
-----

Reset clears every control register of the block, the shadow plan and
front-end settings to their reset values, counters, interrupt status, the
sequence state of the front end and the epoch. RAM contents are not cleared
and are never relied on: the ``COEF`` words keep whatever they held. After
reset no plan is active. A transfer offered in the first cycle after reset
waits one cycle for ``ready`` and is then taken normally.

Reset does not stop a RAM access granted in the cycle in which ``i_rst_n``
first falls.
A ``COEF`` write whose AW and W beats were both taken before reset therefore
lands if the ``COEF`` port was free in that cycle, and is dropped if the plan
load, validation or a ``COEF`` read still held it off. It gets no response
in either case.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - AXI read and write of the same register in one cycle
     - the read returns the value before the write
   * - counter read and increment in one cycle
     - the read returns the value before the increment
   * - ``CNT_CLEAR`` and an increment in one cycle
     - the counter reads 1 afterwards
   * - counter read and ``CNT_CLEAR`` in one cycle
     - the read returns the value before the clear
   * - reset and an increment in one cycle
     - the counter is 0 after reset, so an event in a reset cycle is not
       counted (``CYCLES`` counts from the first cycle after reset)
   * - interrupt event and its W1C clear in one cycle
     - the bit stays set
   * - shadow plan write or APPLY while ``BUSY``
     - refused with SLVERR, counted, nothing changes
   * - ``COEF`` read while validation or the dedispersion plan load reads ``COEF``
     - the AXI read waits and returns the stored word
   * - AW and W beats in either order or together
     - the write takes place when both have arrived
   * - two clusters due to fire in one cycle
     - two pulses, separated by at least one low cycle
   * - two records ready for the release queue in one cycle
     - sent in ascending best time, ties to the lower DM index (at
       ``TIERS = 4`` the ties of *Clustering and records*)
   * - ``TIERS = 4``: batches of several tiers completed by one decimated sample
     - swept in ascending tier
   * - ``BEAMS = 4``: records of several beams waiting for the candidate stream
     - the beams' FIFOs are read round-robin, one record at a time, so the
       order across beams is free and the order within a beam is kept
   * - ``BEAMS = 4``: triggers of several beams in one cycle
     - each bit of ``o_trig`` pulses on its own
   * - ``BEAMS = 4``: events of one counter from several beams in one cycle
     - the global counter adds them all, each beam's counter adds its own
   * - ``BEAMS = 4``: events of one interrupt source from several beams in one cycle
     - the status bit is set once and ``IRQ_BEAM`` shows the lowest of those beams
   * - ``BEAMS = 4``: complete spectra of several beams waiting for normalization
     - taken round-robin among the beams that have staging room, so the order
       across beams is free
