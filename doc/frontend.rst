Front end and normalization
===========================

The stream front end (``igz_srx``) turns the input AXI4-Stream into a clean
spectrum stream, one channel per transfer, with gaps and timeouts filled by
flagged spectra. The normalizer (``igz_norm``) decimates that stream, keeps
per-channel running statistics and requantizes every decimated power to a
signed 4-bit sample. What is seen at the block's ports (spectrum format,
sequence rules, watchdog, counters, plans) is in the *Iguazu-FRB interface
specification*. This note adds what a bit-exact model of the two units needs
and the details that the interface leaves open.

Stream front end
----------------

Slots and flow
~~~~~~~~~~~~~~

We store each incoming spectrum in one of two spectrum slots (flops,
``NCHAN`` bytes each). A spectrum is classified in the cycle of its last beat,
using the counter taken from ``tuser`` on its first beat. An accepted spectrum
is committed to its slot at once and the next spectrum goes to the other
slot. ``o_spec_tready`` is low only in reset, in the first cycle after it, and while the slot to be written
next is still committed, that is while both slots are full. A dropped
spectrum (short, long, late or stray) frees its slot at once, so it never
costs a cycle of ``tready``.

Every spectrum leaving the front end is either the contents of a slot or a
fill. Fills need no slot. They are made on the output side, in order, when
their turn comes. The output sends one channel per cycle while
``i_spec_ready`` is high, with no idle cycle between spectra.

Order of the output
~~~~~~~~~~~~~~~~~~~

Every decision (an accepted spectrum, a gap fill, a watchdog fill) is placed
in one ordered queue, and spectra leave in the order of their decisions:

* the fills owed to the watchdog before an accepted spectrum was classified,
* then the gap fills of that spectrum (``N .. s-1``),
* then the spectrum itself.

Watchdog fills made after the last accepted spectrum wait behind it. The
counter of a fill is the next counter of the output, which is the counter of
the previous spectrum sent plus one. After a resynchronization the watchdog
fills still owed from the old numbering go out first with their old counters,
then the resynchronized spectrum with its own counter and the ``resync`` flag.
The first spectrum after reset has no ``resync`` flag.

A fill carries zero powers, the ``fill`` flag and its counter. ``FE_GAP_FILL``
counts each gap fill as it starts on the output. ``FE_TIMEOUT_FILL`` counts a
watchdog fill when the watchdog makes it, so it counts fills still waiting
behind a stalled output.

Classification
~~~~~~~~~~~~~~

The sequence table of the interface is applied first, and the resynchronization
run is consulted only for a counter that falls under its last row. A counter
inside ``N - 8 .. N + GAP_FILL_MAX`` therefore always follows the table, even
when it also continues an open run (it then clears the run, as any spectrum
that does not extend the run does). A late or duplicate spectrum clears the
run too.

The spectrum that completes a run is counted in ``FE_RESYNC`` and in
``FE_SPECTRA``. Every accepted spectrum, including the first after reset and
one preceded by gap fills, counts once in ``FE_SPECTRA``. A long spectrum
counts in ``FE_LONG`` at its beat ``NCHAN/8``, where it is found, and the
discarding then goes on up to its ``tlast``. A reset in the middle of a
spectrum clears the beat count, so the remaining beats of that spectrum are
taken as a new, short spectrum.

Watchdog timing
~~~~~~~~~~~~~~~

The watchdog timer is loaded with ``FE_PERIOD + FE_TIMEOUT`` in the cycle
that classifies a complete spectrum (the cycle of its last beat, ``L``), and
counts down by one per cycle. An accepted spectrum always loads it. A
spectrum dropped as late, duplicate or stray loads it only when
``i_trig_pending`` of its beam is low in cycle ``L``. When a fill is made in
the cycle of a load, the load wins. The timer reaches zero in cycle
``L + 1 + FE_PERIOD + FE_TIMEOUT``, which is the due time plus
``FE_TIMEOUT``. In every cycle in which the timer is zero, the watchdog is on
and allowed to continue, and no spectrum is accepted in that same cycle, a
fill for ``N`` is made. The timer is then loaded with ``FE_PERIOD - 1``, so the next fill follows ``FE_PERIOD``
cycles later. A spectrum whose last beat comes in the cycle that the timer
reaches zero is still accepted.

The front-end settings are registered on entry, so a write takes effect
one cycle later. Writing a nonzero ``FE_PERIOD`` while the watchdog is off
loads the timer with ``FE_PERIOD + FE_TIMEOUT``, so a fill is never made at
once when the watchdog is switched on.

The timer does not count, and no fill is made, in cycles in which
``o_spec_tready`` is low. A stall caused by the search therefore never turns
spectra waiting at the input into fills. When the watchdog has to wait (its fill limit is reached), the timer
stays at zero, and a fill is made as soon as the limit allows again, for
example when ``i_trig_pending`` rises.

