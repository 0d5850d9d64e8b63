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
engines (see *Four-beam build*), and with `TIERS=4` as a search that adds
time-scrunched tiers of higher DMs to the single beam (see *Tiered search*).
Both are new since 1.0.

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
   (igz_scr)    TIERS=4 only: time-scrunched tiers 1 to 3, sent after tier 0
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
  keeps the search moving through an outage. While a cluster waits to fire,
  late arrivals do not hold the watchdog back, so the trigger keeps its
  bound after a pause.
- Packet input: Ethernet II, IPv4 and UDP frames at one beat per cycle,
  never back-pressured. Ten drop causes are checked and counted (MAC error,
  lengths, EtherType, IPv4 header, fragments, header checksum, protocol,
  destination, payload header). Payloads are reordered within an 8-packet
  window, duplicates are dropped, losses are filled after a per-number
  deadline, and a large jump resynchronizes only once the old numbering has
  stopped. After a pause of the source the deadlines fall back in step with
  it, so only the numbers that missed their deadline are filled. Each filled
  number moves a deadline at most once and never while a cluster waits to
  fire, so stale copies cannot hold off the fills and a pause cannot delay a
  trigger.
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
| fullt | 256 | 16 | 1,024 (shared by four tiers) | tiered search, `make synth TIERS=4` |
| layoutt | 64 | 4 | 256 (shared by four tiers) | tiered search, `make pnr TIERS=4` |
| testt | 32 | 2 | 64 (shared by four tiers) | tiered simulation, `make gls TIERS=4` |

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
(FB-1 to FB-6), a block-end loss found after the build (FB-7) and the
review of its mend (SK-1 to SK-5), each with the tests that cover it.

## Tiered search

With the parameter `TIERS=4` the single-beam tops also search DMs whose
delays reach past a one-tier delay line, on time-scrunched data. Tier `k`
(0 to 3) works on samples of `2^k` decimated samples and on trials `2^k` DM
steps apart, with its delays counted in its own samples through the same
`COEF`. The tiers share the delay lines, the trial rows and the engine time,
each in a part that the plan sets. With regions of 256, 256, 512 and 1,024
samples, 160, 80, 240 and 480 trials and a largest `COEF` of 102,220 (1.56
samples per DM step) the deepest delay is 7,976 decimated samples, against
2,040 for a one-tier plan. `TIERS=1` is the
released block, and a plan of one tier on the tiered build gives the
released records bit for bit.

- `igz_scr`, between `igz_rfi` and `igz_dbuf`, keeps per-channel running
  sums of tiers 1 to 3 in a two-port RAM, requantizes a completed tier
  sample to 4 bits by a shift-and-add `1/sqrt(2)` with rounding half up, and
  sends each completed tier spectrum as a pass of its own while excision
  waits.
- A plan switch with tiers on either side waits for a multiple of
  `4 x 2^(T-1)` decimated samples, so no tier sample or batch straddles it.
- The delay buffer stages four batches per tier and sweeps them in the order
  they complete. Each tier reads its own plan-set region, which wraps on its
  own. With two or more tiers every sweep runs upward from a base RAM of
  `COEF x DM0_k`, formed by shift-and-add at the switch.
- Box and S/N rows sit at the tier's base row plus the trial, S/N groups
  never span two tiers, and every tier is blanked for its own largest delay
  and warm-up in its own samples.
- One cluster table, release queue and candidate FIFO serve every tier, on
  common axes of decimated time and one-tier trial position. A cluster near
  or across a tier boundary waits on the coarser tier, so a pulse seen by
  two tiers gives one trigger and one record, and records leave in time
  order across tiers. Records carry the tier, the trial within it, the width
  in its samples and the DM range in one-tier trials.
- The plan gains `PLAN_TIERS` and per tier `NDM_k`, `DM0_k` and `REGION_k`
  in a register block at 0x800, validated with causes of their own.
  `TIERS=4` with `BEAMS=4` stops at elaboration.

The interface specification's section *Tiered search* gives the plan,
registers, arithmetic, record layout and trigger bound, and
`doc/design_review.rst` the review of the plan (TS-1 to TS-4) and of the RTL
(TS-5 to TS-7), each with the tests that cover it.

## Running

The tests and the model need the Python packages of `dv/requirements.txt`
(`python3 -m pip install -r dv/requirements.txt`), and the packet cases need
its scapy.

