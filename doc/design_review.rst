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
     - ``top_outage_8``, ``top_outage_20``, ``top_pkt_outage_8``,
       ``top_pkt_outage_20`` (trigger bounds checked)
   * - DR-2
     - The packet reorder window holds seven packets behind a lost one at
       DECIM 1, so nine spectra leave at once and the trigger comes 12.5
       periods after the pulse.
     - high
     - The hold timeout is a host setting chosen with DECIM, and deeper
       reordering at low DECIM is handled as loss (interface, "Packet input").
     - ``top_pkt_displace_decim1``, ``top_pkt_displace_decim8``,
       ``top_pkt_loss_decim1`` (trigger bounds checked)
   * - DR-3
     - 17 unrelated hits in one batch: closing the oldest cluster does not
       free its entry, and releasing its record at once would send records
       backward.
     - high
     - Closed records move to a 16-entry release queue, which frees the entry.
       A full queue drops and counts the record and flags the next one.
     - ``clus`` (unit, ``table_full`` and ``queue_overflow``),
       ``top_table_full``, ``top_storm``
   * - DR-4
     - A source restart from 0 makes every spectrum late, and one stray
       counter far ahead makes every genuine one late after it.
     - high
     - A jump outside the fill range is a resynchronization candidate and
       needs a run of ``RESYNC_RUN`` continuing spectra.
     - ``top_restart_stray``, ``top_pkt_restart``, ``top_pkt_restart_stray``
   * - DR-5
     - The host rewrites a COEF word between APPLY and the switch. The plan
       is validated on the old maximum and delays wrap to 11 bits.
     - high
     - BUSY from the APPLY write until the switch or refusal. Shadow writes
       and a second APPLY are refused with SLVERR and counted.
     - ``regs`` (unit), ``top_regs``, ``top_pkt_regs`` (busy plan)
   * - DR-6
     - Sweeps back to back: the last group of one sweep is the first of the
       next, and a slow divider has not written it back when it is read.
     - high
     - A group's entry and the values of its five widths are written back
       within 40 cycles of its last beat, and the sweep start waits for the
       S/N unit's ready, which falls with a sweep's first beat.
     - ``top_back_to_back``, ``snr`` (unit), assertion
       ``a_no_read_before_writeback``
   * - DR-7
     - With DM0 = 0, zero-DM subtraction removes a DM-0 pulse completely, so
       the S/N target fails at low DMs.
     - high
     - Zero-DM and impulse blanking have plan enables, and the cost at low
       DMs is stated (*RFI excision*). The recommended plan, with which the
       S/N target runs, leaves zero-DM subtraction off.
     - ``top_dm0_zerodm_on``, ``top_dm0_zerodm_off``, ``target3_snr`` (one
       of its 200 pulses at trial 0)
   * - DR-8
     - A bright wide burst passes at all 20 widths and lanes of many DMs, and
       one multiplier falls behind.
     - high
     - Every width and lane of a DM is scored in a fixed number of cycles
       whatever the data, and only the best width of each lane is sent, so a
       DM gives at most six outputs, which end before those of the next DM.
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
     - ``dedisp`` (unit), ``make formal`` (job ``dbuf``)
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
     - ``top_outage_20``, ``top_stalled_spectrum`` (a spectrum stopped
       before its last beat), ``top_outage_shadow_plan``
   * - SR-2
     - A cluster closed early (full table or ``SPAN_MAX``) before it fired
       gave no trigger.
     - high
     - A cluster that closes before it has fired fires at its close.
     - ``clus`` (unit, ``early_fire``), ``top_table_full``
   * - SR-3
     - The packet hold timeout restarted at each release, so two adjacent
       losses cost twice the budget.
     - high
     - Each sequence number gets a deadline that advances by one period per
       number (interface, "Packet input").
     - ``top_pkt_loss_decim1``, ``prx_win`` (unit)
   * - SR-4
     - Two stale packets in a row moved the packet window back and blanked
       the search twice.
     - high
     - A resynchronization needs a run of ``RESYNC_RUN`` packets, and the
       expected number must have been overdue during the run, which live
       traffic never lets happen.
     - ``top_pkt_stale_pair``, ``top_pkt_resync_count``, ``prx_win`` (unit)
   * - SR-5
     - Spectra that arrive back to back across an SK block end used old flags
       for the zero-DM sum of the first spectrum of the new block, so results
       depended on spacing.
     - medium
     - The next spectrum of the same beam is held while a spectrum that may
       end a block is in the buffer, until the new flags are stored. Flags of
       block k apply to all of block k+1.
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
     - ``top_bad_spectra``, ``top_counter_gaps``, ``top_arrival_restart``
   * - Wide pulses raised the noise deviation of their own DM groups by up to
       half before their peak, because updates were clipped only at the
       threshold.
     - high
     - Updates were first clipped at three deviations either side of the
       mean. The S/N-stage change below replaced this: values beyond two
       deviations are censored, and a settled group that holds a pulse is
       held.
     - ``snr`` (unit), ``target3_snr``
   * - The front end took its watchdog limit from the shadow plan, which the
       host may rewrite while a plan is active.
     - medium
     - The limit uses ``DECIM`` and ``W`` of the plan in force
       (interface, "Watchdog").
     - ``top_outage_shadow_plan``, ``top_pkt_outage_shadow_plan``
       (shadow ``W`` and ``DECIM`` rewritten before an outage)
   * - ``STATUS.BLANK`` read 1 after reset, against its reset value of 0.
     - medium
     - ``BLANK`` is gated by ``ACTIVE``.
     - ``top_regs`` (reset value of every register)
   * - Packet deadlines: a held packet sent early with a filled predecessor
       pulled every later deadline early, so after one swap at ``FE_TIMEOUT``
       below half a period every packet was filled and then dropped as late.
       A source slightly slower than ``FE_PERIOD`` drifted into the same state.
     - high
     - A packet that arrives as ``E`` is due at its arrival, and held
       packets never move a due time.
     - ``top_pkt_swap_deadline``, ``top_pkt_slow_source``
   * - A resynchronization run completed only after a timeout fill, and the
       watchdog stops filling at its limit, so a source that came back far
       ahead after a long outage was dropped as strays for good.
     - high
     - The run completes once ``E`` has been overdue since the run started,
       whether or not a fill was allowed.
     - ``top_pkt_outage_resync``
   * - The ready outputs and several RAM enables were formed with the raw
       reset, which was the worst path of several units and of the layout.
     - medium
     - Every ready comes from a register that is low in reset and the cycle
       after it, and RAM enables use reset registers only.
     - port assertions in every top-level test, ``top_reset_mid_case``,
       ``regs`` (unit)
   * - The hold rule of the noise update in *Boxcar and S/N* let a group
       hold only at the age cap, against the text beside it, the model and
       the unit reference, which hold from the eighth update.
     - low
     - The rule in the note now reads from the eighth update.
     - ``snr`` (unit, holds below the age cap), ``model``
       (``test_no_hold_before_the_eighth_update``)