While a cluster waits to fire, a dropped spectrum leaves the timer alone, so
the fills of an outage keep ``FE_PERIOD`` spacing and the data that the
cluster waits for are not held back by the source's late copies. A dropped
spectrum that ends in the cycle of a fill then leaves the fill's reload of
``FE_PERIOD - 1`` in place. ``i_trig_pending`` comes from a register in the
clusterer and is read in the same cycle as by the fill limit, so the restart
costs one gate on the timer's load select. The assertion
``a_no_restart_while_pending`` checks that such a spectrum never raises the
timer.

A spectrum that is being received when a watchdog fill for its own counter
is made carries on into its slot. When it ends it is classified against the
new ``N`` and dropped as late. A spectrum that ends in the cycle of a watchdog
fill and is not accepted (late, short, long or stray) is classified against
``N`` before the fill.

The limit on fills in a row uses a count of watchdog fills since the last
accepted spectrum, saturating at 8,191. The watchdog may make a fill while
that count is below ``GAP_FILL_MAX`` (values above 8 act as 8), while
``i_trig_pending`` is high, or, with a plan active, while the count is below
``DECIM x (W + 8)``. The count and this test sit in ``igz_fill_limit``, which
the packet window uses as well. The product is formed from the plan in force, which the core copies from the shadow when a plan switch completes, so shadow writes and a pending plan do not change it. The watchdog also waits while 32,768 or more of
its fills wait behind the last accepted spectrum. The watchdog is off until the first
spectrum after reset has set ``N``.

Packet parser
-------------

In the packet variant ``igz_prx`` takes the place of ``igz_srx``. Its parser
(``igz_prx_parse``) checks every frame, realigns the channel powers and writes
them into a payload slot, and its reorder window (``igz_prx_win``) owns the
slots and applies the sequence rules. The parser takes one beat per cycle and
never stalls. ``o_frame_tready`` comes straight from a register that is low in
reset and in the first cycle after it.

.. list-table:: Parser to window
   :header-rows: 1

   * - signal
     - meaning
   * - ``i_free_valid``, ``i_free_slot``
     - a free slot exists, and which one (from the window)
   * - ``o_claim``
     - the parser takes the offered slot for the current frame
   * - ``o_wr_valid``, ``o_wr_word``, ``o_wr_data``
     - one payload word of the claimed slot, in the layout of the stream input
   * - ``o_done``
     - one pulse per frame, with the decision below
   * - ``o_done_ok``
     - the frame passed every check
   * - ``o_done_claimed``
     - a slot was claimed for the frame
   * - ``o_done_seq``
     - the low 48 bits of the sequence number

Checks
~~~~~~

Every beat is registered on entry. A beat count, saturating at 255, gives its
position in the frame, and the header fields sit at fixed beats:

.. list-table::
   :header-rows: 1

   * - beat
     - bytes
     - fields
   * - 1
     - 8-15
     - EtherType, version and IHL, first checksum word
   * - 2
     - 16-23
     - total length, fragment field, protocol, four checksum words
   * - 3
     - 24-31
     - four checksum words, destination address bits 31:16
   * - 4
     - 32-39
     - destination address bits 15:0, port, UDP length, last checksum word
   * - 5
     - 40-47
     - magic, payload version
   * - 6
     - 48-55
     - channel count, sequence bits 47:16
   * - 7
     - 56-63
     - sequence bits 15:0, channels 0 to 5

Each field is compared while its beat is in the input register, and only its
pass flag is kept. The header checksum is summed as the beats pass. The words
of one beat go into a partial sum, the partial sums are accumulated in 20
bits, and the accumulator is folded once and compared with ``0xFFFF``. The
second end-around add is left out because a carry out of the fold leaves at
most 8 in the low half. The checksum flag is ready four cycles after beat 4
reaches the input register, which is no later than one cycle after beat 7.

At the last beat we register the frame length (eight bytes per earlier beat
plus the set ``tkeep`` bits). In the next cycle the length limits and the
field flags form a vector of failed rules, and in the cycle after that the
first failed rule, in the order of the interface, selects the ``PKT_*`` pulse.
The decision leaves the parser exactly four cycles after the cycle in which
the last beat is taken. The next frame changes its first field flag two
cycles after the flags are read, so frames of one beat each, back to back,
are all decided. Length rule 9 tests the length against ``58 + NCHAN``. A
frame whose total length field differs from ``44 + NCHAN`` already fails that
rule, so this is the same as testing against 14 plus the field.

Slot claim and payload
~~~~~~~~~~~~~~~~~~~~~~

One cycle after beat 7 reaches the input register the sequence number is
complete. The parser raises ``o_claim`` in that cycle together with
``i_free_valid``, so the window marks the slot it is offering. A claim is
made only when

* the frame has a beat after beat 7,
* every field check except the checksum has passed, and
* ``i_free_valid`` is high in that cycle.

There is no second attempt. A frame that finds no free slot runs on to its
decision with ``o_done_claimed`` low, and the window counts it as
``PKT_FULL`` if it is valid and to be held. The claim does not wait for the
MAC error, the frame length or the checksum, so a frame that fails only
those holds its slot until the window frees it at the decision.

