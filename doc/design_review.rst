Design review
=============

The architecture plan was reviewed before any design work by reviewers who had
no part in it. They worked concrete cases through the plan and reported only
faults they could show. A second review of the plan added five cases (SR-1 to
SR-5). Each row gives the failing case, its severity, the fix now in the
design or the reason for none, and the test or run that covers it. Test names
are those of ``dv/tests/tests.txt``; ``make test TEST=name`` runs one.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A pulse ends in spectrum 4n and the next eight spectra are lost. The gap
       is filled only when spectrum 4n+9 arrives, so the batch completes late
       and the trigger misses W + 8. A full outage stalls the search.
     - high
     - A watchdog in the front end sends a fill for each spectrum that is
       overdue by ``FE_TIMEOUT``, at the nominal period.
     - ``top_outage_8``, ``top_outage_20`` (trigger bounds checked)
   * - DR-2
     - The packet reorder window holds seven packets behind a lost one at
       DECIM 1, so nine spectra leave at once and the trigger comes 12.5
       periods after the pulse.
     - high
     - The hold timeout is a host setting chosen with DECIM, and deeper
       reordering at low DECIM is handled as loss (interface, "Packet input").
     - not built: the packet variant is specified, not yet built
   * - DR-3
     - 17 unrelated hits in one batch: closing the oldest cluster does not
       free its entry, and releasing its record at once would send records
       backward.
     - high
     - Closed records move to a 16-entry release queue, which frees the entry.
       A full queue drops and counts the record and flags the next one.
     - ``clus`` (unit), ``top_table_full``, ``top_storm``
   * - DR-4
     - A source restart from 0 makes every spectrum late, and one stray
       counter far ahead makes every genuine one late after it.
     - high
     - A jump outside the fill range is a resynchronization candidate and
       needs a run of ``RESYNC_RUN`` continuing spectra.
     - ``top_restart_stray``
   * - DR-5
     - The host rewrites a COEF word between APPLY and the switch. The plan
       is validated on the old maximum and delays wrap to 11 bits.
     - high
     - BUSY from the APPLY write until the switch or refusal. Shadow writes
       and a second APPLY are refused with SLVERR and counted.
     - ``regs`` (unit)
   * - DR-6
     - Sweeps back to back: the last group of one sweep is the first of the
       next, and a slow divider has not written it back when it is read.
     - high
     - Five dividers in parallel write a group back within 40 cycles, and the
       sweep start waits for the S/N unit's ready, which falls with a sweep's
       first beat.
     - ``top_back_to_back``, ``snr`` (unit), assertion
       ``a_no_read_before_writeback``
   * - DR-7
     - With DM0 = 0, zero-DM subtraction removes a DM-0 pulse completely, so
       the S/N target fails at low DMs.
     - high
     - Zero-DM and impulse blanking have plan enables, and the cost at low
       DMs is stated (*RFI excision*). The S/N target runs with them off.
     - ``top_dm0_zerodm_on``, ``top_dm0_zerodm_off``
   * - DR-8
     - A bright wide burst passes at all 20 widths and lanes of many DMs, and
       one multiplier falls behind.
     - high
     - Four multipliers, one per lane, score a DM in five cycles.
     - ``top_bright_flood``, ``snr`` (unit, flood phase)
   * - DR-9
     - Stepping the accumulator after every use leaves it one trial ahead at
       the start of a down sweep.
     - medium
     - The step is skipped after a sweep's last trial, and an assertion
       checks ``acc == COEF * (DM0 + d)`` at every use.
     - ``dedisp`` (unit, three sweeps each way at NDM 16 and the deepest
       delay)
   * - DR-10
     - At delay 0 the second word of a window is the next one to be written,
       so a pointer property fails on reads whose data are unused.
     - medium
     - When the offset is zero only the one needed RAM is enabled.
     - ``dedisp`` (unit), ``make formal`` (pointer proof)
   * - DR-11
     - An impulse enters the SK sums before it is blanked and flags every
       channel for the next block.
     - medium
     - SK accumulates after impulse blanking.
     - ``top_impulses_sk``
   * - DR-12
     - The latency budget left out the decimation wait of 0.875 periods at
       DECIM 8.
     - medium
     - Budget corrected to W + 6.7 periods.
     - ``top_latency_decim1``, ``top_latency_decim8``
   * - SR-1
     - The watchdog stops after eight fills, so a trigger that needs W more
       samples searched stays pending until the source returns. At DECIM 8
       eight fills do not even complete a sample, and a spectrum stopped in
       mid-transfer made no fill at all.
     - high
     - The watchdog waits for spectrum N to complete, not to start, and goes
       on past ``GAP_FILL_MAX`` while a cluster has not fired or fewer than
       ``DECIM x (W + 8)`` fills have been made. The limit uses the plan in
       force.
     - ``top_outage_20``
   * - SR-2
     - A cluster closed early (full table or ``SPAN_MAX``) before it fired
       gave no trigger.
     - high
     - A cluster that closes before it has fired fires at its close.
     - ``clus`` (unit, early close), ``top_table_full``
   * - SR-3
     - The packet hold timeout restarted at each release, so two adjacent
       losses cost twice the budget.
     - high
     - Each sequence number gets a deadline that advances by one period per
       number (interface, "Packet input").
     - not built: rule specified, test planned with the packet variant
   * - SR-4
     - Two stale packets in a row moved the packet window back and blanked
       the search twice.
     - high
     - A resynchronization needs a run of ``RESYNC_RUN`` packets and no
       packet inside the current window during the run.
     - not built: rule specified, test planned with the packet variant
   * - SR-5
     - Spectra that arrive back to back across an SK block end used old flags
       for the zero-DM sum of the first spectrum of the new block, so results
       depended on spacing.
     - medium
     - The input is held while a spectrum that may end a block is in the
       buffer, until the new flags are stored. Flags of block k apply to all
       of block k+1.
     - ``top_sk_boundary_burst``

Findings of our own after the review
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - case
     - severity
     - fix
     - covered by
   * - One spectrum that arrives early or out of order moved the watchdog's
       due times early for good, and every later spectrum was replaced by a
       fill.
     - high
     - Every complete spectrum restarts the watchdog interval.
     - ``top_bad_spectra``, ``top_counter_gaps``
   * - Wide pulses raised the noise deviation of their own DM groups by up to
       half before their peak, because updates were clipped only at the
       threshold.
     - high
     - Updates are clipped at three deviations either side of the mean.
     - ``snr`` (unit), S/N target run
   * - The front end took its watchdog limit from the shadow plan, which the
       host may rewrite while a plan is active.
     - medium
     - The core keeps a copy of the plan in force for the front end.
     - not yet covered by a directed test
   * - ``STATUS.BLANK`` read 1 after reset, against its reset value of 0.
     - medium
     - ``BLANK`` is gated by ``ACTIVE``.
     - ``top_regs`` (reset value of every register)