Review of the S/N-stage change
------------------------------

The S/N target was missed by a noise estimate that read high on wide pulses.
The fix keeps statistics for width 1 only and derives the other widths from
them (mean times ``w``, deviation times the square root of ``w``), censors
values beyond two deviations, holds a group that carries a pulse, and adds the
plan field ``SNR_RATE``. Two reviews with no part in the proposal worked cases
through it before it was built.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR2-1
     - A hold on values far on either side let a low entry stay low: one
       seed of 50,000 noise spectra gave 61 false candidates at width 16.
     - high
     - The hold counts only values above the mean, never starts before the
       eighth update and lets the fourth update in a row through.
     - ``model`` (``test_low_values_do_not_hold``,
       ``test_settled_group_with_a_pulse_holds_three_sweeps_then_updates``),
       ``snr`` (unit), ``target4_rfi`` (false candidates)
   * - SR2-2, SR3-1
     - At a weight of 1/1024 the update rounded to zero unless the estimate
       was off by 8 boxcar units, up to 25% of the width-1 deviation.
     - high
     - Mean and deviation keep ten more fraction bits.
     - ``model`` (``test_settled_deviation_follows_a_small_step``), ``snr``
       (unit)
   * - SR2-3
     - A count of censored values in 6 bits wrapped at 64 and set the
       deviation to zero in a flood.
     - medium
     - A censored value is replaced in the sums (by 0 in the mean and by
       ``K`` in the deviation), so no count is kept.
     - ``snr`` (unit, updates with every value censored),
       ``top_bright_flood``
   * - SR2-4, SR3-5
     - A deviation of zero, formed from two sweeps of fills, never recovered.
     - medium
     - A group whose deviation is under the floor restarts.
     - ``model`` (``test_zero_deviation_recovers``,
       ``test_deviation_under_floor_restarts_the_group``)
   * - SR2-5
     - With every value censored after a level step beyond two deviations,
       the mean does not move.
     - low
     - None in the hardware. The search plan guidance tells the host to
       apply the plan again after a known gain change, which restarts the
       statistics.
     - not covered, because the hardware has no fix. The restart by a plan
       apply is checked by ``model``
       (``test_new_epoch_restarts_statistics_whatever_the_rate``) and
       ``top_plan_midstream``.
   * - SR2-6, SR3-3
     - A gain step of two on every channel gave 16 to 23 false candidates
       with the longer baseline of the search plan. Repeated on seeds 1 to 3
       with the current model, it gave 8 to 10, and 2 to 5 once the plan
       named its storm values (128 hits, 32 batches).
     - high
     - None in the hardware. The guidance gives the figure and the plan
       apply that avoids it.
     - not covered by a test. The figure is measured by the model run
       ``python3 -m igz_model weakness --run gain-step`` outside CI, and it
       is listed as a known issue in the README.
   * - SR2-7, SR3-4
     - With zero-DM off, broadband impulses between about 1.5 sigma per
       channel and the impulse threshold pass as candidates at the lowest
       trials.
     - medium
     - None in the hardware. The guidance states the trade against the
       lowest trials, and the figure (100 to 107 false candidates on seeds 1
       to 3 with such impulses added, where an earlier run gave 97) is listed
       as a known weakness.
     - not covered by a test. The figure is measured by the model run
       ``python3 -m igz_model weakness --run weak-impulses`` outside CI, and
       it is listed as a known issue in the README.
   * - SR3-2
     - Two half-noise sweeps after a restart left the deviation at 0.55
       sigma, and a hold from the second update kept it near 0.59 for 3,000
       sweeps.
     - high
     - No hold before the eighth update (0.992 of the true deviation after
       3,000 sweeps in the same case) and at most three holds in a row.
     - ``model`` (``test_no_hold_before_the_eighth_update``)
   * - SR3-6
     - Uncensored first updates used the censored calibration, 10% high.
     - low
     - The first two updates use the uncensored constant.
     - ``model`` (``test_young_groups_are_not_censored``)
   * - SR3-7
     - A test that expected the age to survive an ``SNR_RATE`` change could
       not pass, because a plan apply restarts the statistics.
     - low
     - Tests check the restart instead.
     - ``model`` (``test_new_epoch_restarts_statistics_whatever_the_rate``)