Payload word ``k`` (channels ``8k`` to ``8k+7``) is made of bytes ``58+8k`` to
``65+8k``, that is the upper six bytes of beat ``7+k`` and the lower two of
beat ``8+k``. It is written one cycle after beat ``8+k`` reaches the input
register, for ``k`` below ``NCHAN/8`` and only while the frame holds a claim.
Bytes after the last word are never written. A frame that ends early leaves the
rest of its slot unwritten and is dropped as ``PKT_LENGTH``.

Reset
~~~~~

Reset clears the beat count, the field flags and the decision pipeline, so a
frame whose decision has not yet left the parser gets none. The beat taken
at the edge that first samples reset is dropped. After reset the first beat
taken starts a frame, and the tail of a cut frame is checked as a frame of its
own.

The unit testbench (``dv/unit/prx_parse``) checks every decision, claim and
payload word against a byte-level reading of the frame rules. It covers every
drop cause alone and in pairs, the length limits (57, 58, 1,518 and 1,519
bytes, and frames past 2,048 bytes), ``tlast`` on the first beat, back-to-back
frames, slots that are not offered, reset in mid-frame and during a decision,
and 600 random frames with gaps, random offers and random resets.

Reorder window
--------------

The reorder window (``igz_prx_win``) owns the 16 payload slots, applies the
sequence rules of the interface and sends spectra to the core in exactly the
format of the stream front end. The slots are one single-port RAM of
``16 x NCHAN/8`` words of 64 bits, addressed by slot and word. Parser writes
always take the port.

``igz_prx_win`` connects three units, and the sequence unit holds the
deadline unit:

.. list-table::
   :header-rows: 1

   * - unit
     - contents
   * - ``igz_prx_slots``
     - busy flags of the slots, the slot offer and the open claim
   * - ``igz_prx_seq``
     - decision pipeline, classification, ``E``, the line of numbers, the
       number and resynchronization flag stored for each slot, counter events
   * - ``igz_prx_deadline``
     - the deadline of ``E`` and the fill limit (``igz_fill_limit``)
   * - ``igz_prx_release``
     - release queue, payload RAM, prefetch and output

The front-end settings of the window (the hold-timeout sums, ``GAP_FILL_MAX``
and ``RESYNC_RUN``) are registered in ``igz_prx_settings``, outside the
window. At ``BEAMS = 4`` one copy serves the four windows.

.. list-table:: Parameters (only the proof changes the last four)
   :header-rows: 1

   * - parameter
     - value
     - meaning
   * - ``NCHAN``
     - build
     - channels per spectrum, a power of two of at least 16
   * - ``WINDOW``
     - 8
     - numbers held from ``E`` on
   * - ``SLOTS``
     - 16
     - payload slots
   * - ``GAP_LIMIT``
     - 8
     - largest ``GAP_FILL_MAX``
   * - ``SEQ_W``
     - 48
     - bits of the sequence number kept

Decisions
~~~~~~~~~

``o_done`` comes four cycles after the last beat. The parser outputs are
registered in the cycle after it, the difference ``s - E``
and the match with the open resynchronization run are formed in the next, and
the decision is taken two cycles after ``o_done``. Every valid packet is
classified in this fixed time, whatever the window is releasing. A valid
frame is at least 90 bytes long, so valid packets come at least 12 cycles
apart, and the window relies on at least ``max(GAP_LIMIT + 1, WINDOW)``
(9) cycles.

The numbers are kept in a line of 32 entries, each with a held bit, a timeout
mark and a slot index. The window is the eight entries from ``E`` on. A
decision moves ``E`` in one cycle past every number that leaves the window:
the numbers passed by a slide, the held numbers that follow, and the numbers
flushed by a resynchronization. These numbers stay in the line below ``E`` and
enter the release queue one per cycle, as data if held and as fills if not.
A decision therefore costs one cycle however many numbers it releases, and
the line below ``E`` never holds more than ``WINDOW + max(GAP_LIMIT + 1,
WINDOW)`` (17) numbers, which leaves the window clear of them.

``FE_LATE``, ``FE_STRAY``, ``FE_RESYNC`` and ``PKT_FULL`` count at the
decision. ``FE_SPECTRA``, ``FE_GAP_FILL`` and ``FE_TIMEOUT_FILL`` count as the
number enters the release queue, at most 17 cycles after its decision. A
packet that a resynchronization flushes is counted as data in
``FE_SPECTRA``, and the packet that completes the run counts in both
``FE_RESYNC`` and ``FE_SPECTRA``.

Hold timeout
~~~~~~~~~~~~

The deadline of ``E`` is its due time plus ``FE_TIMEOUT``. We keep the time
left to it in two parts, a timer and a count of whole periods owed, so the
deadline is ``timer + owed x FE_PERIOD`` cycles away. The timer counts down
by one per cycle, and at zero it is reloaded with ``FE_PERIOD - 1`` while a
period is owed. Every event that moves ``E`` sets both parts in the cycle
after it, from the table below, so the due-time rule of the interface needs
no multiplier. Here ``t`` is the decision or fill cycle and ``m`` is the
number of numbers sent on. The window runs six cycles behind the ports. A
packet whose last beat is taken in cycle ``L`` is decided in cycle ``L + 6``,
and the fill for a deadline ``d`` of the interface is made in cycle ``d + 6``
or later, so each deadline of the table is the interface's plus six cycles.

