# Iguazu-FRB

Iguazu-FRB is a single-beam fast-radio-burst search engine for IHP SG13G2 at
96 MHz. It takes 256 frequency channels of 8-bit power, decimates and
normalizes them to signed 4-bit samples, removes RFI, dedisperses over 1,024
trial DMs through on-chip delay lines, scores five boxcar widths per trial,
clusters the detections and raises a fixed-latency trigger. Candidates leave
as two-beat records on a 64-bit AXI4-Stream, and a host programs the search
plan over AXI4-Lite.

```
 spectra (AXI4-Stream, 64-bit)
        |
    igz_srx     store and forward, sequence check, gap and watchdog fills
        |       one channel per cycle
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
    igz_snr     noise per width and 16-DM group, threshold, S/N, best width
        |
    igz_clus    storm detector, cluster table, trigger, ordered release, FIFO
        |
 candidates (AXI4-Stream, 64-bit), o_trig

    igz_regs    AXI4-Lite, shadow plan, COEF and mask, validation, counters, interrupt
```

`igz_core` holds everything from `igz_norm` down plus `igz_regs`.
`igz_frb_stream` is the stream-input top (`igz_srx` and the core).

## Features

- Stream input: eight channels per beat, `tlast` ends a spectrum, a 48-bit
  spectrum counter in `tuser`. Short, long, late and duplicate spectra are
  dropped and counted, gaps are filled with flagged spectra, and a watchdog
  keeps the search moving through an outage.
- Resynchronization after a source restart, confirmed by a run of spectra, so
  a stray counter never moves the expected number.
- Decimation by 1 to 8, per-channel running statistics and requantization
  without a divider, dead-channel detection.
- RFI excision: static mask, zero-DM subtraction, impulse blanking and
  generalized spectral kurtosis, each with its plan enable.
- Brute-force dedispersion of 1,024 trials over 2,048-sample delay lines, with
  delays formed incrementally and rounded exactly as the model does.
- Boxcars at five widths, S/N in true standard deviations from a per-group
  noise estimate, and a host threshold.
- Friends-of-friends clustering in time and DM, one trigger per cluster,
  records in time order, a storm detector, and a candidate FIFO that counts
  overflows and never stalls the search.
- Shadow plans that switch at a batch boundary, validation of the largest
  delay, 64 counters and an interrupt. The C header is `sw/igz_regs.h`.

The ports, registers, record and payload formats are specified in
`doc/interface.rst`. The unit notes in `doc/` give the arithmetic of each
stage, `doc/verification.rst` the test plan and `doc/design_review.rst` the
review of the plan.

## Builds

| build | channels | engines | trial DMs | use |
|---|---|---|---|---|
| full | 256 | 16 | 1,024 | product, `make synth` |
| layout | 64 | 4 | 256 | place and route, `make pnr` |
| test | 32 | 2 | 64 | most simulation |

## Running

| command | what it does |
|---|---|
| `make test` | every unit and top-level test and the target measurements; `TEST=name`, `SEED=n` |
| `make lint` | Verilator `-Wall` and slang on the full, layout and test builds |
| `make elab` | elaboration refusing latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs: delay-line pointers, FIFO, skid buffer, release order, trigger count |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make mutant-proofs` | equivalence proofs of the planted faults that no test can see (minutes each) |
| `make coverage` | line and branch coverage of the RTL under Verilator |
| `make model` | the reference model's own tests |
| `make synth` | synthesis of the full build with the SG13G2 SRAM macros |
| `make pnr` | synthesis, place and route and equivalence of the layout build (outside CI, about ten minutes) |

Tests are listed in `dv/tests/tests.txt` and known issues in
`dv/tests/known_issues.txt`. A listed known issue still runs, and its failure
is reported without failing the run. CI runs `.ci/run`, which installs the
Python packages of `dv/requirements.txt` and runs lint, elab, formal, test,
mutants and coverage. The tools behind these targets, their versions and
commands are in `tools/` (`tools/README.rst`).

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| engine occupancy, full build, 300 spectra at 6,144 cycles | at most 70% | 66.97% | `make test TEST=target1_occupancy` |
| spectra lost in that run | 0 | 0 | `make test TEST=target1_occupancy` |
| trigger latency after the last spectrum of a sweep | within W + 8 periods | every trigger of every top-level case within its bound | `make test` |
| S/N against the float matched filter, 200 pulses, widths 1 to 16 | every pulse at 0.80 or more | 119 of 200, mean 0.82, lowest 0.58 (missed) | `make test TEST=target3_snr` |
| RFI test, reduced build, pulses at ideal S/N 15 found | at least 95% | 74% (missed), stream variant only | `make test TEST=target4_rfi` |
| RFI test, false candidates over 50,000 spectra at threshold 8 | at most 2 | 0 | `make test TEST=target4_rfi` |
| line and branch coverage of the RTL | 90% each | 99.7% lines, 98.4% branches | `make coverage` |
| planted faults caught | 30, at most two waived | 23 caught, 6 proved equivalent, 1 waived | `make mutants`, `make mutant-proofs` |
| layout build routed at 10.4 ns, slow and fast corners | no negative slack, no router DRC, every net routed, routed netlist equal to the RTL | setup +0.332 / +1.363 ns, hold +0.137 / +0.100 ns, 0 DRC, 0 unrouted, equivalent; 319,223 cells and 17 macros, 57% utilization | `make pnr` |
| full build, slow corner, 10.4 ns | no negative slack | met by the synthesis estimate of the layout; 317,607 cells, 55,117 flops, 44 macros, 15.5 mm2 | `make synth` |

The synthesis figure of the full build is an estimate before placement.
The layout build is placed and routed by `make pnr` (figures below). KLayout
DRC and LVS, power analysis and the gate-level simulation of the routed
netlist from unknown values have not been run.

## Known issues

- The S/N target is missed: 119 of 200 pulses reach 0.80 of the float
  matched filter. The five power-of-two boxcars cap pulses of width 3, 6, 11
  and 12 near 0.85, and the running normalization mean absorbs part of wide
  pulses. Two changes to the noise estimate were made (clipping at three
  deviations, then holding a group's entry while it holds a pulse), which
  raised the count from 93 and the mean ratio from 0.78.
- The RFI detection target is missed: 74 of 100 pulses found against 95.
  Zero-DM subtraction and impulse blanking remove pulses at the lowest trials,
  and wide pulses lose S/N as above. False candidates meet their limit.
- The packet-input variant (`igz_prx`, `igz_frb_pkt`) is specified in
  `doc/interface.rst` and not yet built, so `make test VARIANT=pkt` fails and
  the packet part of the RFI test does not run.
- One planted fault (an SK test that may start three cycles early) is waived,
  because it moves only cycle timing that no document fixes.
- If the held records of the clusterer span more than half the 32-bit sample
  time circle, the wrap-safe order is no longer consistent. That needs a storm
  of more than 2^31 samples.
- Hold repair of the layout build inserts about 37,000 buffers, a tenth of
  its standard cells, for the flow's 0.2 ns hold margin at the fast corner.
- The reset input reaches the ready outputs and some RAM enables through
  logic without a register, which is the tightest path of the layout
  (+0.33 ns at the slow corner).
