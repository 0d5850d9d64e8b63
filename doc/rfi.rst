RFI excision
============

The RFI excision unit (``igz_rfi``) sits between normalization and the
delay-line buffer. It takes one spectrum of signed 4-bit samples ``q`` with
their decimated powers ``P``, one channel per cycle, and holds the whole
spectrum in a ping-pong buffer before sending it on. While a spectrum enters,
the unit zeroes the channels that are masked, flagged by spectral kurtosis
(SK) or dead, and sums the rest. When the spectrum is complete it forms the
zero-DM mean, decides whether the spectrum is a broadband impulse, and then
sends the cleaned samples out in channel order. The powers of every spectrum
that leaves unblanked feed a generalized SK estimator per channel, whose
flags apply to the next block of spectra.

The unit adds one spectrum time of latency. When neither side waits, the
first sample of a spectrum is offered at the output ``NCHAN + 6`` cycles after
the first sample was accepted. The unit sustains one channel per cycle in and
out, and it is built for ``NCHAN`` of 256, 64 and 32.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_samp_valid``, ``o_samp_ready``, ``i_samp``
     - in, out, in
     - ``samp_t``
     - samples from normalization
   * - ``i_plan``
     - in
     - ``plan_t``
     - shadow plan, read when a new epoch arrives
   * - ``i_mask``
     - in
     - ``logic [NCHAN-1:0]``
     - static mask of the shadow plan, read with ``i_plan``
   * - ``i_dead``
     - in
     - ``logic [NCHAN-1:0]``
     - dead channels from normalization, bit ``c`` read with channel ``c``
   * - ``o_samp_valid``, ``i_samp_ready``, ``o_samp``
     - out, in, out
     - ``samp_t``
     - cleaned samples to the delay-line buffer
   * - ``o_sk_flags``
     - out
     - ``logic [NCHAN-1:0]``
     - SK flags of the current block
   * - ``o_ev``
     - out
     - ``rfi_ev_t``
     - counter events, one pulse per event

``o_samp_ready`` is low in reset and in the first cycle after it.

Spectra
-------

A spectrum is the ``NCHAN`` samples from the one with ``first`` set (channel 0)
to the one with ``last`` set (channel ``NCHAN-1``). The spectrum-level fields
``fill``, ``restart``, ``epoch``, ``count`` and ``t`` are taken from the first
sample and sent with every output sample of that spectrum. ``power`` is passed
through unchanged for every channel, also where ``q`` is zeroed. ``first`` and
``last`` are regenerated from the channel index. Only ``q`` is changed.

Below, ``c`` is the channel, ``q[c]`` and ``P[c]`` are the input sample and
power, integer division is never used, and ``>>>`` is an arithmetic shift
right (a floor division by a power of two). Every quantity is an exact
integer.

Excluded channels
~~~~~~~~~~~~~~~~~

A channel is excluded from a spectrum when any of these holds:

* the spectrum is a fill (``fill`` set on its first sample), which excludes
  every channel;
* the channel is set in the static mask of the active plan;
* the channel is set in the SK flags that apply to the spectrum (see the
  flag rule below);
* the channel was dead after the previous spectrum. Bit ``c`` of ``i_dead``
  is taken in the cycle channel ``c`` is accepted and applies to the next
  spectrum. Normalization updates bit ``c`` before it sends channel ``c``, so
  this is its dead state after that sample, whatever the timing. The bits are
  zero after reset, and a restart does not clear them.

An excluded channel leaves with ``q = 0``.

Zero-DM mean
~~~~~~~~~~~~

While the spectrum enters, the unit forms over the channels that are not
excluded the sum ``S = sum q[c]`` and the count ``n``. ``S`` lies in
``-8 NCHAN .. 7 NCHAN`` and ``n`` in ``0 .. NCHAN``.

The reciprocal table holds, for ``n`` from 0 to 256, the 17-bit unsigned
value ::

   R[0] = 0
   R[n] = floor(2^16 / n + 1/2)        for n = 1..256

No entry is a tie, so the rounding direction does not matter. ``R[1]`` is
65,536, which is why the table is 17 bits wide. The mean ``m`` is a signed
4.4 fixed-point number (an integer in units of 1/16 sample) ::

   m = (S * R[n] + 2^11) >>> 12

which is ``16 S / n`` rounded to the nearest integer with halves rounded up,
up to the error of the table. ``m`` always lies in ``-128 .. 112`` and is held
in 8 bits. A spectrum with ``n = 0`` (a fill, or every channel excluded) has
``m = 0``.

Impulses
~~~~~~~~