.. list-table:: Deadline of the new ``E``
   :header-rows: 1

   * - event at cycle ``t``
     - deadline
     - timer, owed
   * - the packet numbered ``E`` arrives
     - ``t + FE_TIMEOUT + m x FE_PERIOD``
     - ``FE_PERIOD + FE_TIMEOUT - 1``, ``m - 1``
   * - timeout fill
     - ``t + m x FE_PERIOD``
     - ``FE_PERIOD - 1``, ``m - 1``
   * - slide, first packet after reset, resynchronization
     - ``t + FE_PERIOD + FE_TIMEOUT``
     - ``FE_PERIOD + FE_TIMEOUT - 1``, 0
   * - late packet with ``1 <= E - s <= M``, no period owed, no cluster
       waiting to fire
     - ``t + FE_PERIOD + FE_TIMEOUT``
     - ``FE_PERIOD + FE_TIMEOUT - 1``, 0
   * - packet held ahead of ``E``, duplicate of a held one, stray, or any
       other late packet
     - unchanged
     - unchanged

A fill is made at the deadline of ``E``, or later when it has to wait, and
its row counts from the cycle in which it is made. Held numbers
sent along with ``E`` keep the chain of due times one period apart, and only a
slide or a resynchronization takes the due time from the last beat of its
own packet. The timer and the count are loaded only at these events and at each period owed, so a
write of the settings never changes a load already made. The sums of the
hold-timeout settings are formed over four register stages behind the
register, so a write that takes effect in cycle ``c`` reaches the loads in
cycle ``c + 5``, and writing a nonzero ``FE_PERIOD`` while the watchdog is
off loads ``FE_PERIOD + FE_TIMEOUT`` in that cycle, which puts the deadline
at ``c + 6 + FE_PERIOD + FE_TIMEOUT``. ``FE_PERIOD - 1``, which a fill and
each period owed load, takes only two stages and reaches its loads in cycle
``c + 3``. These are window cycles, so at the ports they are the
``c - 1``, ``c - 3`` and ``c + FE_PERIOD + FE_TIMEOUT`` of the interface.

A timeout fill for ``E`` is made in the first cycle at or after its deadline in
which

* no valid packet is between its ``o_done`` and its decision,
* the numbers of the last decision have all entered the release queue,
* the fill limits of the stream input allow it, with ``wd_run`` cleared by
  every decision that sends a packet as data, and
* fewer than 32,768 fills wait at the end of the release queue.

A packet whose ``o_done`` comes in the cycle of the deadline or in the two
cycles before it, that is whose last beat comes at the interface's deadline
or up to two cycles after it, is therefore still classified first. While a
fill waits, the deadline stays at the current cycle, so the next fill follows
one ``FE_PERIOD`` after the one that is finally made. As on the stream input, a fill made while later numbers
are held releases them at once.

The count ``wd_run`` of ``igz_fill_limit`` is also the ``R`` of the late rule.
A fill that sends held numbers along is passed to it as a clear alone, so the
count is zero after it, as the interface asks. No fill is made between a
decision and the moment its numbers have left, so this count and one cleared
as the data enter the release queue agree whenever a fill is decided.

``M``, the filled numbers just below ``E`` that a late packet may still
restart from, is a second 13-bit count in ``igz_prx_deadline``. It is set
at the decision from the numbers that the decision sends, so a packet
decided while those numbers still leave the line one per cycle already sees
the new value. A timeout fill adds one and a packet sent as data clears it,
as for ``wd_run``. A slide sets it to the fills it sends after its last
data, or adds all of its fills when it sends none, and gives zero when the
held numbers sent behind the fills reach past them. A resynchronization ends
with data and clears it. ``M`` therefore exceeds ``R`` after a slide that
sends fills, and a restart by ``s`` loads it with ``E - 1 - s``. A late
packet restarts the deadline when ``M`` reaches it, no period is owed and
``i_trig_pending`` is low. Any other late packet leaves
the timer, the periods owed and ``M`` as they were. The restart tests for a
period owed and not for a running timer, so it also restarts a deadline that
has passed while its fill waits. At four beams each window has its own ``M``
and its own bit of ``i_trig_pending``, the bit that also lifts its fill limit.

The interface completes a resynchronization run only after a timeout fill
since the run began. We count a deadline of ``E`` that passes since the run
began in the same way, whether the fill is made or waits at the fill limit.
After an outage longer than the fill limit the watchdog makes no more fills,
and a source that restarts its numbering would otherwise never be taken.

Release queue and read-out
~~~~~~~~~~~~~~~~~~~~~~~~~~

The release queue is a FIFO of data slots. Each slot carries the number of
fills queued just ahead of it, and a tail count holds the fills after the last
data slot. The output starts a fill whenever fills are ahead, and a data
spectrum when its first word has been fetched. The count of a fill is the
count of the previous spectrum plus one, and a data spectrum carries the
count stored with its slot. Spectra leave one channel per cycle while
``i_spec_ready`` is high, as from the stream front end.