Four-beam build
---------------

The four-beam plan was reviewed in the same way by one reviewer with no part
in it, hunting faults in ordinary operation, at limits, errors and mode
changes, and against the budgets. Test names are those of
``dv/tests/tests4.txt``; ``make test BEAMS=4 TEST=name`` runs one.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - FB-1
     - Stream input at DECIM 1 with the beams back to back. One beam's counter
       jumps by 8 and it holds the front end's first slot while its fills
       pass; a second beam takes the other slot and ``tready`` falls. The
       watchdogs of the two remaining beams then fill for spectra that are
       waiting at the port, and those spectra are dropped as late. A legal
       gap in one beam destroys real data in two clean beams.
     - high
     - The stream front end keeps two slots per beam in a RAM, ``tready``
       stays high outside reset, and a spectrum whose beam has no free slot
       is dropped and counted for that beam. A beam's watchdog sees the
       arrival at its slots.
     - ``fb_jump_decim1``, ``fb_jump_decim8``, ``fb_pkt_jump_decim1``,
       ``fb_pkt_jump_decim8``, the ``srx`` unit bench
   * - FB-2
     - Four beams at DECIM 8 bring one spectrum each every 768 cycles, and
       normalization at one channel per cycle needs 1,024 of them. The
       backlog fills the input slots and every beam loses spectra.
     - high
     - At four beams the front end hands two channels per transfer and the
       decimation sums take both in one cycle. After decimation one channel
       per cycle is enough.
     - ``fb_rate_decim1``, ``fb_rate_decim6``, ``fb_rate_decim8`` and their
       packet forms
   * - FB-3
     - Repeated jumps of 8 in one beam queue its batches behind the others,
       its next spectrum finds the staging full and the shared path stalls
       every beam. A source stepping by 3 needs half the engine time alone.
     - high
     - Credits at the input of normalization: a beam's spectrum enters only
       when that beam has staging room, counting what is already in flight,
       and waits in, or is dropped from, its own input slots. Sweeps go
       round-robin among beams with a complete batch.
     - ``fb_step3``, ``fb_jumps8`` and their packet forms (the faulty beam
       is not compared, because its drops depend on sweep timing)
   * - FB-4
     - A serpentine order shared by all beams flips a beam's sweep direction
       whenever another beam stops or two sweeps swap, so a tie between
       neighbouring trials changes the record's DM and no transaction-level
       model can follow it.
     - medium
     - At four beams every sweep runs upward, and the accumulators load from
       a base file of ``COEF * DM0`` during the turnaround. One beam keeps the
       serpentine order.
     - ``fb_stop_restart``, ``fb_pkt_stop_restart``, the ``dedisp`` unit bench
   * - FB-5
     - With the sink stalled, one beam flooding just under the storm limit
       fills a shared candidate FIFO. Another beam's record is then dropped
       and the next record, from the flooding beam, carries ``OVERFLOW``.
     - medium
     - One 32-record FIFO per beam, the four in one RAM, with per-beam
       overflow counts and flags, read out round-robin. Cluster tables and
       release queues are per beam too.
     - ``fb_sink_stall_flood``, ``fb_pkt_sink_stall_flood``, the ``clus`` unit
       bench
   * - FB-6
     - At DECIM 1, a spectrum held in the pulse's beam with three other
       sweeps queued puts the trigger about 8.03 periods after the pulse,
       past ``W + 8``.
     - medium
     - The host keeps ``FE_TIMEOUT`` at most ``(DECIM + 1) x FE_PERIOD``, the
       limit of one beam (first given as 2.17 decimated periods at DECIM 1
       and 1.27 at DECIM 8, see RV-4).
     - ``fb_pkt_held_decim1``, ``fb_pkt_held_decim8`` (trigger bounds
       checked)
   * - FB-7
     - Found after the build. Four beams in step at the allowed rate, DECIM 8,
       ``SK_LOG2M`` 4, full build: each round of 768 cycles brings one
       spectrum of each beam back to back. At an SK block end excision held
       the next spectrum of every beam for about ``3 NCHAN`` cycles, and the
       four block ends in a row stopped normalization for about 3,100 cycles.
       The two slots per beam of the stream input dropped 28 of 1,568
       spectra. The credits at norm's input guard only the staging slots.
     - high
     - The SK test runs inline on the read-out of the block's last spectrum,
       one channel per cycle, and a block end holds only its own beam's next
       spectrum (review SK-1 to SK-5 below).
     - ``fb_sk_in_step``, ``fb_sk_in_step_off``, ``fb_sk_in_step_decim4``,
       ``fb_sk_in_step_test4`` (all failed before the change),
       ``fb_sk_in_step_decim1``