With ``IMPULSE_EN`` set, a spectrum is blanked when ``|m| > IMPULSE_THRESH``,
both compared as integers in units of 1/16 sample (``IMPULSE_THRESH`` is
unsigned 4.4, 0 to 255). A blanked spectrum leaves with every ``q`` zero,
raises ``o_ev.impulse`` once and counts in ``RFI_IMPULSE``. A fill spectrum
has ``m = 0`` and is never blanked. The mean is formed whether or not
``ZERODM_EN`` is set.

Output sample
~~~~~~~~~~~~~

For each channel of a spectrum that is not blanked ::

   excluded channel:            q_out = 0
   ZERODM_EN = 0:               q_out = q
   ZERODM_EN = 1:               q_out = clip((16 q - m + 8) >>> 4, -8, 7)

The last line subtracts the mean and rounds the difference to the nearest
sample with halves rounded up. It equals ``clip(q + ((8 - m) >>> 4), -8, 7)``,
that is ``q`` less one integer per spectrum, and it leaves ``q`` unchanged
when ``m = 0``. Excluded channels never have the mean subtracted.

Spectral kurtosis
-----------------

Accumulation
~~~~~~~~~~~~

SK works on the output side, after blanking. A spectrum is accumulated when
it is neither a fill nor blanked. An accumulated spectrum adds, in every
channel (excluded channels included, so a flagged channel is tested again in
the next block) ::

   S1[c] = S1[c] + P[c]          19 bits unsigned
   S2[c] = S2[c] + P[c]^2        30 bits unsigned

The first accumulated spectrum of a block sets ``S1[c] = P[c]`` and
``S2[c] = P[c]^2``. With ``P`` at most 2,047 and a block of at most 256
spectra neither sum can overflow.

Blocks
~~~~~~

A block is ``M = 2^SK_LOG2M`` accumulated spectra (``SK_LOG2M`` is 4 to 8 in
an accepted plan). Fill and blanked spectra do not count toward ``M`` and
belong to the block that is open when they arrive. The block ends with its
``M``-th accumulated spectrum. Every channel is then tested with ::

   SK_LO * S1[c]^2  <=  2^(12 + SK_LOG2M) * S2[c]  <=  SK_HI * S1[c]^2

in exact unsigned integers (``SK_LO`` and ``SK_HI`` are the 16-bit register
values, unsigned 4.12, so the middle term is ``M S2`` scaled by ``2^12``). The
left product is at most 54 bits and the middle term 50 bits. A channel that
fails either inequality is flagged when ``SK_EN`` is set. With ``SK_EN``
clear every flag is cleared at the block end and blocks are still counted.
A channel whose ``S1`` is zero passes only if its ``S2`` is zero as well,
which it always is.

Flag rule
~~~~~~~~~

The flags formed at the end of block ``k`` replace the whole flag vector, and
apply to every spectrum from the next one in stream order to the last
spectrum of block ``k+1``. They apply to the exclusion at the input (and so to
the zero-DM sum) and to the output alike. The flags of a spectrum therefore
depend only on the spectra ahead of it, never on their spacing in time.

The test runs on the final sums of the block's last spectrum as they are
written back, one channel per cycle, and the flag of a channel is stored
four cycles after its sums. To hold the rule the unit does not accept the
first sample of a new spectrum while a spectrum ahead of it may still end a
block. Such a spectrum is one that is not a fill and would be the ``M``-th
accumulated one if it is not blanked. The input waits until that spectrum
has been decided, and if it ended the block, until the new flags of every
channel are stored. While the output is free, a waiting spectrum starts
``NCHAN + 14`` cycles after the last sample of the block's last spectrum was
taken, so the input loses about ``NCHAN`` cycles once per block. At the
nominal input rate this costs nothing.

Each SK flag set at a block end raises ``o_ev.sk_flag`` once, so
``RFI_SK_FLAG`` counts flagged channel blocks. ``o_sk_flags`` shows the flag
vector in force, which the host reads as ``SKFLAG``. While the test runs the
vector changes one channel at a time.

Restart and plan switch
-----------------------

The first spectrum after reset, and every spectrum whose ``epoch`` differs
from that of the spectrum before it, switches the plan. At its first sample
the unit copies ``ZERODM_EN``, ``IMPULSE_EN``, ``IMPULSE_THRESH``, ``SK_EN``,
``SK_LOG2M``, ``SK_LO``, ``SK_HI`` and the static mask from ``i_plan`` and
``i_mask``, and holds them until the next switch. Spectra still in the unit
finish under their own plan.

A plan switch, and a spectrum whose first sample has ``restart`` set, start
a new block at that spectrum: every SK flag is cleared before its exclusion
is formed, the partial block is discarded without a test, and the next
accumulated spectrum is the first of the new block. A partial block that was
ahead of the switch is never tested.