Payload words are read ahead into a four-word buffer in cycles without a
parser write. The RAM output goes straight into a register, so a word reaches
the buffer three cycles after its read. A write burst of ``NCHAN/8`` words
stops the reads, and the buffer covers 32 channels of it, so a burst costs a
few idle cycles at most. A slot is freed when the last channel of its
spectrum is taken, or at the decision when its packet is not held. The slot
offered to the parser is the lowest free one, and it is registered.

Timing
~~~~~~

The 48-bit arithmetic is kept off the decision path, because synthesis builds
wide adders as ripple chains. ``s - E`` is formed by carry select: the low
eight bits are subtracted and the upper 40 are only compared with those of
``E``, ``E + 1`` and ``E - 1``. The neighbours come from flags of all-ones and
all-zeros bytes of ``E``, registered in the cycle after ``E`` moves. An
advance writes the low byte of ``E`` at once and adds its carry to the upper
part in the next cycle. ``E`` never moves in two cycles in a row, and never in
the cycle before a packet reaches the subtraction, so neither the flags nor
the upper part are read while stale. ``s + 1`` and the count of the next fill
take their carries from byte flags registered a cycle earlier in the same way.
The window's held bits are also kept in a register aligned to ``E``, and the
timer's zero flag is registered beside it.

The late reach of the fill run, ``E - R <= s < E``, is found in the same stage
as ``s - E``. ``E - 1 - R`` over the low 16 bits is registered in every cycle
from ``E`` and ``R``, which never change in the cycle before a packet reaches
the compare nor up to its decision. The stage then subtracts the low 16 bits
of ``s`` from it and compares them with those of ``E`` side by side, and
compares the upper 32 bits of ``s`` with those of ``E`` or of ``E - 1``, taken
from the all-zeros flags. ``R`` is at most 8,191, so 16 bits hold every run.
The reach of a restart is found beside it in the same way, from ``E - 1 -
M`` registered in every cycle, and shares the compare of the upper 32 bits.
The stage also registers the low 16 bits of ``E - 1 - s``, so a restart only
selects a registered value into ``M``, and the decision path gains an AND
term and that multiplexer. The fills of a slide come from a priority encode
of the held window positions that leave, found from the registered window
and position, and ``M`` plus that count and ``M`` plus one are both formed
from registers. The decision only selects among them.

Synthesis of ``igz_prx`` at ``NCHAN = 256`` against the slow-corner library,
with ideal clocks and before repair, met the 10.4 ns clock with 0.07 ns of
slack and no failing endpoint before the window was split into its present
modules, and this unit run was not repeated after the split, which kept every
register. The worst path ran from the release queue read pointer through the
head fill count to ``slot_fills_r``. The unit run was not repeated after ``M``
was added, nor after it took the fills of a slide. The unit has not been
placed on its own.
The whole packet top is timed by ``make synth VARIANT=pkt``.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/prx_win``) drives the parser side directly and
checks every spectrum, its count, flags and powers, the slot offer in every
cycle and the seven counters against a reference of the packet rules written
in the testbench. It runs with ``NCHAN = 32`` through these sequences: in
order, reorder inside and beyond the window, duplicates, slides with fills, a
large jump, a restart from 0, held packets flushed by a resynchronization, bad
frames with and without a claim, backpressure on the output, ``PKT_FULL`` with
the output stalled, releases draining while packets arrive at line rate, a
short fill range with ``RESYNC_RUN = 0``, single, adjacent and displaced
losses under the hold timeout, stale packets between live ones, an outage to
the fill limit followed by a source restart, the plan limit on fills in a
row, a source slower than ``FE_PERIOD`` followed by a swapped pair under the
hold timeout, loss of the first packets after reset, reset in mid-traffic,
a pause of the source with its numbering unchanged, a slide set off by an
early packet with ``FE_TIMEOUT`` below ``FE_PERIOD``, a late packet while
periods are owed, a stray and a duplicate of a held number just before a
deadline, a stale copy of a filled number that arrives twice, a duplicate of
a number sent as data just before the deadline of a lost ``E``, late packets
while ``i_trig_pending`` is high and the first one after it falls, a slide
that sends a fill, a held number and a fill, followed by the source's copies
of both fills, a slide of fills on top of a timeout fill, and 200 random
packets with and without the timeout. The four-beam bench
(``dv/unit/prx_beams``) runs a pause and an early slide in two beams while
the other two stay in step. In both benches the early slide costs no timeout
fill, because the source's copies of the numbers it filled restart the
deadline. A second timed phase gives each beam one of the
restart rules at the same time: the stale copy in beam 0, the duplicate of a
sent number in beam 1, and a pause in beams 2 and 3 with the pending trigger
high in beam 2 alone. A third timed phase gives beam 1 the slide of a fill, a held
number and a fill, and beam 3 the slide of fills on a timeout fill, while
beams 0 and 2 stay in step. The counts of late packets and fills that these
directed phases expect are worked out from the interface rules in the
testbench.