| command | what it does |
|---|---|
| `make test VARIANT=stream` | unit and top-level tests of the stream top and the target measurements under the simulator; `VARIANT=pkt` for the packet top, `VARIANT=stream,pkt` for both; `KINDS=unit,system,pytest,script` runs only the rows of the kinds named |
| `make test TEST=name SEED=n` | one test, or several separated by commas, with seed `n` for the bench's timing, the simulator and the case noise |
| `make test TEST=top_random SEED=n` | the constrained-random case drawn from seed `n`, of the packet top with `VARIANT=pkt` |
| `make test BEAMS=4 VARIANT=...` | the four-beam tests of `dv/tests/tests4.txt` on the test4 build (full4 for the occupancy row); `TEST=top_random SEED=n` draws a four-beam case; `BEAMS=4` also selects the four-beam builds for `lint`, `elab`, `synth`, `pnr` and `gls` |
| `make test TIERS=4 VARIANT=...` | the tiered tests of `dv/tests/tests_tiers.txt` on the testt build (fullt for the occupancy rows); `TIERS=4` also selects the tiered builds for `lint`, `elab`, `synth`, `pnr` and `gls`, and is refused together with `BEAMS=4` |
| `make lint VARIANT=...` | Verilator `-Wall` and slang on the full, layout and test builds |
| `make elab VARIANT=...` | elaboration refusing latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs, side by side: delay-line pointers (one beam, four beams with their regions, and four tiers with regions moved by a plan switch), FIFO, skid buffer, release order (across tiers only as a check bounded at 29 cycles, see *Known issues*), trigger count (one beam, and per beam at four), packet reorder window at windows 2 and 4 and with four beams at window 2, counter saturation and clear |
| `make formal-long` | the release order across tiers bounded at 35 cycles (outside CI, 86 minutes at the lowest priority on a loaded machine) |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make mutant-proofs` | equivalence proofs of the planted faults that no test can see (minutes to over an hour each) |
| `make coverage` | every unit, top-level and system row of both variants at one and four beams and at four tiers under Verilator with assertions on, the top-level rows from a random start state: their results and the line and branch coverage of the RTL; `TEST=a,b` runs chosen rows |
| `make model` | the reference model's own tests |
| `make targets1` | the model's S/N measurement on pulse seeds 1 to 10 and on the short streams of `dv/tests/cases/snr/draws.json` (outside CI, about 12 minutes at `JOBS=3`) |
| `make targets4`, `make targetst` | the S/N and RFI measurements of the model on every beam of the four-beam builds and on every tier of the tiered builds (outside CI) |
| `make synth VARIANT=...` | synthesis of the full build with the SG13G2 SRAM macros; fails when the worst setup slack of the synthesis estimate is negative or cannot be read |
| `make pnr VARIANT=...` | synthesis, place and route and equivalence of the layout build (outside CI, 13 to 32 minutes each, and longer where an equivalence proof runs to its budget, see *Measured results*); fails on a router DRC violation, an unrouted net, or negative setup or hold slack at either corner |
| `make gls VARIANT=...` | the synthesized test build from unknown values: reset check and one top-level case; `BEAMS=4` takes the test4 build of the stream top and `TIERS=4` its testt build |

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
`make test VARIANT=stream,pkt TIERS=4` runs every row of the tiered list,
which has top-level rows, two system rows, two clusterer bench rows and a
script row, under the simulator as well. A
test step that finds no row fails.
`make mutants` runs the test of each planted fault under the simulator, and
`make formal`, lint and elab of both tops at one and four beams and at four
tiers run beside them. The four-beam rows are in `dv/tests/tests4.txt` and the
tiered rows in `dv/tests/tests_tiers.txt`. Each step's log and time are kept
in `build/ci/`, and a failing step fails the run. The split is argued in
*Verification*, section *Continuous integration*, with an estimate of about 25
minutes on an idle 8-core machine from timed samples, made before the
tiered rows were added. A whole run of `.ci/run` on a clean clone of the
tree before the tiered search, with an empty HOME, passed in 26 minutes on
an idle 8-core machine (250 Verilator rows). A whole run on a clean clone of
this tree with an empty HOME passed in 46 minutes on an 8-core machine
that was also running an equivalence proof. Its longest step was `make
coverage` (2,664 s, 380 rows), then formal (1,012 s) and the tiered list
under the simulator (597 s), and `build/` peaked at 1.2 GB. Each
step removes its large intermediates once its results are taken, and the
run prints the peak disk use of `build/`. The tools behind
these targets, their versions and commands are in `tools/`
(`tools/README.rst`).

## Timing sign-off

Synthesis and layout read one constraint file, `syn/igz_frb.sdc`. It has a
single clock of 10.4 ns, separate minimum and maximum delays on every port,
and a clock uncertainty of 0.25 ns for setup and for hold. No derate is set,
so for hold the uncertainty is the whole sign-off margin. It stands for the
on-chip variation between the launch and capture branches of a clock tree
of 18 to 21 levels with thousands of clock gates.

- `make synth` fails when the worst setup slack of the synthesis estimate of
  the layout is below zero, when the estimate was timed at a period other
  than 10.4 ns, or when the figure cannot be read. The figure goes to
  `build/synth/<top>_full<tag>_slack.txt`.
- `make pnr` fails on any router DRC violation or unrouted net, and on any
  setup or hold slack below zero at the slow or fast corner. The slacks are
  timed with the uncertainty, so a hold slack of zero still keeps the
  0.25 ns margin.
- Hold repair in the layout aims 0.2 ns further (`HOLD_SLACK_MARGIN` in
  `syn/config.mk`), because the extracted wires take back part of what the
  repair counted on. After the flow's own repair, `syn/cts_hold.tcl` repeats
  hold repair with a buffer cap of 40% of the design instead of 20%.

Every layout of the tables below was run and timed with these constraints.

## Measured results

Every figure below was measured on the RTL of this README unless its row
says otherwise. The S/N and RFI rows come from the model, which the
bit-exact top-level cases tie to the RTL. The layout, synthesis and
gate-level runs of both tops were made on the RTL of this README.

| figure | target | measured | make target |
|---|---|---|---|
| engine occupancy, full build, 300 spectra at 6,144 cycles | at most 70% | 66.97% | `make test TEST=target1_occupancy` |
| spectra lost in that run | 0 | 0 | `make test TEST=target1_occupancy` |
| trigger latency after the last spectrum of a sweep | within W + 8 periods | every trigger of every top-level case of both variants within its bound | `make test VARIANT=stream,pkt` |
| S/N against the float matched filter, 200 pulses, widths 1 to 16, 1,024 trials | every pulse at 0.80 or more | target missed: pulse seeds 1 to 10 put 1,996 of 2,000 at 0.80 or more (lowest 0.778, mean 0.909 to 0.916 per seed, 1, 0, 1, 0, 0, 0, 0, 1, 0, 0 under 0.80); short streams on 64 trials put 250 of 280 at 0.80 or more (lowest 0.633); no storm started (see *Known issues*) | `make targets1`; the CI row `make test TEST=target3_snr` runs seed 7 alone and passes (200 of 200, lowest 0.808) |
| RFI test, reduced build, pulses at ideal S/N 15 found | at least 95% | stream 100 of 100; packet (1% loss, 0.5% reordering) 100 of 100 | `make test TEST=target4_rfi` |
| RFI test, false candidates over 50,000 spectra at threshold 8 | at most 2 | stream 0, packet 0 | `make test TEST=target4_rfi` |
| line and branch coverage of the RTL, both variants at one and four beams and at four tiers | 90% each | 99.8% lines (4,534 of 4,542), 98.8% branches (2,011 of 2,035), over 380 runs; the top-level rows alone, one beam: stream 94.5% / 91.4%, packet 95.0% / 92.0% | `make coverage` |
| planted faults caught | 30, at most two waived | 54 rows: 45 caught, 9 proved equivalent, none waived; seven drawn rows left the table (line gone, or the fault does not build), and rows 1 and 39 were run again after the SK test went inline | `make mutants`, `make mutant-proofs` |
| layout build routed at 10.4 ns, slow and fast corners | no negative slack, no router DRC, every net routed | hold timed with the 0.25 ns uncertainty; stream: setup +0.980 / +3.396 ns, hold +0.275 / +0.024 ns, 0 DRC, 0 unrouted, 247,879 cells, 17 macros, 54% utilization; packet: setup +1.075 / +3.357 ns, hold +0.367 / +0.076 ns, 0 DRC, 0 unrouted, 256,519 cells, 18 macros, 56% utilization | `make pnr VARIANT=stream`, `make pnr VARIANT=pkt` |
| routed netlist equal to the RTL | proved | equivalent for both variants (proof starts from two cycles of reset) | `make pnr VARIANT=stream`, `make pnr VARIANT=pkt` |
| hold buffers inserted in the layout build | none set by the requirements | with clock gates, a hold uncertainty of 0.25 ns and a repair aim 0.2 ns past it: stream 25,338, packet 26,635; without clock gates, a hold uncertainty of 0.05 ns, on the RTL before the last unit splits of release 1.0: stream 33,975, packet 35,362 | `make pnr VARIANT=stream`, `make pnr VARIANT=pkt` |
| full build, slow corner, 10.4 ns | no negative slack | met by the synthesis estimate of the layout: stream 0.111 ns to spare, 225,613 cells, 55,434 flops, 48 macros; packet 0.042 ns to spare, 226,736 cells, 53,922 flops, 49 macros | `make synth VARIANT=stream`, `make synth VARIANT=pkt` |
| synthesized test build of either top from unknown values | every control output known out of reset, one top-level case passes | stream: 9 of 9 control outputs known from reset release, `latency_decim1` passes (360 spectra, 5 records, 5 triggers); packet: 9 of 9 known, `pkt_loss_decim1` passes (357 spectra, 2 records, 2 triggers) | `make gls VARIANT=stream`, `make gls VARIANT=pkt` |

The synthesis figure of the full build is an estimate before placement. With
ideal clocks and wires by fan-out alone, before the estimate buffers the nets
of fan-out 64 that synthesis leaves to the layout, the same runs report a
worst slack of -5.75 ns (stream) and -7.25 ns (packet) on an earlier RTL.
The full build has not been placed. The six layouts took 13 to 32 minutes
each, equivalence proof included, except the packet layout4 build, whose
proof ran to its budget (142 minutes in all). They ran two to four side by
side with `JOBS=2`, beside synthesis, regression and CI runs. KLayout DRC and LVS and power
analysis have not been run.

### Four-beam build

The S/N and RFI rows come from the model, run again with the final
requantization dither.

| figure | target | measured | make target |
|---|---|---|---|
| four-beam top-level tests, both variants, test4 build | every record, trigger and counter as the model gives them | 80 top-level rows pass under Verilator in `make coverage`, no listed known issue among them | `make test VARIANT=stream,pkt BEAMS=4` |
| engine occupancy, full4 build, 300 spectra per beam at 6,144 cycles, four beams interleaved | at most 70% | 67.80% | `make test BEAMS=4 TEST=target4_occupancy` |
| spectra lost in that run, per beam | 0 | 0 in every beam | `make test BEAMS=4 TEST=target4_occupancy` |
| spectra lost with four beams in step at the fastest allowed rate, SK blocks of 16 | 0 | 0 in every beam at DECIM 8, 4 and 1 on full4 and at DECIM 8 on test4, with `SK_EN` set and clear | `make test BEAMS=4 TEST=fb_sk_in_step,fb_sk_in_step_off,fb_sk_in_step_decim4,fb_sk_in_step_decim1,fb_sk_in_step_test4` |
| trigger latency of every beam | within W + 8 periods of its beam | every trigger of every four-beam case within its bound | `make test VARIANT=stream,pkt BEAMS=4` |
| S/N against the float matched filter, 200 pulses in every beam of full4 | every pulse at 0.80 or more | pulse seed 7, target missed: 798 of 800 at 0.80 or more; beam 0 200 of 200 (lowest 0.804), beam 1 199 (lowest 0.782), beam 2 200 (lowest 0.808), beam 3 199 (lowest 0.797), mean 0.905 to 0.908 (see *Known issues*) | `make targets4` |
| RFI test, every beam of test4 carrying pulses and RFI, both variants | at least 95% found, at most 2 false | seed 11: 100 of 100 found in every beam, 0 false, stream and packet | `make targets4` |
| full4 build, slow corner, 10.4 ns | no negative slack | met by the synthesis estimate of the layout: stream 0.339 ns to spare, 316,670 cells, 80,278 flops, 55 macros; packet 0.082 ns to spare, 338,455 cells, 87,257 flops, 57 macros | `make synth BEAMS=4 VARIANT=stream`, `make synth BEAMS=4 VARIANT=pkt` |
| layout4 build routed at 10.4 ns, slow and fast corners | no negative slack, no router DRC, every net routed | hold timed with the 0.25 ns uncertainty; stream: setup +0.540 / +3.281 ns, hold +0.399 / +0.035 ns, 0 DRC, 0 unrouted, 358,436 cells, 25 macros, 77% utilization; packet: setup +0.413 / +3.153 ns, hold +0.418 / +0.077 ns, 0 DRC, 0 unrouted, 388,546 cells, 27 macros, 83% utilization | `make pnr BEAMS=4 VARIANT=stream`, `make pnr BEAMS=4 VARIANT=pkt` |
| routed layout4 netlist equal to the RTL | proved | stream equivalent (proof starts from two cycles of reset, 708 s); packet missed: the proof reached its budget of 7,200 s with no verdict (exit 2), so `make pnr BEAMS=4 VARIANT=pkt` fails (see *Known issues*) | `make pnr BEAMS=4 VARIANT=stream`, `make pnr BEAMS=4 VARIANT=pkt` |
| hold buffers inserted in the layout4 build | none set by the requirements | stream 44,514 (of which the summary counts 44,311, leaving out 203 of a repair at floorplan), packet 48,480 (the summary counts 48,237, leaving out 243 of a repair at placement) | `make pnr BEAMS=4 VARIANT=stream`, `make pnr BEAMS=4 VARIANT=pkt` |
| line and branch coverage, four-beam top-level rows of both variants | 90% each | stream 95.8% lines / 92.0% branches, packet 96.2% / 92.5% (the whole figure, with every bench, is in the row of the single-beam table) | `make coverage` |
| synthesized test4 build of the stream top from unknown values | every control output known out of reset, one four-beam case passes | 12 of 12 control outputs (four `o_trig` bits) known from reset release, `fb_interleave_fixed` passes (1,320 spectra, 8 records, 8 triggers) | `make gls BEAMS=4` |
| four-beam packet random draws, seeds 41 to 80 | every record, trigger and counter as the model gives them | 40 of 40 pass, and 40 of 40 stream draws of the same seeds | `make test VARIANT=pkt BEAMS=4 TEST=top_random SEED=n` |

### Tiered build

The S/N and RFI rows come from the model alone (seeds 7 and 11), measured by
`make targetst` outside CI, so they stand for the RTL only through the
bit-exact tiered cases.

| figure | target | measured | make target |
|---|---|---|---|
| tiered tests, both variants, testt build | every record, trigger and counter as the model gives them | 99 rows, 98 pass; `clus_tier_skip` fails as a listed known issue (TS-8) | `make test TIERS=4 VARIANT=stream,pkt` |
| engine occupancy, fullt build, 300 spectra at 6,144 cycles, four tiers of 256 rows | at most 70% | 31.64% | `make test TIERS=4 TEST=target_t_occupancy` |
| engine occupancy, the same with 976 rows in tier 0 and 16 in each other tier | at most 70% | 65.01% | `make test TIERS=4 TEST=target_t_occupancy_tier0` |
| spectra lost in those runs | 0 | 0 in both | `make test TIERS=4 TEST=target_t_occupancy`, `make test TIERS=4 TEST=target_t_occupancy_tier0` |
| trigger latency of every tier | within W + 8 periods of the tier the cluster waits on | every trigger of every tiered case within the exact bound that the model gives its record. With W 4 the bound is 12 periods of the tier, and the latest trigger of each tier in `tier_latency_decim1` came 5.0, 4.9, 4.7 and 4.4 periods after its batch (4.5, 4.5, 4.3 and 4.2 in `tier_latency_decim8`) | `make test TIERS=4 VARIANT=stream,pkt` |
| S/N against the float matched filter, 200 pulses per tier on fullt | tier 0: every pulse at 0.80 or more; tiers 1 to 3: measured | tier 0: 200 of 200 at 0.80 or more, mean 0.916, lowest 0.811; tier 1: mean 0.872, lowest 0.692, 14 under 0.80; tier 2: mean 0.817, lowest 0.621, 79 under; tier 3: mean 0.721, lowest 0.533, 173 under (see *Known issues*) | `make targetst` |
| RFI test, testt build, four-tier plan, 25 pulses per tier at ideal S/N 15 found | at least 95% | stream 98 of 100, packet (1% loss, 0.5% reordering) 98 of 100 | `make targetst` |
| RFI test, false candidates over 50,000 spectra at threshold 8 | at most 2 | stream 0, packet 0 | `make targetst` |
| fullt build, slow corner, 10.4 ns | no negative slack | met by the synthesis estimate of the layout: stream 0.136 ns to spare, 286,741 cells, 63,401 flops, 56 macros; packet 0.271 ns to spare, 286,271 cells, 61,881 flops, 57 macros | `make synth TIERS=4 VARIANT=stream`, `make synth TIERS=4 VARIANT=pkt` |
| layoutt build routed at 10.4 ns, slow and fast corners | no negative slack, no router DRC, every net routed | hold timed with the 0.25 ns uncertainty; stream: setup +0.832 / +3.346 ns, hold +0.233 / +0.020 ns, 0 DRC, 0 unrouted, 307,517 cells, 19 macros, 63% utilization; packet: setup +1.152 / +3.487 ns, hold +0.413 / +0.035 ns, 0 DRC, 0 unrouted, 316,036 cells, 20 macros, 65% utilization | `make pnr TIERS=4 VARIANT=stream`, `make pnr TIERS=4 VARIANT=pkt` |
| routed layoutt netlist equal to the RTL | proved | equivalent for both variants (proof starts from two cycles of reset) | `make pnr TIERS=4 VARIANT=stream`, `make pnr TIERS=4 VARIANT=pkt` |
| hold buffers inserted in the layoutt build | none set by the requirements | stream 28,194, packet 29,966 | `make pnr TIERS=4 VARIANT=stream`, `make pnr TIERS=4 VARIANT=pkt` |
| synthesized testt build of the stream top from unknown values | every control output known out of reset, one tiered case passes | 9 of 9 control outputs known from reset release, `tier_pulse_each` passes (2,400 spectra, 4 records, 4 triggers) | `make gls TIERS=4` |
| line and branch coverage, tiered top-level rows of both variants | 90% each | stream 97.3% lines / 94.0% branches, packet 97.0% / 93.6% (the whole figure is in the row of the single-beam table) | `make coverage` |
| planted faults in the tiered code | each caught or proved equivalent | 10 rows drawn in the tier changes, 5 of them in control logic: 8 caught, 2 proved equivalent (two further rows left the table) | `make mutants`, `make mutant-proofs` |
| delay-line pointer safety with regions of unequal size | proved | the `dbuft` job passes | `make formal` |
| released records never go backward across tiers, at small sizes | proved | bounded: passes at depth 29 (`clus_tiers`) and at depth 35 (`clus_tiers_long`), which reach releases of two-tier plans only (see *Known issues*) | `make formal`, `make formal-long` |

## Known issues

None of the issues below corrupts a record or hangs the block within the
specification's limits. The clusterer's order limit needs a storm of more
than 2^31 samples.

- While a cluster waits to fire, the fills keep the nominal pace and replace
  the source's own spectra behind them, so after a pause up to
  `DECIM x (W + 8)` real spectra are dropped as late and a second pulse in
  them is lost (design review RV-15). `top_pkt_pause_trig` and
  `top_pause_trig` drop 12 each.
- A restart puts the packet deadline one period after the late packet
  however far below `E` it is, which costs one fill after a pause followed
  by a loss (RV-3, shown by `top_pkt_resume_loss`). A late packet of the
  fill run also restarts the deadline while a number above `E` is held,
  which can put a trigger about 2.3 periods past `W + 8` when a packet comes
  later than the reordering the hold allows and the next one is lost (RV-12,
  found by reasoning, not tested).
- The model applies a write of `FE_PERIOD` or `FE_TIMEOUT` to the packet
  hold timeout up to four cycles later than the interface specification and
  the RTL do (*Packet input*, *Hold timeout*): switching the hold timeout on
  puts the model's deadline of `E` four cycles late, and an interval that
  starts within a few cycles of the write may take the other value. Directed
  probes of the packet test build showed the RTL following the specification
  and the model off by those cycles. The listed cases keep such writes far
  from arrivals and deadlines, so no row shows it.
- At the stream input a late, duplicate or stray spectrum still restarts the
  watchdog whenever no cluster waits, so a source that stops and keeps
  repeating an old counter once per interval holds off the fills and a
  resynchronization. The packet input has the restart reach for this. This
  was found by reasoning, and no case drives it.
- After the input stops, the watchdog's zero-power fills can give width-16
  hits at the edge from data to fills. One random case, with a dead channel
  under zero-DM subtraction, raised `o_trig` for such a cluster (its record
  carries `FILL`) and kept the watchdog filling past `DECIM x (W + 8)` while
  the cluster was open. Model and RTL agree, and the random cases now turn
  the watchdog off after their last spectrum.
- The S/N target is missed. With the recommended plan at 1,024 trials
  (`make targets1`), pulse seeds 1 to 10 put 1,996 of 2,000 pulses at 0.80
  or more of the float matched filter. The four under it are seed 1, width 3
  at trial 379 (0.788), seed 3, width 12 at trial 219 (0.778, the first
  pulse of its stream), and seed 8, width 11 at trial 304 (0.797). Short
  streams of 7 pulses on 64 trials (`snr-draws`, 20 streams each) put 123
  of 140 at 0.80 or more with a deepest delay of 89 samples (lowest 0.633,
  width 13 at trial 60, the first pulse of its stream) and 127 of 140 with
  deepest delays of 30 to 89 samples and the first pulse 10 samples after
  the search goes live (lowest 0.687, width 12 at trial 3). The losses lie
  in the young noise estimate at the start of a stream and in the
  power-of-two boxcars at widths 10 to 13 (*Verification*, section on the
  S/N target). Meeting the target needs changes to the RTL's arithmetic,
  which the model follows bit for bit. The CI row `target3_snr` runs seed 7,
  where every pulse reaches 0.80, so it passes without deciding the target.
  With the reset storm values (64 hits, 4 batches) bright wide pulses started
  storms that dropped their hits, so the search plan now names 128 and 32,
  with which no pulse of these runs started a storm.
- With the search plan's long normalization baseline (1,024 spectra), a gain
  step of two on every channel gave 2 to 5 false candidates on seeds 1 to 3
  of the test build, all within 2,200 spectra of the step and most at width
  16 (`PYTHONPATH=dv/model python3 -m igz_model weakness --run gain-step`),
  and one storm each. With the storm values at reset the same runs gave 8
  to 11. The plan
  guidance tells the host to apply the plan again after a known gain change,
  which restarts the statistics.
- The search plan turns zero-DM subtraction off, so broadband impulses
  between about 1.5 sigma per channel and the impulse threshold pass as
  candidates at trial 0. Impulses of 1.5, 2.0 and 2.5 sigma added every
  1,000 spectra to the RFI sky gave 100 to 107 false candidates over 50,000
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
- If the held records of the clusterer span more than half the 32-bit sample
  time circle, the wrap-safe order is no longer consistent. That needs a storm
  of more than 2^31 samples.
- The reorder-window proof at window 4 took 6.3 minutes of processor time
  with the restart reach.
- CI should take about half an hour. A whole run of `.ci/run` on this tree
  took 46 minutes on an 8-core machine that was also running an
  equivalence proof, and it has not been timed on an idle machine since
  the tiered rows were added. Line and branch coverage under Verilator,
  which builds and runs every bench and every top-level row of the three
  lists, takes the whole run on its own.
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
- Hold repair inserts many buffers: 25,338 (stream) and 26,635 (packet) in
  the layout build and 28,194 and 29,966 in the layoutt build (`make pnr`,
  `make pnr TIERS=4`), nearly all in the flow's own repair after the clock
  tree, because the second repair of `syn/cts_hold.tcl` found at most one
  buffer left to add. The kit has no flip-flop with an enable, so synthesis
  turns register enables into clock gates (`sg13g2_lgcp_1`), which took the
  count down from about 34,000 at the earlier hold uncertainty of 0.05 ns.
  The report of the paths before repair
  (`build/pnr/<variant>/4_hold_before_repair.txt`) shows where the rest go.
  Most are register-to-register stages with no logic between, and several
  thousand are fed by the reset port, which needs padding because the clock
  tree's delay differs by about 1 ns between the corners and one minimum
  input delay cannot match both.
- The hold repair ends short of its aim. It aims 0.2 ns past the 0.25 ns
  uncertainty, and the six layouts ended 0.02 to 0.08 ns past it at the fast
  corner, mostly on SRAM input pins of the delay lines, the boxcar history,
  the candidate FIFOs and the base RAM of the tiered build, because the extracted wires give less hold
  slack than the repair's estimate. Every layout meets sign-off, with little
  to spare at the fast corner.

### Four-beam build

- The S/N target is missed in the four-beam measurement (`make targets4`,
  pulse seed 7, run again on the model with the final dither). 798 of 800
  pulses reach 0.80 of the float matched filter. The two under it are beam 1, trial 233, width 14
  (0.782) and beam 3, trial 104, width 10 (0.797). Each is the first pulse
  of its stream.
- The clusterer keeps one cluster table and release queue in logic and parks
  the three other beams' copies in about 18,400 flops, exchanged in one cycle
  at a sweep boundary. Parking them in SRAM would save much of that area at
  the cost of a swap over several cycles. The packet front end keeps a whole
  reorder window per beam, with one set of settings registers for the four.
  The full4 builds have 80,169 (stream) and 86,988 (packet) flops, against
  about 55,000 for one beam (the packet build had 86,909 before the settings
  were shared and the late-packet rule was added).
- At an SK block end rfi holds the next spectrum of that beam alone until
  the new flags are stored, `NCHAN + 14` cycles after the block's last
  sample while its output is free, and a plan switch waits for every beam.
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
- The four-beam model estimates the packet slots of an unchecked beam from
  normalization intake, staging credit and sweeps in the order their batches
  complete, where the RTL arbitrates sweeps round-robin. A packet case with a
  plan switch whose unchecked beam comes near a slot drop is refused rather
  than predicted. The stream model has no such estimate, so a stepping stream
  beam that really drops spectra across a switch could move the switch point
  unseen. The stream draws of seeds 41 to 80 all passed.
- Which trial wins an S/N tie between neighbouring trials (FB-4) was checked
  on the model's hits, not on the records of a tie.
- The layout4 builds are denser than the single-beam layouts (77% and 83%
  utilization on the same die) and need 44,514 (stream) and 48,480 (packet)
  hold buffers. Their fast-corner hold slack is +0.035 ns and +0.077 ns
  beyond the 0.25 ns uncertainty (`make pnr BEAMS=4`).
- The equivalence proof of the routed packet layout4 netlist has no
  verdict, so `make pnr BEAMS=4 VARIANT=pkt` fails. On this RTL it reached
  its budget of 7,200 s and exited 2, after the machine ran short of memory
  during the run and the checker restarted without its stage-by-stage hints.
  At the budget 12,095 registers had no partner, most of them in the four
  packet reorder windows, the event counters and the S/N lanes, and the
  checker named 116 points that differ under its guessed pairing, which is
  not a proven difference. The previous RTL's proof also ended without a
  verdict, and the first four-beam RTL's was proved equivalent. The stream
  layout4 netlist of this RTL is proved equivalent in 708 s. A proof on an
  idle machine, or of the packet front end on its own, has not been tried.

### Tiered build

- A tier-0 cluster fires on tier 0's searched time, but its record waits in
  the release queue until tier 3 has swept the batch that holds the record's
  time. If the
  input stops just after a tier-0 pulse, the watchdog makes no more fills
  once no cluster is pending, so the record leaves only when the input
  resumes (design review TS-6). The record is kept and leaves in order, and
  `tier_input_stop` expects this.
- Records of tiers 0 to 2 also wait behind tier 3's searched time in
  ordinary operation. With many hits in every tier the release queue of 16
  fills and drops some of them (TS-7), counted in `CL_QUEUE_DROP` and
  flagged with `OVERFLOW`. The design review puts the loss at up to a
  quarter of the records in the densest model draws. The tiered cases
  `tier_queue_burst` and `tier_queue_span` compare such drops with the model
  at both tops. On seed 1 the release queue drops 27 of 68 and 9 of 31
  records (`make test TIERS=4 TEST=tier_queue_burst,tier_queue_span`).
  The tiered random draws of seeds 1 to 8 reach no queue drop. The `clus`
  unit bench compares drops too, and its random tiered runs on seed 1 drop
  1 of 118 and 3 of 182 records.
- Tiers 1 to 3 have no S/N target, and many of their pulses fall under 0.80
  of the float ideal on the tier's grid. The model's S/N measurement
  (`make targetst`, seed 7) puts 14, 79 and 173 of 200 pulses of tiers 1,
  2 and 3 under 0.80, with the lowest at 0.692, 0.621 and 0.533, and lists
  each of them with its scrunch phase. Tier 0 meets the target. Most of the
  extra loss comes from normalizing pulses that last up to 128 decimated
  samples.
- A cluster waits only on the tier above its highest tier. With a plan off
  the continuation rule, or a `DMWIN` of about `NDM_1 / 2` or more, a pulse
  seen by tiers 0 and 2 but not by tier 1 closes on tier 1's sweep, and
  tier 2 then opens a second cluster, so it gives two triggers and two
  records where the friend rule gives one (design review TS-8). The model
  does the same. The clusterer bench row `clus_tier_skip` expects one
  record and fails as a listed known issue (`make test TIERS=4
  TEST=clus_tier_skip`).
- The release order of the clusterer across tiers is checked formally only
  to 29 cycles after reset in `make formal` and to 35 in `make formal-long`
  (`clus_tiers`, `clus_tiers_long`, both passing). Within those depths only
  plans of two tiers release records that the order check compares, so the
  order across three and four tiers rests on the simulated cases and the
  `clus` unit bench. The harness also starts where the first batches of
  tiers 1 to 3 reach back before the plan's start, which the specification
  rules out, and in a simulation of the harness a record goes backward at
  cycle 36 with three or four tiers because of that start alone, so the
  harness cannot be run deeper as it stands (*Verification*, section
  *Formal proofs*).
- The draw of planted faults in the tier changes took no line of
  `igz_scr`, so time-scrunching has no planted fault of its own. Its
  arithmetic is checked bit for bit by the `scr` unit bench and every tiered
  case.
- No test shows the tie-break between cluster members of two tiers with equal
  S/N and time, because each tier has its own noise statistics and no
  top-level stimulus was found that makes them equal.
- The architecture plan of the tiered search has round-robin sweeps among tiers.
  The delay buffer sweeps batches in the order in which they complete,
  which the design review chose (TS-1) because it lets the model follow the
  order of hits without cycle timing. Old-epoch batches still go first.
- The fullt build meets 10.4 ns by 0.136 ns (stream, on the clusterer's
  fire path) and 0.271 ns (packet) in the synthesis estimate (`make synth
  TIERS=4`), against 0.111 ns and 0.042 ns for the one-tier full build, whose
  worst path is the delay accumulator (`make synth`). These margins move by
  a tenth of a nanosecond or more between syntheses of nearly the same RTL,
  and the fullt build has not been placed.
- The base RAM of `COEF x DM0_k` at fullt is 64 words of 448 bits, which
  synthesis maps to seven 256 x 64 macros, so three quarters of their rows
  are unused.
- The latency check that the tiered bench draws from the records alone
  knows only the counter of a record's best member, so it takes the batch
  of the cluster's tier to end as late as it can. Its bound is therefore
  looser than the target by up to one batch of that tier
  (`4 x 2^k x DECIM - 1` spectra). The model writes the exact bound of
  every record to the case (`record_bounds.txt`), and the bench also judges
  each trigger against it, counted from the cycle in which the last
  spectrum of the cluster's batch arrived. Every generated single-beam and
  tiered case has these bounds, so the looser check stands alone only for
  a bundle without them.

