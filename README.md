# Iguazu-FRB

Iguazu-FRB is a single-beam fast-radio-burst search engine for IHP SG13G2 at
96 MHz. It takes 256 frequency channels of 8-bit power, decimates and
normalizes them to signed 4-bit samples, removes RFI, dedisperses over 1,024
trial DMs through on-chip delay lines, scores five boxcar widths per trial,
clusters the detections and raises a fixed-latency trigger. Candidates leave
as two-beat records on a 64-bit AXI4-Stream, and a host programs the search
plan over AXI4-Lite. The block ships with a stream input and a packet input.

This is release 1.0 of the single-beam block, in both variants. The same RTL
also builds with `BEAMS=4` as a search of four formed beams that share the
engines (see *Four-beam build*), which is new since 1.0.

```
 spectra (AXI4-Stream, 64-bit)        Ethernet/IPv4/UDP frames (AXI4-Stream, 64-bit)
        |                                     |
    igz_srx     store and forward,        igz_prx    parse and check frames, realign,
        |       sequence check, fills         |      16-slot reorder window, fills
        \__________________  _________________/
                           \/   one channel per cycle
    igz_norm    decimation 1..8, running mean and variance, 4-bit requantization
        |
    igz_rfi     static mask, zero-DM subtraction, impulse blanking, spectral kurtosis
        |
    igz_dbuf    four staging slots, 16 banks of 16 channels x 2,048 samples
     |    ^
     v    |     16 windows and 16 delays per cycle
    igz_sum <-- igz_dly     sweep sequencer, delay accumulators, no multiplier
        |       four dedispersed samples per trial every 16 cycles
    igz_box     boxcars of 1, 2, 4, 8 and 16 samples
        |
    igz_snr     width-1 noise per 16-DM group, derived widths, threshold, S/N
        |
    igz_clus    storm detector, cluster table, trigger, ordered release, FIFO
        |
 candidates (AXI4-Stream, 64-bit), o_trig

    igz_regs    AXI4-Lite, shadow plan, COEF and mask, validation, counters, interrupt
```

`igz_core` holds everything from `igz_norm` down plus `igz_regs`.
`igz_frb_stream` is the stream-input top (`igz_srx` and the core) and
`igz_frb_pkt` the packet-input top (`igz_prx` and the same core). Their
ports differ only in the input stream.

## Features

- Stream input: eight channels per beat, `tlast` ends a spectrum, a 48-bit
  spectrum counter in `tuser`. Short, long, late and duplicate spectra are
  dropped and counted, gaps are filled with flagged spectra, and a watchdog
  keeps the search moving through an outage.
- Packet input: Ethernet II, IPv4 and UDP frames at one beat per cycle,
  never back-pressured. Ten drop causes are checked and counted (MAC error,
  lengths, EtherType, IPv4 header, fragments, header checksum, protocol,
  destination, payload header). Payloads are reordered within an 8-packet
  window, duplicates are dropped, losses are filled after a per-number
  deadline, and a large jump resynchronizes only once the old numbering has
  stopped. After a pause of the source the deadlines fall back in step with
  it, so only the numbers that missed their deadline are filled.
- Resynchronization after a source restart, confirmed by a run, so a stray
  counter never moves the expected number.
- Decimation by 1 to 8, per-channel running statistics and requantization
  without a divider, dithered so that integer input powers leave no slow
  offset in the samples, and dead-channel detection.
- RFI excision: static mask, zero-DM subtraction, impulse blanking and
  generalized spectral kurtosis, each with its plan enable.
- Brute-force dedispersion of 1,024 trials over 2,048-sample delay lines, with
  delays formed incrementally and rounded exactly as the model does.
- Boxcars at five widths. The noise of every width is derived from a
  censored width-1 estimate per 16-DM group, so S/N is in true standard
  deviations, with a host threshold and averaging rate.