The invariants of the window are concurrent assertions in the RTL, written as
one expression each so that the proof takes the same text. Each stands in the
unit whose state it checks, and those that join units (slot ownership and
the counts along the release queue) stand in ``igz_prx_win``. They state that
every slot in use has exactly one owner, that every held entry carries the
number of its place in the line, that numbers enter the release queue and
leave the output in order, that a fill never takes the number of a held
packet, that a value registered a cycle late is never read while stale, and
that every valid packet is either taken or counted under exactly
one drop cause (``FE_LATE``, ``FE_STRAY`` or ``PKT_FULL``). Further ones
state that the staged late reach and restart reach agree with a plain
subtraction, that a late packet restarts the deadline only when ``1 <= E - s
<= M``, only the last interval of its chain and never while
``i_trig_pending`` is high, that a restart leaves ``M`` at ``E - 1 - s`` and
any other late packet leaves the deadline and ``M`` unchanged, that ``M``
equals the count of fills just below ``E`` (those in the line above its last
held entry, and those drained since the last data when none is held there)
until a late packet restarts, and never exceeds it, that the encode of a
slide finds a held number exactly when the slide sends data, that a stray or
a duplicate of a held number moves no
deadline, and that a packet sent as data leaves the fill run at zero. ``make formal``
proves them for all time with SymbiYosys, by k-induction of depth 3, at a
window of 2 and of 4 with twice as many slots, ``GAP_LIMIT`` equal to the
window, ``NCHAN = 16`` and 6- and 7-bit sequence numbers. The proof drives
the parser side with every legal sequence from reset, valid packets at least
``max(GAP_LIMIT + 1, WINDOW)`` cycles apart, and any settings with
``FE_PERIOD`` and ``FE_TIMEOUT`` below 8. At these widths the late reach and
the restart reach are cut to 15 and 31 numbers below ``E``, so that they stay
clear of the window.
It leaves out reset after the first cycle and the payload data, which the RAM
is cut out for. The window-4 task
took 6.3 minutes of process time once ``M`` took the fills of a slide, and
15 minutes with the earlier ``M``.

Normalizer
----------

Norm takes one channel per cycle for as long as its output is taken. The
pipeline never stalls. Its samples enter a 32-entry output FIFO, and
``o_spec_ready`` is high (from the second cycle after reset) while that FIFO
holds 16 entries or fewer, which leaves room for every channel in flight. Under a long output
stall, input is therefore refused about 16 cycles after the output stops.

Plans and decimation groups
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A decimation group is ``DECIM`` consecutive input spectra. A new group starts
with the first spectrum after the previous group is complete, and with every
spectrum marked ``resync``, which discards a partial group. The decision that
starts a group is taken when the group's first channel is accepted, and the
plan switch is part of it:

#. If ``i_plan_pending`` is high in the cycle in which that first channel is
   accepted, norm has not yet taken this pending plan, and the time ``t`` of
   the sample that the group will form is a multiple of 4, norm copies
   ``DECIM``, ``NORM_SHIFT``, ``NORM_GAIN``, ``DEAD_FLOOR`` and
   ``DEAD_SPECTRA`` from ``i_plan`` as it is in that cycle, toggles its epoch
   and pulses ``o_plan_taken`` for one cycle. ``DECIM`` values of 0 act as 1
   and values above 8 as 8, and a ``NORM_SHIFT`` above 12 acts as 12. A plan
   is taken once, and norm takes a new one only after ``i_plan_pending`` has
   been low.
#. The statistics restart with this group if it is the first plan, if the
   new plan changes ``DECIM``, or if the spectrum is marked ``resync``.

In a build with ``TIERS = 4`` the time of the group must instead be a
multiple of ``4 x 2^(T-1)``, where ``T`` is the larger of ``PLAN_TIERS`` in
force and ``PLAN_TIERS`` of the pending plan. A batch of four tier samples
then never straddles a switch. A switch between two one-tier plans still
needs a multiple of 4, and the first plan meets the rule at ``t = 0``.

Before the first plan every input spectrum is discarded and counted once in
``NORM_IDLE_DROP``, and nothing is sent. The first plan is taken by the first
spectrum whose first channel is accepted while ``i_plan_pending`` is high,
with ``t = 0``.

Every group yields one sample per channel, sent in channel order. The sample
time ``t`` starts at 0 with the first sample after reset and increases by one
per sample sent, fills included. It never restarts. ``count`` is the counter of
the group's first input spectrum, and ``epoch`` the epoch in force for the
group. ``restart`` is set on every sample from the first sample of a
restarted group up to and including the last sample of its batch
(``t mod 4 = 3``). A sample is a fill if any spectrum of its group was one.
``NORM_SPECTRA`` counts each sample (all channels of one ``t``) once.

The decimated power of channel ``c`` is ``P = sum of the DECIM input powers``
(11 bits). The powers of a fill spectrum are taken as zero whatever they are.

Statistics
~~~~~~~~~~