Flow control
------------

The buffer holds two spectra. A spectrum may start to enter a half of the
buffer that is still being read, one channel behind the reader, so the input
runs at one channel per cycle while the output keeps up. ``o_samp_ready`` is
low in these cases only:

* the half being written still holds a channel of the previous spectrum at the
  write position that the reader has not yet read (the output is stalled);
* a new spectrum would start while the flag rule above holds the input;
* reset.

At the first sample of a spectrum ``o_samp_ready`` depends on
``i_samp_valid`` and on the beam and epoch offered, because the flag rule
holds only a spectrum that is offered.
The output side keeps a four-entry FIFO and reads the buffer only when that
FIFO has room, so ``i_samp_ready`` may be low for any number of cycles.

Cost of zero-DM subtraction at low DM
-------------------------------------

Zero-DM subtraction removes from every channel the part of the signal that
arrives in all channels at once. Take a pulse of amplitude ``a`` per channel
and ``w`` samples wide, at trial ``d``, and let ``m_t`` be the number of
channels in which the pulse is present at sample ``t``. With every channel
in use, the subtraction removes ``a m_t / NCHAN`` from every channel at sample
``t``, so at its own trial the pulse loses this fraction of its boxcar ::

   L = sum over t of m_t^2  /  (w NCHAN^2)

With excluded channels, ``NCHAN`` is replaced by the number of channels in use
and ``m_t`` counts only those. At DM 0 (``DM0 = 0``, trial 0) every channel
holds the pulse at the same samples, ``m_t = NCHAN`` for ``w`` samples, and
``L = 1``: the pulse is removed completely. For a width-1 pulse whose channels fall on ``k``
distinct delays at its trial, ``L`` is at least ``1/k``, with equality when
the channels are spread evenly over them. On a DM grid where the delay across
the band grows by one sample per trial, ``k = d + 1``: half the pulse is lost
at trial 1, a third at trial 2, and less than 10% from trial 10 on. A wider
pulse loses more at the same trial, by the same formula. The dedispersed
noise at these trials shrinks too, but the noise estimate is shared by a
group of 16 trials and does not follow it.

For this reason the recommended plan leaves ``ZERODM_EN`` clear
(*Iguazu-FRB interface specification*, section *Search plan*), and the S/N
and RFI targets are measured with that plan. The RFI target therefore runs
two excision steps, SK over the longest block and impulse blanking, with no
static mask. SK flags the carriers and blanking zeroes the broadband
impulses. Leaving zero-DM subtraction off has its own cost at the lowest
trials. A broadband impulse too faint to be blanked is no longer removed,
and it reaches trial 0 as a narrow candidate. A site with such RFI should
set ``ZERODM_EN`` and accept the loss above.

Checks in the RTL
-----------------

The unit carries concurrent assertions for:

* the input and output valid/ready handshakes (held data while stalled),
  and ``first`` and ``last`` at the right channels;
* buffer ownership: no write reaches a channel of a half that the reader has
  not yet read, and no read touches a half whose spectrum is not complete;
* SK: a beam's next spectrum starts, and its sums are accumulated again,
  only after its flags are stored, and no channel's sums are read before
  their write-back;
* no plan switch is taken while a test is pending or a spectrum that may
  end a block is being decided, and the test's settings stay steady;
* a flag clear and a flag write never fall on one beam in one cycle;
* the mean range ``-128 .. 112``.

Four beams
----------

With ``BEAMS = 4`` the SK sums (a RAM of ``BEAMS x NCHAN`` entries), the SK
flags, the block position, the previous dead bits and the last epoch seen
are kept per beam. The ping-pong buffer and the mask are shared, and a
spectrum passes through the buffer with its beam. A beam starts a new SK
block at its own first spectrum of a new epoch or with ``restart`` set. The
plan is copied at the first new-epoch spectrum of any beam.

The flag rule holds per beam. At a block end only the next spectrum of the
same beam waits for the new flags, and spectra of the other beams pass
meanwhile. A spectrum that switches the plan waits until no beam has a test
pending or a spectrum that may end a block in decision, because the test
reads ``SK_EN``, ``SK_LOG2M`` and the bounds of the active plan. A flag clear
at the new block of one beam and a flag write of another beam's test can
fall in one cycle, and both take effect. A waiting spectrum still heads the input,
so the spectra of other beams behind it wait as well, for about ``NCHAN``
cycles. That happens only when a beam's next spectrum follows its own block
end closely (a late spectrum or gap fills), and the two input slots of every
beam cover it.