Packet deadlines and requantization dither
------------------------------------------

Two changes since the four-beam build were reviewed apart from their
design, from the interface specification and the normalization note alone. The first row is the fault that started the
deadline change. The review then found RV-1 to RV-8.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - HT-1
     - The packet source pauses for longer than ``FE_TIMEOUT`` and resumes
       with its numbering unchanged, or one early packet sets off a slide
       with ``FE_TIMEOUT`` under ``FE_PERIOD``. The hold deadlines then run
       ahead of the source, and every later packet is dropped as late and
       replaced by a fill until the fill limit (95 to 180 real spectra lost
       in one random case).
     - high
     - Numbers filled by the running fill run (``E - R``) count as late, and
       a late packet restarts the last interval of the deadline chain of
       ``E``, as the stream watchdog restarts on an arrival.
     - ``top_pkt_pause_2t``, ``top_pkt_pause_5t``, ``top_pkt_pause_20t``,
       ``top_pkt_early_slide``, ``fb_pkt_pause2``, ``fb_pkt_pause5``,
       ``fb_pkt_pause20``, ``fb_pkt_pause_two_beams``,
       ``fb_pkt_early_slide``, the ``prx_win`` and ``prx_beams`` unit
       benches, the window proofs
   * - RV-1
     - A cluster waits for data when the source pauses with ``T = P`` at
       DECIM 1. Three fills are made, then the source's own numbers arrive
       late and each restarts the deadline, so the next sample reaches the
       search 2.5 periods later than a fill would have, and the trigger comes
       about 1.3 periods past ``W + 8``.
     - medium
     - No late packet restarts the deadline while the clusterer of its beam
       holds a cluster that has not yet fired, and at the stream input no
       late, duplicate or stray spectrum does. The fills keep the nominal
       pace and the cluster closes on time.
     - ``top_pkt_pause_trig``, ``top_pause_trig`` (trigger 415 and 421 cycles
       inside ``W + 8``), the ``prx_win``, ``prx_beams`` and ``srx`` unit
       benches
   * - RV-2
     - A late duplicate of a number already sent as data restarts the
       deadline. A duplicate just before the deadline of a lost ``E`` delays
       its fill by up to ``FE_PERIOD + FE_TIMEOUT``, and stale copies that
       keep coming once per interval after the source has stopped keep
       ``E`` from falling overdue, so no fill and no resynchronization come
       while they last.
     - medium
     - A late packet restarts the deadline only if its number was sent as a
       fill above the last number sent as data and the last number that
       restarted (the restart reach ``M``). Each filled number restarts at
       most once, and a duplicate of a number sent as data never does.
     - ``top_pkt_stale_source``, ``fb_pkt_stale_source``,
       ``top_pkt_dup_before_deadline``, ``fb_pkt_dup_before_deadline``, the
       ``prx_win`` and ``prx_beams`` unit benches, the window proofs
   * - RV-3
     - A restart puts the deadline of ``E`` one period after the late packet
       however far below ``E`` it is. If the source resumes and its next
       packet is lost, ``E`` can be filled before its packet arrives on the
       source's schedule.
     - low
     - None. It costs one fill after a pause combined with a loss. Listed.
     - ``top_pkt_resume_loss`` (the extra fill, in RTL and model alike)
   * - RV-4
     - The single-beam text allows about 3.2 decimated periods of hold at
       DECIM 1, while the latency budget (``W``, 3 for the batch, 0.1 and up
       to 2.7 for the sweep) leaves about 2.2, as the four-beam text gives.
     - medium
     - One limit for both variants and beam counts, ``FE_TIMEOUT`` at most
       ``(DECIM + 1) x FE_PERIOD``, stated once in *Latency* of the interface
       specification and given by ``igz_fe_timeout_max`` in the register
       header.
     - ``top_pkt_timeout_max``, ``top_pkt_timeout_max8``, ``top_timeout_max``,
       ``fb_pkt_timeout_max`` (smallest margin 11 cycles)
   * - RV-5
     - The text said that ``R`` keeps its value while the hold timeout is
       off, which could be read as data not clearing it.
     - low
     - The interface specification now says that a packet sent as data
       clears ``R`` also while the hold timeout is off, as model and RTL do.
     - the ``prx_win`` unit bench
   * - RV-6
     - A channel of zero power that ``DEAD_FLOOR`` does not mark has a tiny
       variance and a very large gain, so the dither turned it into
       full-scale noise that cost 17% of the S/N of a pulse on the test
       build.
     - medium
     - Channels of variance under one input unit squared get no dither.
     - ``top_stuck_channel``, the ``norm4`` unit bench
   * - RV-7
     - A dither term of ``9 c`` stays constant along a dispersion track that
       steps 11 samples per channel, giving a bias of up to 0.33 sigma in
       the width-1 sum on such a track.
     - low
     - The channel term is bit-reversed, so no track with a constant step
       keeps the dither constant.
     - the ``norm4`` unit bench, model tests
   * - RV-8
     - The dither was said to average zero, but it averages +1/32 of an input
       unit.
     - low
     - The normalization note now says that the floor of ``d >> 12`` takes
       this back on average. No logic change.
     - none needed