Norm keeps three values per channel in a two-port RAM. All arithmetic is in
integers, ``>>`` is an arithmetic shift (floor) and ``round_s(x) = (x + h_s)
>> s`` with ``h_s = 2^(s-1)`` for ``s > 0`` and ``h_0 = 0``.

.. list-table::
   :header-rows: 1

   * - value
     - format
     - bits
   * - mean ``M``
     - unsigned, 16 fraction bits (real mean ``M / 2^16``)
     - 27
   * - variance ``V``
     - unsigned, 20 fraction bits (real variance ``V / 2^20``)
     - 42
   * - under-floor count ``U``
     - unsigned, saturating at 65,535
     - 16

Let ``j`` be the number of non-fill samples since the statistics last
restarted, before the current one. It is common to all channels, saturates at
4,095 and is 0 for the first non-fill sample after a restart. The shift of a
sample is ``s = min(NORM_SHIFT, floor(log2(j + 1)))``, so the first updates
weigh ``1/2, 1/2, 1/4, ...`` until ``2^-NORM_SHIFT`` is reached.

For every non-fill sample, with ``M``, ``V`` and ``U`` as stored before it:

.. code-block:: text

   d  = P * 2^16 - M                    signed
   d4 = (d + 2^11) >> 12                signed, 4 fraction bits, |d4| <= 32,640
   x  = d4 * d4                         unsigned, 8 fraction bits

   j = 0:   M' = P * 2^16,  V' = 0,  U' = 0
   j >= 1:  M' = M + round_s(d)
            V' = V + round_s(x * 2^12 - V)
            U' = U + 1 (saturating) if V' < DEAD_FLOOR * 2^20, else 0

Fill samples read and write nothing and do not change ``j``.

Requantization
~~~~~~~~~~~~~~

The gain comes from the stored variance ``V`` (before the update) without a
divider. Let ``n`` be the position of the most significant one of ``V`` (0 to
41), with ``n = 0`` for ``V = 0``. The seven bits below that one form ``f``
(bits shifted in from below bit 0 are zero), and ``p = n mod 2``. The table
index is ``i = 128 p + f`` and the table holds, for ``i`` from 0 to 255,

.. code-block:: text

   m(i)     = (1 + (f + 0.5) / 128) * 2^p
   RSQRT(i) = floor(2^16 / sqrt(m(i)) + 0.5)        16 bits, 32,800 to 65,408

``rtl/tables/gen_rsqrt_table.py`` writes this table. The variance is
``m * 2^(2h)`` with ``h = floor(n / 2) - 10``. With ``t`` the sample time,
``c`` the channel (0 to ``NCHAN - 1``, within its beam) and ``b`` the four
low bits of ``c`` in reverse order (``b[3:0] = c[0:3]``), the sample is

.. code-block:: text

   r  = 7                      if V < 2^20        no dither
   r  = (5 t + b) mod 16       otherwise          dither, 4 bits
   e  = (d >> 12) + r - 7                         signed, |e| <= 32,648
   g  = (NORM_GAIN * RSQRT(i) + 2^13) >> 14       unsigned, 18 bits
   y  = e * g                                     signed
   sh = 8 + floor(n / 2)                          8 to 28
   qr = (y + 2^(sh-1)) >> sh
   q  = min(7, max(-8, qr))