- Friends-of-friends clustering in time and DM, one trigger per cluster,
  records in time order, a storm detector, and a candidate FIFO that counts
  overflows and never stalls the search.
- Shadow plans that switch at a batch boundary, validation of the largest
  delay, 64 counters and an interrupt. Every ready output comes from a
  register that is low in reset and the cycle after it. The C header is
  `sw/igz_regs.h`.
- Synthesis turns register enables into the kit's clock gates, which saves
  the switching of registers that hold their value and most of the hold
  padding.

The ports, registers, record and payload formats are specified in
`doc/interface.rst`, which also gives the search plan a host should load.
The unit notes in `doc/` give the arithmetic of each stage,
`doc/verification.rst` the testbench and test plan, and
`doc/design_review.rst` the reviews of the plan and of later changes.

## Builds

| build | channels | engines | trial DMs | use |
|---|---|---|---|---|
| full | 256 | 16 | 1,024 | product, `make synth` |
| layout | 64 | 4 | 256 | place and route, `make pnr` |
| test | 32 | 2 | 64 | most simulation, `make gls` |
| full4 | 256 | 16 | 1,024 (256 per beam) | four beams, `make synth BEAMS=4` |
| layout4 | 64 | 4 | 256 (64 per beam) | four beams, `make pnr BEAMS=4` |
| test4 | 32 | 2 | 128 (32 per beam) | four-beam simulation, `make gls BEAMS=4` |

## Four-beam build

With the parameter `BEAMS=4` each top searches four formed beams. The beams
share the plan, the mask, the engines and the delay lines, and each beam
gets a quarter of every delay line (512 samples), a quarter of the trial
contexts and a quarter of the engine time, so the macros of the delay lines,
boxcars and S/N statistics keep their single-beam sizes. `BEAMS=1` is the
released block, with the same ports, registers, records and results.

- Stream input: the beam index sits in `tuser[49:48]` above the counter, and
  spectra of the four beams interleave whole in any order and phase. `tready`
  stays high outside reset, each beam has two spectrum slots, and a spectrum
  whose beam has no free slot is dropped and counted for that beam.
- Packet input: the payload's beam id selects the beam, an id of 4 or more is
  dropped under its own cause, and each beam has its own reorder window,
  deadlines and 16 payload slots.
- Each beam keeps its own sequence state, watchdog, statistics, dead channels,
  SK state, staging slots, delay-line region, S/N statistics, blanking,
  storm detector, cluster table, release queue and 32-record candidate FIFO.
  A fault in one beam costs no other beam a spectrum, a record or a trigger.
- Credits at the input of normalization let a beam's spectrum in only when
  the beam has staging room. Sweeps go round-robin among beams with a
  complete batch, and every sweep runs upward. Normalization takes two
  channels per cycle before decimation.
- `o_trig` has one bit per beam, records carry the beam in beat 0, the
  beams' FIFOs are read out round-robin, and a register block of 32 counters
  per beam, `IRQ_BEAM` and `BEAM_SEL` sit beside the single-beam registers.

The interface specification's section *Four-beam build* gives the ports,
registers and rules, and `doc/design_review.rst` the review of the plan
(FB-1 to FB-6) with the tests that cover it.

## Running