The restart rules that close RV-1, RV-2 and RV-4 were reviewed in the same way
by one reviewer with no part in them, from the interface specification and
the front-end note alone. The review found RV-9 to RV-15.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RV-9
     - DECIM 1, ``FE_TIMEOUT`` of two periods. The pulse's last spectrum
       ``b`` is the first of its batch and the source pauses after it. The
       fills of ``b+1`` and ``b+2`` are made, the source resumes with them
       late, and each restarts the deadline because no cluster is open yet,
       so ``b+3`` comes as data two periods after the fill would have.
       Counted from the nominal arrival of ``b+3`` the trigger is 1.8 periods
       past ``W + 8``.
     - medium
     - No logic change. The bound counts from the arrival of the batch's
       last spectrum, and ``b+3`` arrives late, so the bound holds. *Latency*
       now says so and gives this case.
     - not tested
   * - RV-10
     - The front-end note still gave the earlier restart rule, with no test
       of ``M`` or of a waiting cluster.
     - medium
     - The packet window keeps ``M`` beside its fill count and reads the
       beam's pending bit at the decision, and the note describes both.
     - the ``prx_win`` and ``prx_beams`` unit benches
   * - RV-11
     - A late packet comes within a few cycles of the cluster opening or
       firing. The text gave no cycle in which a waiting cluster is read, so
       a model cannot tell whether the packet restarts the deadline.
     - low
     - *Hold timeout* reads the waiting cluster at the packet's decision and
       leaves the outcome free from the arrival of the last spectrum of the
       sweep's batch to 256 cycles after the sweep ends, at both inputs. The
       case generator runs the model both ways for every such arrival and
       refuses a case whose outcome would change.
     - the model tests, every generated case
   * - RV-12
     - DECIM 1, ``FE_TIMEOUT`` of two periods. Packet ``x`` arrives 2.5
       periods late, after ``x+2``, with ``x+1`` lost. ``x`` is filled, then
       arrives while ``x+1`` is ``E`` with ``M = 1`` and moves its deadline
       from 3 to 5.5 periods, about 2.3 periods past ``W + 8`` for a pulse in
       that batch.
     - low
     - None. Refusing a restart while a number above ``E`` is held would
       also block the recovery after an early slide, whose early packet stays
       held. Listed.
     - not tested
   * - RV-13
     - An early packet sets off a slide whose numbers are sent as fills. The
       source's copies of them arrive late but are outside the fill run, so
       they restart nothing and a slide of ``k`` numbers costs ``k`` more
       fills when ``FE_TIMEOUT`` is under ``k`` periods.
     - low
     - ``M`` counts every number sent as a fill, those of a slide included,
       so the source's gap-filled numbers restart the deadline once each.
     - ``top_pkt_early_slide``, ``fb_pkt_early_slide``, the slide phases of
       the ``prx_win`` and ``prx_beams`` unit benches
   * - RV-14
     - DECIM 1 with ``FE_TIMEOUT`` at its limit of two periods, packets in
       the order ``x+1``, ``x+2``, ``x``. Packet ``x`` arrives at least one
       frame after its deadline and is always filled, so the limit allows one
       position of reordering, not the two that the text claimed.
     - low
     - The text now gives ``DECIM`` positions of reordering, the whole window
       from DECIM 7.
     - ``top_pkt_timeout_max``, ``top_pkt_timeout_max8``
   * - RV-15
     - A cluster waits when the source pauses for three periods at DECIM 1.
       The fills run ahead of the source, and its packets are dropped as late
       until the cluster fires, so a second pulse in them is lost.
     - low
     - None. The interface specification states the loss, up to
       ``DECIM x (W + 8)`` spectra. Listed.
     - ``top_pkt_pause_trig``, ``top_pause_trig`` (12 spectra dropped each)