This is ``round(NORM_GAIN * (P + u - mean) / sqrt(variance))`` with the gain
within 0.2% (the table's resolution) and a dither ``u`` that takes 16 values
1/16 apart between -0.5 and +0.5. ``u`` averages +1/32, which the floor of
``d >> 12`` takes back on average. With the reset
``NORM_GAIN`` of 3.0 the step is one third of the channel's standard
deviation. The statistics use ``d4`` and never see the dither.

The dither is needed because ``P`` is an integer. Without it every step of
``q`` holds a fixed set of integers, and the centre of the zero step lies up
to half an input unit from the mean. That offset changes sign only when the
mean crosses an integer, so it acts as slow noise in every channel and adds to
the variance of a boxcar of ``w`` samples in proportion to ``w``. It is worst
when a step spans a whole number of input units, as at gain 2.0 on a sky of
standard deviation 8, where it cost 2 to 4% of the S/N at widths 8 to 16. The
dither adds noise of 1/12 of an input unit squared instead. ``r`` takes
every value once in 16 successive samples of a channel, and once in every 16
channels of a sample from a multiple of 16. The channel term is bit-reversed
so that no dispersion track with a constant step in samples per channel keeps
``r`` constant, which a term linear in ``c`` would do at one step.

A channel whose stored variance is under one input unit squared gets no
dither. Such a channel carries constant or nearly constant power (a zeroed or
stuck input that ``DEAD_FLOOR`` has not marked), and its tiny variance makes
the gain so large that a dither would turn it into full-scale noise in
every sample.

The output of a channel at one sample is:

.. list-table::
   :header-rows: 1

   * - case, first that applies
     - ``q``
     - ``power``
     - ``NORM_CLIP``
   * - fill sample
     - 0
     - 0
     - no
   * - channel dead after this sample
     - 0
     - 0
     - no
   * - ``j`` below 2 (no variance yet)
     - 0
     - ``P``
     - no
   * - otherwise
     - ``q``
     - ``P``
     - once if ``qr`` is outside -8..7

Dead channels
~~~~~~~~~~~~~

A channel is dead after a sample when ``j >= 1``, ``V' < DEAD_FLOOR * 2^20``
and ``U' >= DEAD_SPECTRA``. Its bit in ``o_dead`` then sets, and
``NORM_DEAD`` counts the change from live to dead once. The first sample whose
``V'`` reaches the floor clears ``U'`` and the bit, and that sample is sent
with its normal ``q``. A ``DEAD_FLOOR`` of 0 marks no channel dead. The sample
with ``j = 0`` after a restart clears the channel's bit. Reset clears all bits.

Pipeline notes
~~~~~~~~~~~~~~

The state RAM of a channel is read twelve cycles before it is written back.
A channel comes back only after ``NCHAN`` cycles, so for ``NCHAN >= 32`` a
read never meets a pending write of its own channel, and an assertion checks
this. Each sample carries its plan fields and ``j`` in one of four tag slots,
so the last channels of one sample and the first of the next can use
different plans. Partial decimation sums circulate through a shift register
in channel order instead of an addressed array.

The normalizer is built from four modules:

* ``igz_norm_decim`` holds the input register, the plan switch, the group
  state and the partial sums, and writes each sample's tag.
* ``igz_norm_stats`` holds the state RAM, updates the mean, variance and
  under-floor count, and keeps the dead-channel flags.
* ``igz_norm_quant`` forms ``q`` from the dithered difference ``e`` and the
  stored variance.
* ``igz_norm`` holds the tag slots, the channel and tag of every stage, the
  output FIFO and the event register.

Four beams
----------

With ``BEAMS = 4`` each front end keeps one copy of its sequence state per
beam (expected counter, resynchronization run, watchdog or hold deadline,
owed fills and fill limit), and applies every rule above to each beam's
counters on its own. The fill limit and the stream watchdog's restart by a
dropped spectrum read the beam's own bit of the clusterer's pending flag. The
beams share the output to norm.

Stream front end. The beam is read from ``tuser[49:48]`` on the first beat.
Each beam has two spectrum slots in one two-port RAM of 64-bit words,
addressed by beam, slot and beat. The slot check is made on the first beat:
a spectrum whose beam has no free slot is discarded up to its ``tlast`` and
counted once in ``slot_drop``, not as short or long, and it neither is
classified nor restarts the watchdog interval. ``tready`` is high from the
second cycle after reset. A beam's watchdog timer stops while both of its
slots are full, which is the per-beam form of the rule that the timer rests
while ``tready`` is low. Spectra lost this way become gap fills or a stray run
when the beam's later spectra arrive.

Packet front end. The payload's beam id routes a valid frame to its beam's
reorder window, which has its own 16 payload slots and its own payload RAM. An
id of ``BEAMS`` or more is checked after the payload checks and dropped as
``PKT_BEAM``, and such a frame claims no slot. A payload to be held that
finds its beam's slots full counts in ``PKT_FULL`` and in that beam's
``slot_drop``.

Output. Both front ends send two channels per transfer (channel ``2k`` in
``power``, ``2k+1`` in ``power_hi``), ``NCHAN / 2`` transfers per spectrum.
A registered round-robin arbiter chooses among the beams that have a spectrum
or a fill due and whose ``o_beam_ready`` bit from norm is high. The chosen
beam is not chosen again until norm has taken the first pair of its spectrum,
and a waiting beam is passed over fewer than four times. The packet front end
leaves two idle cycles between spectra.

Normalization. Decimation sums, running statistics, dead-channel state, the
decimation phase, sample time, warm-up and restart state are kept per beam,
addressed by beam and channel. The decimation sums take a channel pair per
cycle from one RAM word per pair, and an eight-pair FIFO feeds the
statistics one channel per cycle. Norm holds eight sample tags in flight.

Credits. Norm gives each beam four credits, one per staging slot of its beam
in dbuf, and gets one back on each slot-free pulse. A spectrum takes a credit
when it starts a decimation group at ``t mod 4 = 0`` and its beam's current
batch holds none. ``o_beam_ready[b]`` is high while beam ``b`` has a credit,
or its current batch already holds one. Because the credit is taken one
stage after the first transfer, in that one cycle a beam shows ready only
with two or more credits. A dropped partial sum, a resynchronization and a
plan switch never move ``t``, so no credit is lost.

Plan switch. The plan is taken by the first spectrum of any beam that
enters norm while the plan is pending and starts a decimation group with its
beam's ``t mod 4 = 0``. From that point every beam follows the new plan. If
``DECIM`` changes, or it is the first plan, each other beam's next spectrum
drops its partial sum and restarts its statistics. A beam whose ``t mod 4``
is not zero at the switch marks every later sample of its current batch with
``restart``. A sample's epoch is the one in force when the last spectrum of
its group starts, and samples already sent are not marked again, so the
lanes of a switched batch can carry both epochs. dbuf takes the epoch of a
batch from its last lane at ``BEAMS = 4``.