| command | what it does |
|---|---|
| `make test VARIANT=stream` | unit and top-level tests of the stream top and the target measurements under the simulator; `VARIANT=pkt` for the packet top, `VARIANT=stream,pkt` for both; `KINDS=unit,system,pytest,script` runs only the rows of the kinds named |
| `make test TEST=name SEED=n` | one test with seed `n` for the bench's timing, the simulator and the case noise |
| `make test TEST=top_random SEED=n` | the constrained-random case drawn from seed `n`, of the packet top with `VARIANT=pkt` |
| `make test BEAMS=4 VARIANT=...` | the four-beam tests of `dv/tests/tests4.txt` on the test4 build (full4 for the occupancy row); `TEST=top_random SEED=n` draws a four-beam case; `BEAMS=4` also selects the four-beam builds for `lint`, `elab`, `synth`, `pnr` and `gls` |
| `make lint VARIANT=...` | Verilator `-Wall` and slang on the full, layout and test builds |
| `make elab VARIANT=...` | elaboration refusing latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs, side by side: delay-line pointers (one beam, and four beams with their regions), FIFO, skid buffer, release order, trigger count (one beam, and per beam at four), packet reorder window at windows 2 and 4 and with four beams at window 2, counter saturation and clear |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make mutant-proofs` | equivalence proofs of the planted faults that no test can see (minutes to over an hour each) |
| `make coverage` | every unit, top-level and system row of both variants at one and four beams under Verilator with assertions on, the top-level rows from a random start state: their results and the line and branch coverage of the RTL; `TEST=a,b` runs chosen rows |
| `make model` | the reference model's own tests |
| `make synth VARIANT=...` | synthesis of the full build with the SG13G2 SRAM macros |
| `make pnr VARIANT=...` | synthesis, place and route and equivalence of the layout build (outside CI, 30 and 42 minutes for the two variants run side by side with `JOBS=4` on a loaded machine) |
| `make gls VARIANT=...` | the synthesized test build from unknown values: reset check and one top-level case; `BEAMS=4` takes the test4 build of the stream top |

Tests are listed in `dv/tests/tests.txt` with the variants they run in, and
known issues in `dv/tests/known_issues.txt`. A listed known issue still runs,
and its failure is reported without failing the run. CI runs `.ci/run`,
which installs the Python packages of `dv/requirements.txt` and runs its steps
side by side. `make coverage` gives the result of every unit, top-level and
system row of both lists and both variants under Verilator, with assertions
on and the top-level rows from a random start state, and measures coverage.
`make test VARIANT=stream,pkt KINDS=unit,system,pytest,script` and the same
with `BEAMS=4` run the unit benches and system rows under the simulator, in
four states from unknown values, and the model's tests and target scripts.
`make mutants` runs the test of each planted fault under the simulator, and
`make formal`, lint and elab of both tops at one and four beams run beside
them. The four-beam rows are in `dv/tests/tests4.txt`. Each step's log is kept
in `build/ci/`, and a failing step fails the run. The split is argued in
*Verification*, section *Continuous integration*, with an estimate of about 25
minutes on an idle 8-core machine from timed samples. A whole run of
`.ci/run` on a clean clone with an empty HOME took 38 minutes on an 8-core
machine that was also running synthesis and gate-level runs of both builds
and other jobs, so the half hour it should take has not yet been shown. The
tools behind these targets, their versions and commands are in `tools/`
(`tools/README.rst`).

## Measured results

The single-beam figures below were measured on the release 1.0 RTL, except
where a row says *final RTL*, which is the RTL of this README (with the packet
deadline change, the requantization dither and the shared parking and
settings logic). The layouts, synthesis and gate-level runs of the final RTL
were made before its last change, which touched only assertion code of the
requantizer (`igz_norm_quant.sv`, outside synthesis).

| figure | target | measured | make target |
|---|---|---|---|
| engine occupancy, full build, 300 spectra at 6,144 cycles | at most 70% | 66.97% | `make test TEST=target1_occupancy` |
| spectra lost in that run | 0 | 0 | `make test TEST=target1_occupancy` |
| trigger latency after the last spectrum of a sweep | within W + 8 periods | every trigger of every top-level case of both variants within its bound | `make test VARIANT=stream,pkt` |
| S/N against the float matched filter, 200 pulses, widths 1 to 16 | every pulse at 0.80 or more | final RTL, pulse seed 7: 200 of 200, lowest 0.804, mean 0.907 (seed 8: 200 of 200, lowest 0.804; seed 9: 198 of 200, see *Known issues*) | `make test TEST=target3_snr` |
| RFI test, reduced build, pulses at ideal S/N 15 found | at least 95% | stream 100 of 100; packet (1% loss, 0.5% reordering) 100 of 100 | `make test TEST=target4_rfi` |
| RFI test, false candidates over 50,000 spectra at threshold 8 | at most 2 | stream 0, packet 0 | `make test TEST=target4_rfi` |
| line and branch coverage of the RTL, both variants at one and four beams | 90% each | final RTL: 99.9% lines (3,938 of 3,942), 98.9% branches (1,742 of 1,762), over 250 runs; the top-level rows alone, one beam: stream 97.7% / 95.3%, packet 98.0% / 95.7% | `make coverage` |
| planted faults caught | 30, at most two waived | final RTL, 47 rows: 38 caught, 7 proved equivalent, 2 waived; two rows left the table (line gone, does not build) | `make mutants`, `make mutant-proofs` |
| layout build routed at 10.4 ns, slow and fast corners | no negative slack, no router DRC, every net routed | final RTL, stream: setup +1.577 / +3.567 ns, hold +0.233 / +0.094 ns, 0 DRC, 0 unrouted, 233,568 cells, 17 macros, 53% utilization; packet: setup +1.581 / +3.735 ns, hold +0.203 / +0.104 ns, 0 DRC, 0 unrouted, 243,155 cells, 18 macros, 55% utilization | `make pnr VARIANT=stream`, `make pnr VARIANT=pkt` |
| routed netlist equal to the RTL | proved | final RTL, equivalent for both variants (proof starts from two cycles of reset) | `make pnr VARIANT=stream`, `make pnr VARIANT=pkt` |
| hold buffers inserted in the layout build | none set by the requirements | final RTL, with clock gates: stream 12,786, packet 13,584; without them, on the RTL before the last unit splits of release 1.0: stream 33,975, packet 35,362 | `make pnr VARIANT=stream`, `make pnr VARIANT=pkt` |
| full build, slow corner, 10.4 ns | no negative slack | final RTL, met by the synthesis estimate of the layout: stream 0.05 ns to spare, 226,631 cells, 55,332 flops, 48 macros; packet 0.12 ns to spare, 225,850 cells, 53,779 flops, 49 macros | `make synth VARIANT=stream`, `make synth VARIANT=pkt` |
| synthesized test build of either top from unknown values | every control output known out of reset, one top-level case passes | final RTL, stream: 9 of 9 control outputs known from reset release, `latency_decim1` passes (5 records, 5 triggers); packet: 9 of 9 known, `pkt_loss_decim1` passes (2 records, 2 triggers) | `make gls VARIANT=stream`, `make gls VARIANT=pkt` |

The synthesis figure of the full build is an estimate before placement. With
ideal clocks and wires by fan-out alone, before the estimate buffers the nets
of fan-out 64 that synthesis leaves to the layout, the same runs report a
worst slack of -6.37 ns (stream) and -6.63 ns (packet) on the final RTL. The
full build has not been placed.
KLayout DRC and LVS and power analysis have not been run.

### Four-beam build

Rows marked *final RTL* were measured on the RTL of this README. The other
four-beam rows were measured on the RTL of the first four-beam build, before
the packet deadline change, the requantization dither and the shared parking
and settings logic, and were not run again.

| figure | target | measured | make target |
|---|---|---|---|
| four-beam top-level tests, both variants, test4 build | every record, trigger and counter as the model gives them | final RTL: 69 rows pass, no listed known issue among them | `make test VARIANT=stream,pkt BEAMS=4` |
| engine occupancy, full4 build, 300 spectra per beam at 6,144 cycles, four beams interleaved | at most 70% | final RTL: 67.80% | `make test BEAMS=4 TEST=target4_occupancy` |
| spectra lost in that run, per beam | 0 | 0 in every beam (300 accepted, no slot drop, no fill) | `make test BEAMS=4 TEST=target4_occupancy` |
| trigger latency of every beam | within W + 8 periods of its beam | every trigger of every four-beam case within its bound | `make test VARIANT=stream,pkt BEAMS=4` |
| S/N against the float matched filter, 200 pulses in every beam of full4 | every pulse at 0.80 or more | missed: 794 of 800; beam 0 200 of 200 (lowest 0.801), beam 1 199, beam 2 196, beam 3 199 (lowest 0.786, widths 12 to 14) | `make targets4` |
| RFI test, every beam of test4 carrying pulses and RFI, both variants | at least 95% found, at most 2 false | 100 of 100 found in every beam, 0 false, stream and packet | `make targets4` |
| full4 build, slow corner, 10.4 ns | no negative slack | final RTL, met by the synthesis estimate of the layout: stream 0.07 ns to spare, 311,435 cells, 80,169 flops, 55 macros; packet 0.16 ns to spare, 336,732 cells, 86,988 flops, 57 macros (worst slack by ideal clocks -6.19 and -8.27 ns) | `make synth BEAMS=4 VARIANT=stream`, `make synth BEAMS=4 VARIANT=pkt` |
| layout4 build routed at 10.4 ns, slow and fast corners | no negative slack, no router DRC, every net routed | stream: setup +0.562 / +3.237 ns, hold +0.115 / +0.092 ns, 0 DRC, 0 unrouted, 325,664 cells, 25 macros, 74% utilization; packet: setup +1.197 / +3.582 ns, hold +0.232 / +0.106 ns, 0 DRC, 0 unrouted, 351,730 cells, 27 macros, 79% utilization (56 and 59 minutes side by side with `JOBS=4` on a loaded machine) | `make pnr BEAMS=4 VARIANT=stream`, `make pnr BEAMS=4 VARIANT=pkt` |
| routed layout4 netlist equal to the RTL | proved | stream equivalent (proof starts from two cycles of reset); packet equivalent | `make pnr BEAMS=4 VARIANT=stream`, `make pnr BEAMS=4 VARIANT=pkt` |
| hold buffers inserted in the layout4 build | none set by the requirements | stream 24,384, packet 26,188 | `make pnr BEAMS=4 VARIANT=stream`, `make pnr BEAMS=4 VARIANT=pkt` |
| line and branch coverage, four-beam top-level rows of both variants | 90% each | final RTL: stream 98.8% lines / 95.8% branches, packet 98.9% / 96.2% (the whole figure, with every bench, is in the row of the single-beam table) | `make coverage` |
| synthesized test4 build of the stream top from unknown values | every control output known out of reset, one four-beam case passes | final RTL: 12 of 12 control outputs (four `o_trig` bits) known from reset release, `fb_interleave_fixed` passes (1,320 spectra, 8 records, 8 triggers) | `make gls BEAMS=4` |

## Known issues

None of the issues below corrupts a record or hangs the block within the
specification's limits. The clusterer's order limit needs a storm of more
than 2^31 samples.

- After a pause of the packet source, its own late numbers restart the hold
  deadline, so a cluster that waits for data gets its next samples up to
  `FE_PERIOD + FE_TIMEOUT` later than a fill would have given them, and its
  trigger can come about a period past `W + 8` (design review RV-1). The
  stream watchdog behaves the same way.
- A late duplicate of a number already sent as data also restarts the hold
  deadline. It can delay the fill of a lost packet by up to
  `FE_PERIOD + FE_TIMEOUT`, and stale copies that keep coming once per
  interval after the source has stopped hold off every fill and
  resynchronization while they come (RV-2). A restart puts the deadline one
  period after the late packet however far below `E` it is, which costs one
  fill after a pause followed by a loss (RV-3).
- The single-beam text of the interface specification allows about 3.2
  decimated periods of hold at `DECIM = 1`, while the latency budget leaves
  about 2.2, as the four-beam text gives (RV-4). The two figures have not
  been reconciled.
- After the input stops, the watchdog's zero-power fills can give width-16
  hits at the edge from data to fills. One random case, with a dead channel
  under zero-DM subtraction, raised `o_trig` for such a cluster (its record
  carries `FILL`) and kept the watchdog filling past `DECIM x (W + 8)` while
  the cluster was open. Model and RTL agree, and the random cases now turn
  the watchdog off after their last spectrum.
- The S/N margin is thin. With the requantization dither, pulse seeds 7 and 8
  of the S/N script (`PYTHONPATH=dv/model python3 -m igz_model snr-target
  --seed N`) put 200 of 200 pulses at 0.80 or more of the float matched
  filter (lowest 0.804 each), but on seed 9 two pulses fall under it: width
  12 at trial 119 (0.790) and width 13 at trial 176 (0.797). The loss budget
  (`snr-budget`) puts requantization at the cost of 4-bit rounding and the
  rest in the power-of-two boxcars and the young noise estimate near the
  start of a stream, each at its inherent cost (*Verification*, section on
  the S/N target).
- With the search plan's long normalization baseline (1,024 spectra), a gain
  step of two on every channel gave 8 to 10 false candidates on seeds 1 to 3
  of the test build, all within 2,300 spectra of the step and most at width
  16 (`PYTHONPATH=dv/model python3 -m igz_model weakness --run gain-step`).
  An earlier run, whose script was not kept, had given 16 to 23. The plan
  guidance tells the host to apply the plan again after a known gain change,
  which restarts the statistics.
- The search plan turns zero-DM subtraction off, so broadband impulses
  between about 1.5 sigma per channel and the impulse threshold pass as
  candidates at trial 0. Impulses of 1.5, 2.0 and 2.5 sigma added every
  1,000 spectra to the RFI sky gave 102 to 110 false candidates over 50,000
  spectra on seeds 1 to 3 (same command, `--run weak-impulses`), where an
  earlier run, whose script was not kept, had given 97. A site with such RFI
  turns zero-DM on at the cost of trials 0 to 3.
- Widths 2 to 16 take their noise from width 1 on the assumption of noise
  that is white in time. With SK off and the carriers of the RFI sky left in,
  the derived deviation was 12 to 13% under the measured spread at widths 4
  and 8, 6% under at width 2 and 8 to 11% over at width 16, with no false
  candidate over 50,000 spectra on seeds 1 to 3 (same command,
  `--run coloured-noise`). A run before the final arithmetic, whose script
  was not kept, had read widths 4 and 8 about 11% low.
- Two planted faults are waived: an SK test that may start three cycles
  early, which moves only cycle timing that no document fixes, and a write of
  the SK sums in the cycle after reset, which the first spectrum of every
  block overwrites before it is read.
- If the held records of the clusterer span more than half the 32-bit sample
  time circle, the wrap-safe order is no longer consistent. That needs a storm
  of more than 2^31 samples.
- The reorder-window proof at window 4 took 514 s of processor time and 10
  to 40 minutes of wall time on a loaded machine.
- CI should take about half an hour. Its steps now run side by side, and an
  estimate from timed samples gives about 25 minutes on an idle 8-core
  machine, but the one whole run on the final tree took 38 minutes on a
  machine that was also running other jobs.
- The assertion `a_load_zero_fv` of the packet window's settings
  (`igz_prx_settings`) checks registers that are not reset, so it fires for a cycle after a power-up reset
  shorter than four cycles. A fill decision needs them only once the hold
  timeout is on and a first packet has set `E`, which takes longer than that
  (this was found by reading the logic and one random bench run, and no test
  drives such a reset from unknown values).
- In the random cases the settle reads before a counter clear do not alone
  outlast the pipeline, although the test plan says they do. A case drawn
  from seed 105, stripped of its short and long spectra and of its counter
  reads, read `NORM_SPECTRA` one high after the clear. The counter reads that
  follow the settle reads give the margin in the drawn cases.
- Hold repair still inserts 12,800 to 13,600 buffers in each layout build. The
  kit has no flip-flop with an enable, so synthesis turns register enables
  into clock gates (`sg13g2_lgcp_1`), which took the count down from about
  34,000. The report of the paths before repair
  (`build/pnr/<variant>/4_hold_before_repair.txt`) shows where the rest go.
  About 6,400 to 6,800 endpoints are register-to-register stages with no
  logic between, and 3,600 to 4,200 are port inputs and the reset, which need
  padding because the clock tree's delay differs by about 1 ns between the
  corners and one minimum input delay cannot match both. The clock trees of
  the gated layouts of release 1.0 had 8,559 (stream) and 17,410 (packet)
  buffers, against 12,508 and 7,572 in the last layouts without gates.
- Fast-corner hold slack of both layouts (+0.094 ns stream, +0.104 ns
  packet) is under the flow's 0.2 ns margin, though not negative.

### Four-beam build

- The S/N target is missed in the four-beam measurement. Before the
  requantization dither 6 of 800 pulses fell between 0.786 and 0.799 of the
  float matched filter; with the first form of the dither (`5 t + 9 c`) the
  loss budget put 797 of 800 at 0.80 or more (beam 1, width 14, 0.793; beam
  2, width 13, 0.794; beam 3, width 10, 0.794), all near the start of a
  stream. The four-beam measurement was not run again on the final form of
  the dither.
- The clusterer keeps one cluster table and release queue in logic and parks
  the three other beams' copies in about 18,400 flops, exchanged in one cycle
  at a sweep boundary. Parking them in SRAM would save much of that area at
  the cost of a swap over several cycles. The packet front end keeps a whole
  reorder window per beam, with one set of settings registers for the four.
  The full4 builds have 80,169 (stream) and 86,988 (packet) flops, against
  about 55,000 for one beam (the packet build had 86,909 before the settings
  were shared and the late-packet rule was added).
- At an SK block end of any beam, rfi holds every beam's next spectrum for
  about three `NCHAN` cycles until the new flags are stored. Results do not
  depend on it, and credits keep it from costing a spectrum.
- In the cases with a stepping source and with repeated jumps of 8
  (`fb_step3`, `fb_jumps8` and their packet forms) the faulty beam's records
  are not compared, and its counters are checked only as ranges, because its
  slot drops depend on sweep timing that the model does not follow. The
  model takes spectra in the order the front ends decide them, and the cases
  with a plan switch leave the input idle across the switch. The model does
  not follow the stream watchdog's pause while both of a beam's slots are
  full, and the random draw keeps the slots from filling.
- The assertion that no old-epoch batch is staged once a new-epoch sweep has
  started sits in dbuf, and planted fault 49 breaks the rule. Only the
  `dedisp` unit bench builds the state that catches it: `fb_plan_switch`
  passes with the fault, because no sweep there is chosen while batches of
  both epochs wait in different beams.
- The four-beam packet random draws of seeds 25 and 32 (`make test
  VARIANT=pkt BEAMS=4 TEST=top_random SEED=n`), each with a stepping source
  in an unchecked beam and a plan switch, give records of clean beams after
  the switch that differ from the model. They fail the same way on the tree
  before the packet deadline change. The cause is not settled: the common
  switch point may follow the unchecked beam's timing, which the model does
  not predict.
- Which trial wins an S/N tie between neighbouring trials (FB-4) was checked
  on the model's hits, not on the records of a tie.
- Planted fault 39 is waived on reasoning alone.
- The layout4 builds are denser than the single-beam layouts (74% and 79%
  utilization on the same die) and need 24,384 (stream) and 26,188 (packet)
  hold buffers. Their hold slack is positive but under the flow's 0.2 ns
  margin at the fast corner (+0.092 and +0.106 ns) and, for the stream
  layout, at the slow corner (+0.115 ns).