Tiered search
-------------

The plan of the tiered search was reviewed in the same way by one reviewer
with no part in it. The engine-time, pass-rate and tier-0 wait budgets held
in the cases worked. Test names are those of ``dv/tests/tests_tiers.txt``;
``make test TIERS=4 TEST=name`` runs one.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TS-1
     - With a clusterer per tier, a tier-3 record whose best member ends at
       decimated sample 999 leaves only after tier 3's next sweep, long
       after a tier-0 record at sample 1,000 has left. Counters go backward
       in ordinary operation, and the order across tiers depends on read-out
       timing that no transaction-level model can follow.
     - high
     - One cluster table, release queue and FIFO for every tier, on common
       axes (decimated time and one-tier trial position). The horizon is the
       earliest of every planned tier's searched time + 1 and the earliest
       open first time. Sweeps go in batch completion order, so the model
       follows the hit order without knowing cycle timing.
     - ``tier_same_time``, ``tier_same_time_stall``, ``tier_backpressure``,
       ``tier_pkt_same_time_stall``; the clus unit bench; the release-order
       check of the clusterer with tiers, bounded at 29 cycles in
       ``make formal`` and 35 in ``make formal-long``, which reaches a
       release only with plans of two tiers
   * - TS-2
     - A tier-3 cluster opens near the end of an old-epoch batch and the host
       switches to one tier. Tier 3 never sweeps again, so the cluster never
       fires or closes and holds every later record. A switch inside a tier-3
       batch also leaves it partial.
     - medium
     - Tier grids are fixed to the sample time, a switch with tiers on either
       side waits for a multiple of ``4 x 2^(T-1)`` samples, and a dropped
       tier counts as searched without bound from the switch.
     - ``tier_switch_414``, ``tier_pkt_switch_414``, ``tier_switch_424``,
       ``tier_switch_add``; the ``norm_tiers`` and ``scr`` unit benches
   * - TS-3
     - DMWIN 2 and W 4 with tier 0 ending at trial 255: a bright pulse at the
       boundary hits tier 0 and tier 1 at once. Clustering per tier fires
       twice, eight periods apart, with two records.
     - medium
     - The friend rule works on common axes with the hit's own windows, and a
       cluster near or across a boundary fires and closes on the coarser
       tier's searched time.
     - ``tier_boundary``, ``tier_pkt_boundary``
   * - TS-4
     - A tier-3 largest delay of 1,023 does not fit a region of 1,024, so the
       deepest reach first advertised cannot be planned, and 256 trials per
       tier reach only about 2,480 samples because tier 1's region caps the
       coefficients.
     - low
     - The ceiling is given as ``(1024 - 8) x 8 = 8128`` samples, with an
       example plan that reaches 7,976 (trials 160, 80, 240 and 480).
     - ``tier_limits``, ``tier_delay_limit``, ``tier_region_wrap`` (a plan
       at the ceiling), ``tier_deep``; the regs unit bench (the example plan
       at the full build)

A review of the tiered RTL against the interface specification, made apart
from its design, found one fault, and runs of the model found two weaknesses
of the plan. A later review of the clusterer found a third (TS-8).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TS-5
     - A one-tier plan on the tiered build, or a switch from four tiers to
       one while tiers 1 to 3 are blanked: ``STATUS.BLANK`` and
       ``STATUS[23:21]`` stay high for good, because the bits of tiers that
       are never swept were set at reset or left set.
     - medium
     - The S/N stage sets every tier's bit at a switch and masks the bits of
       tiers outside the plan in force.
     - ``one_tier_status_blank``, ``tier_drop_status_blank``, the snr unit
       bench
   * - TS-6
     - The input stops just after a tier-0 pulse. The cluster fires, but its
       record waits in the release queue until tier 3 has swept the batch
       that holds the pulse's time, and the watchdog makes no more fills
       once no cluster is pending, so the record leaves only when input
       resumes.
     - low
     - None in this build. The record is kept and leaves in order when data
       flows again. Listed as a known issue.
     - ``tier_input_stop``, which expects the record to wait
   * - TS-7
     - Many hits in every tier (the random tiered cases) hold records of
       tiers 0 to 2 behind tier 3's searched time, and the release queue of
       16 drops some of them (up to a quarter of the records in the densest
       draws).
     - low
     - None in this build. Drops are counted and flagged with ``OVERFLOW``,
       as for a full queue at one tier. Listed as a known issue.
     - ``tier_queue_burst``, ``tier_queue_span``, ``tier_queue_backpressure``,
       ``tier_pkt_queue_burst`` and ``tier_pkt_queue_span``, which drop records from the queue at
       the top level; the clus unit bench, whose random tiered runs drop a
       few records against its reference. The tiered random draws of seeds
       1 to 8 reach no queue drop
   * - TS-8
     - Four tiers of 16 trials starting at trials 0, 8, 12 and 14, W 4 and
       DMWIN 9. Tier-0 hits at trials 14 and 15 and a tier-2 hit at trial 0
       (position 48) at one time are friends by the friend rule, but the
       tier-0 cluster waits only on tier 1 and closes at tier 1's sweep.
       Tier 2's sweep then opens a second cluster, so one pulse gives two
       triggers and two records. It needs a plan off the continuation rule
       or ``DMWIN`` of about ``NDM_1 / 2`` or more.
     - low
     - None in this build. A cluster would have to wait on the highest
       planned tier whose window reaches its highest position. Listed as a
       known issue.
     - ``clus_tier_skip`` (a listed known issue, which fails); the model
       gives the same two records

SK test at the block end
------------------------

The change that runs the SK test inline on the read-out of a block's last
spectrum, and holds only the beam whose block ends, was reviewed before its
RTL by one reviewer with no part in it, from the requirements, the plan of
the change, *RFI excision*, *Front end and normalization*, the interface
specification and the test plan. Test names are those of
``dv/tests/tests4.txt`` and ``dv/tests/tests.txt``. The rows
``fb_sk_in_step``, ``fb_sk_in_step_off`` and ``fb_sk_in_step_decim1`` run
four beams in step at the allowed rate and expect no spectrum lost.

We recomputed the rate cost at the full build. A beam's hold now lasts from
the last sample of its block-end spectrum until that spectrum has been read
out and its last flag stored, about ``NCHAN`` plus the test pipeline (some 300
cycles). At the allowed rate a beam's next decimated sample comes 6,144
cycles after the one before at every ``DECIM`` from 1 to 8, and 1,536 cycles
after it at the least when the order moves spectra by three quarters of a
period. ``SK_LOG2M`` only sets how often a hold starts. With four beams in
step no first sample therefore waits on its own beam, for every ``DECIM`` 1
to 8 and ``SK_LOG2M`` 4 to 8, and no spectrum is lost, against about 3,100
cycles of stopped input at every round of block ends today. At one beam the
next spectrum waits the same 300 cycles only when it follows its block end
closely, as in ``top_sk_boundary_burst``. A plan switch still waits up to
300 cycles for another beam's test, once per switch.

We found no fault in these areas:

* Wrong flags. A beam's next spectrum waits until its own last flag is
  stored, another beam's spectrum reads only its own flags, and each channel
  of the block-end spectrum is read before its new flag is written. A fill or
  a spectrum blanked in the mean pipeline never ends a block.
* Deadlock. A held first sample waits on a test whose spectrum is complete in
  the buffer and leaves into staging that its batch's credit reserved, and
  nothing on that path waits for the input of excision, at one beam, at four
  and across a plan switch.
* A clear of one beam's flags and a flag write of another beam's test in one
  cycle. A beam's flags are cleared only by its own first sample of a new
  block, which waits for its own test, so the two never meet on one beam.
  A reset in mid-test clears flags, pending tests and block positions
  together.
* Flag reads. ``o_sk_flags`` and ``SKFLAG`` still change one channel at a
  time during a test, and the RTL stays at most one spectrum behind the model.
  With ``SK_EN`` clear the inline test writes zeros and blocks are counted.
* The packet variant's slot promise. The only time per block that excision
  is not ready shrinks from about ``3 NCHAN`` to about ``NCHAN`` cycles.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SK-1
     - Four beams at DECIM 1 in the order 0 to 3, beam 1 one sample ahead of
       the others, ``SK_EN`` 1, ``SK_LOG2M`` 4, CW in 8 channels of beam 0.
       A plan with ``SK_LOG2M`` 8 goes pending so that beam 1's sample at
       ``t mod 4 = 0`` takes it, and at excision this sample follows beam
       0's 16th accumulated sample of a block. Beam 1's first sample is taken
       in the cycle after beam 0's last, before the mean pipeline decides
       beam 0's block end, so no test is pending and the switch is not held.
       The plan is copied, and beam 0's test then runs with ``SK_LOG2M`` 8.
       Its middle term is 16 times too large, so every channel with power
       fails the upper bound (``SK_HI`` is under 16). ``RFI_SK_FLAG`` counts
       32 where the model counts 8, and ``SKFLAG`` of beam 0 reads all ones
       until beam 0's next spectrum, which starts a new block. If the decision
       reads the new ``M`` the test is skipped and the count is 0. New
       bounds or ``SK_EN`` 0 give wrong flags the same way.
     - medium
     - The spectrum that switches the plan also waits while a possibly
       block-ending spectrum of any beam is still in the mean pipeline, a
       few cycles at most. The plan is then fixed from that spectrum's first
       sample to the end of its test. The check becomes no plan switch while
       any test is pending or any block-end decision is open.
     - ``fb_sk_plan_switch`` and ``fb_pkt_sk_plan_switch``. Blocks end at
       ``t = 16k + 2`` after the first plan (its first batch carries
       ``restart``), so beams 0, 2 and 3 take one gap fill to move their
       block ends to ``t mod 4 = 3`` and beam 1 runs one sample ahead. The
       first switch moves ``SK_HI`` and the second ``SK_LOG2M``
   * - SK-2
     - Four beams, beam 0's test pending while its block-end spectrum is
       read out. In one state of the unit ``o_samp_ready`` must be high when
       norm offers beam 1's first sample and low when it offers beam 0's, and
       at a plan switch it depends on the epoch offered. *RFI excision*,
       section *Flow control*, states that it never depends on the sample
       offered.
     - low
     - Keep the hold as a registered bit per beam and one for the plan
       switch, and select by the offered beam and epoch, a short path from
       norm's FIFO register. The note then says that at ``BEAMS = 4`` ready
       for a first sample depends on its beam and epoch.
     - the handshake assertions of excision in ``fb_sk_in_step``,
       ``fb_sk_in_step_decim1`` and ``top_sk_boundary_burst``
   * - SK-3
     - Four beams at DECIM 1, full build. Beam 0's spectrum ``n`` ends its
       block and comes late by nearly a period, so ``n+1`` follows it at
       once (or beam 0's counter jumps just after ``n`` and its gap fills
       follow). Beam 0's next sample heads the input of excision and waits
       about 300 cycles. The samples of beams 1 to 3 wait behind it in
       norm's FIFO, and norm refuses input once 16 entries are queued, so a
       beam's block end still stops every beam. At one spectrum per 6,144
       cycles per beam the stop fits every beam's two slots and no spectrum
       is lost.
     - low
     - None for the rate. The four-beam section of *RFI excision* states
       the stop. A fill carrying neither ``restart`` nor a new epoch could
       pass the hold, because every channel of it is excluded and it is
       never accumulated, but that helps only the gap-fill form.
     - ``fb_sk_bunched`` and ``fb_pkt_sk_bunched``, and at one beam
       ``top_sk_boundary_burst``
   * - SK-4
     - Four beams, beam 3 resynchronizes and its first sample with
       ``restart`` is taken while beam 0's test is pending, which the change
       allows (it applies a clear of beam 3 and a flag write of beam 0 in one
       cycle). The check listed in *RFI excision*, section *Checks in
       the RTL*, that no plan switch or restart is taken while a test is
       pending, then fires.
     - low
     - The check becomes per beam: no new block of a beam while its own
       test is pending, and the plan-switch form of SK-1.
     - ``fb_sk_resync_pending`` and ``fb_pkt_sk_resync_pending``
   * - SK-5
     - These sentences become false. In *RFI excision*, section *Flag rule*:
       "To hold this rule the unit does not accept the first sample of a new
       spectrum while a spectrum ahead of it may still end a block" and "The
       test takes two cycles per channel, so the input stalls for about
       ``3 NCHAN`` cycles once per block". Section *Flow control*:
       "``o_samp_ready`` never depends on ``i_samp_valid`` or on the sample
       offered" (SK-2). Section *Checks in the RTL*: "the SK RAM: the test
       never overlaps accumulation, and no plan switch or restart is taken
       while a test is pending" (SK-4). Section *Four beams*: "At a block end
       the buffer holds its input until the new flags are stored, as for one
       beam, and this holds every beam's next spectrum for about three
       ``NCHAN`` cycles" and "the credits at norm's input keep it from
       costing a spectrum", which is false today as well. In the README's
       four-beam known issues the item that starts "At an SK block end of
       any beam". In the README's known issues "an SK test that may start
       three cycles early" and waiver 7 of the planted faults, which
       describe the test sequencer, and waiver 39, which says the test reads
       the sums. Rows 7 and 21 of the planted-fault table sit on the
       sequencer's interlock and its pending flag, and their lines may go.
       The fix of SR-5 above, "The input is held while a spectrum that may
       end a block is in the buffer".
     - low
     - Rewrite each with the change. Rows whose line is gone leave the
       planted-fault table, and a later draw adds rows.
     - review of the documents with the RTL
