# Lagoon-COFDM

Lagoon-COFDM is a two-antenna COFDM receiver for drone video downlinks, written
in SystemVerilog for IHP SG13G2 at one 80 MHz clock. It takes 12-bit complex
samples at up to 10 Msps per antenna from the DDC and delivers 6-bit soft bits
to the FEC decoder. The waveform, the interface and every unit are specified in
`doc/` (reStructuredText); `doc/interface.rst` is the reference for the ports and
registers, and `sw/lgn_cofdm_regs.h` is the register header for software.

```
 ant0 AXIS --+                                       +--> pilot estimator --+
             +--> input pairing --> AGC (x2)         |                      |
 ant1 AXIS --+        |               | gain codes   |                      v
                      v                              |   +-------- pass pipeline --------+
                sample buffer ---> derotator ---> FFT ---> symbol buffer ---> re-estimator |
                 |   ^  (SRAM)     (NCO+CORDIC)  (R2^2 SDF,  (SRAM, 4 slots)   combiner    |
                 v   |                            BFP)                         demapper ---+--> output FIFO --> m_axis
            preamble detector --> frequency recovery                              |
                                                                                  v
                                                                           header decoder
         sequencer (frame timeline, jobs, slots)   lock supervisor   registers, IRQ (APB4)
```

## Features

- One AXI4-Stream input per antenna, a 6-bit gain code with update strobe per
  antenna, AXI4-Stream soft-bit output with backpressure (symbol, carrier,
  CSI, constellation, frame start, erasure and end status in `tuser`), APB4
  registers and an interrupt. Every output port comes from a flip-flop.
- Build parameters in one configuration struct: 1 or 2 antennas, maximum FFT
  size 256, 512 or 1024 (32 and 64 for formal builds), input width 10 to 16.
- AGC per antenna with fast attack, slow decay, detector blanking, gain tags
  that the FFT compensates sample by sample, and a level output for the lock
  supervisor.
- Preamble detection by power-normalized delayed autocorrelation over both
  antennas, detection queue for frame boundaries, integer CFO search on the
  preamble spectrum, and first-path cross-correlation that scores each
  candidate by the larger of its linear ratio (against the energy of its own
  reference span) and its sign ratio, and takes a first path only where it
  passes the acceptance level itself.
- NCO with a phase anchor and a CORDIC derotator, CPE tracking loop, and FFT
  window moves from the pilots' phase slope for sampling-clock offsets.
- One radix-2^2 single-delay-feedback FFT for 256 to 1024 points with block
  floating point, shared by both antennas, with guard removal and gain-tag
  compensation.
- Pilot estimator with least-squares pilots, two frame banks, preamble
  seeding, time and frequency interpolation, straight-line extrapolation of
  the last pilots at a frame's end, held pilots with phase correction around
  bad symbols, and per-symbol reports whose noise comes from the residual
  across carriers or, where it is smaller, across time.
- Pass pipeline with noise-weighted MRC, a divide-free reciprocal, a
  deep-fade floor, max-log demapping for BPSK to 64QAM, and up to three
  decision-directed re-estimation passes per symbol (virtual pilots weighted
  by reliability, smoothed over frequency) at one carrier per clock.
- BCH (t = 8, GF(2^10)) and CRC-16 header decoder: syndromes by minimal
  polynomials at 8 bits per clock, simplified inversionless Berlekamp-Massey,
  Chien search shared by both header lengths.
- Sequencer with frame contexts carried by every job, latched detections,
  cut frames closed by a closing beat, and a datapath reset that closes an
  open frame before it clears.
- Quality mark per symbol from its own pilot report: low combined pilot SNR,
  an SNR drop below the frame's recent SNR, a common-phase step against the
  tracking loop's prediction, or a phase-slope move that shows a slipped
  window.
- Lock supervisor: loss of lock from quality-mark runs, phase jumps, header
  failures, input power drops, missed frames and slipped timelines, holdover
  that keeps the timeline, erasure of bad symbols by their own mark, relock,
  counters, a time-stamped event log and interrupt. A candidate whose refined
  position lies before the end of the last good frame is rejected, so a frame
  whose preamble a slip has cut is not delivered.

## Building and testing

The test command, which CI runs through `.ci/run` after installing the Python
packages it needs, is:

```
make -j$(nproc) lint elab && make -j3 test formal mutants-ci coverage mer-ci lock-mer-ci
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on twelve shipped builds (antenna count, `N_MAX`, `IN_W`), and a check of the generated register files against `doc/registers.yaml` |
| `make elab` | the elaboration check on the same builds: no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench in `dv/unit/` and every top-level test in `dv/top/tests*.list`, in the simulator, with assertions on (`ONLY=name,...` runs a subset); the tests listed in `dv/known_failures.txt` are reported and not counted |
| `make formal` | the proofs of `formal/` at small sizes (`doc/formal.rst`); `make formal-twins` runs their concurrent twins in the simulator |
| `make mutants` | the deliberate test faults of `dv/mutants/mutants.csv`, each applied to a copy and run against its test; `make mutants-ci` leaves out the rows listed as open |
| `make coverage` | line and branch coverage of `rtl/` in Verilator (`doc/coverage.rst`) |
| `make mer` | post-equalizer MER against the floating-point receiver `dv/model/float_rx.py` on static channels, and the iteration gain under 1.6 kHz fading, at N = 256, 512 and 1024 (`dv/top/mer_runs.list`); `make mer-ci` runs the short fixed-seed versions |
| `make detect` | preamble detection over 500 frames at N = 256 and 1024, and 200,000 samples of noise with level steps at every N |
| `make dropout` | loss-of-lock delay and frames to the next good header over random dropout and slip placements |
| `make lock-mer` | MER of the sampling-clock runs (255 symbols) against the same runs without the offset, and of the neighbours of bad symbols; `make lock-mer-ci` runs them on their own shorter frames |
| `make reest-study` | re-estimation candidates and the bound of perfect decisions in the floating-point receiver, on the samples of the gain runs and on static channels |
| `make combining` | combined MER against the sum of branch SNRs on static channels, and the deep-null runs |
| `make random` | the constrained-random top-level test on more seeds (`SEEDS`, `FIRST_SEED`) |
| `make synth`, `make synth-small`, `make synth-speed` | synthesis of the full-size and a reduced build at the slow corner, and a depth ranking (see `syn/README.rst`) |

Every top-level test runs the whole-receiver transaction model of
`dv/model/` (C++, written from the specification, loaded through DPI-C) on
the samples that the testbench drives. The model holds every unit: input
pairing, AGC and its gate, detector, integer CFO search, cross-correlation,
NCO with the tracking loop, FFT, symbol buffer, pilot estimator with its
marks and window moves, sequencer, pass pipeline, header decoder, lock
supervisor, output and registers. It compares every field of every output
beat, every gain code in every clock, the header registers, all twelve
counters, every event log entry with its time stamp, EVENT_STATUS, STATUS,
IRQ_STATUS and the `irq` pin, and, through the stage probes of
`dv/top/lgn_stage_probe.sv`, every FFT job, slot descriptor, pass and
estimate request, frequency word, burst phase, FFT beat, pilot report,
channel estimate and lock state change. A difference fails the test. What
the model still takes from the design (clocks of decisions that depend on
stalls, and a few values it compares rather than chains) is listed in the
known issues below and in `doc/verification.rst`.

The commands of the simulator, the elaboration check and synthesis, and the
versions seen, are kept in `tools/` (see `tools/README.rst`). The whole test
command took 21.2 minutes through `.ci/run` on a clean clone on an 8-core
machine.

## Measured results

All figures below were measured on 2026-12-20 and 2026-12-21, on the merged
design unless a line says otherwise. Each names the make target that measured it.

| figure | result | requirement | measured by |
| --- | --- | --- | --- |
| unit and top-level tests | 153 passed, 0 failed, 3 known failures (`acq_detect_1024`, `acq_random_256`, `dropout_1024_slip_last_slot_1ant_stall`) | | `make test` |
| whole-receiver model against the design, 140 top-level runs | none differing among 2,302,491 output beats compared field by field, 4,925,554 re-estimates, 100.8 million gain codes (13,430 updates, each also against the model's AGC gate), 129.8 million front-end values (samples, detector metrics, detections, integer CFO and cross-correlation results, 10,459 frequency-word changes, 15,273 burst phases, derotated samples), 45.2 million FFT and pilot-estimator values, 6,769 FFT jobs and slot descriptors, 14,023 pass requests, 5,973 estimate requests, 1,409 sequencer strobes, 766 header results, 2,201 lock-state changes, 324 losses, relocks and releases, 3,869 counter reads, 16,395 event-log reads with 2,131 time stamps, 341 LOCK_STATE, 636 EVENT_STATUS and 326 IRQ_STATUS reads, 570 header-register reads, and `irq` in every clock | every value equal to the model | `make test` |
| preamble detection, 0 dB SNR per antenna, two-path channel, a 20 dB level step at a random sample of each frame | 497 of 500 frames (99.4%) at N = 256 and 469 of 500 (93.8%) at N = 1024, with 10 and 31 false alarms and every model comparison equal; the short CI runs give 100 of 100 (N = 256) and 39 of 40 (N = 1024) | at least 99% of 500 frames | `make detect`, `make test ONLY=top.acq_detect_` |
| detections in 200,000 samples of noise with level steps | none at N = 256, 512 and 1024 (DETECT and FALSE_ALARM read 0, no header event) | none | `make detect` |
| post-equalizer MER against the floating-point receiver, static channels, every constellation, 1 and 2 antennas, 0 and 3 iterations, N = 256, 512 and 1024, frames of 1 to 255 symbols | all 12 sweep runs within the margin, worst frame 0.38 dB below, on the design at the start of this work; the 18 short-frame runs (1 to 8 data symbols, flat and echo channels) worst 0.89 dB below; the short CI runs within 0.24 dB on the final design | within 1.0 dB | `make mer`, `make mer-ci` |
| iteration gain over pilot-only estimation, 16QAM, 20 dB, two paths faded at 1.6 kHz | +1.35 dB at N = 256 and +0.99 dB at N = 512 (floating point +1.36 and +1.00 dB) on the design at the start of this work, N = 1024 not checked (18 of 22 frames measured); short CI runs on the final design +1.21, +1.20 and +0.64 dB at N = 256, 512 and 1024 (floating point +1.27, +1.23 and +0.80 dB); the bound of perfect decisions in the floating-point receiver is +0.83, +0.70 and +0.73 dB | at least 1.5 dB | `make mer`, `make mer-ci`, `make reest-study` |
| combined MER on static channels, branch SNRs 20/20 and 20/10 dB | flat: 22.96 to 23.19 dB against 23.01 dB, 20.46 to 20.67 dB against 20.41 dB; two-path at N = 1024: 21.73 to 21.88 against 21.66 dB, 18.07 to 18.14 against 18.04 dB; two-path at N = 256 and 20/20 dB: 20.51 to 20.85 against 21.67 dB in the longer run, 0.42 dB below in the CI run | within 0.5 dB of the sum of branch SNRs | `make combining` |
| one antenna 30 dB down or off while the other holds at 20 dB | 20.14 dB against 20.00 dB for the good antenna alone, every carrier delivered, no erasure, no loss of lock | within 0.5 dB of the good antenna | `make test ONLY=top.deep_null_` |
| loss of lock after a 200-sample dropout, 144 random placements (signal lost and slip, N = 256 and 1024, 1 and 2 antennas, with and without the absorbed stall) | worst 4.34 symbol periods (N = 256, a slip in the last data symbol that removes the next preamble, flagged by the missed-frame rule), every run flagged, a correct header within 2 frames in every run; 3 runs fail: the late flags of 4.34 and 4.25 periods and one sequencer-model difference in slot reuse (`top.dropout_1024_slip_last_slot_1ant_stall`) | within 4 symbol periods, a correct header within 2 frames | `make dropout` |
| MER with a 50 ppm sampling-clock offset, 255 symbols | N = 256: 0.17 and 0.13 dB below the run without the offset; N = 1024: 1.60 and 1.56 dB below; measured on the front end's and the lock supervisor's branches before the merge | within 1.0 dB | `make lock-mer` |
| worst share of the symbol period taken by a data symbol's FFT and four passes, 10 Msps, output always ready | N = 256: 79.3, 88.1, 93.3% at guard 1/4, 1/8, 1/16; N = 512: 74.6, 82.9, 87.8%; N = 1024: 71.7, 80.3, 85.1% | no overrun | `make test ONLY=top.budget_` |
| back-to-back frames of 255 symbols, N = 1024, guard 1/16, three iterations, with and without the absorbed stall across a frame boundary | every carrier delivered, nothing cut | nothing cut | `make test ONLY=top.b2b_max` |
| four passes of one symbol with nothing stalled | 916 clocks at N = 256, 3,220 at N = 1024 | within the symbol period | `make test ONLY=unit.pass_pipeline` |
| header decoder: 0 to 8 bit errors corrected, 9 or more flagged, miscorrections passing the CRC | all corrected, all flagged, 0 miscorrections in 918 words | | `make test ONLY=unit.header_decoder` |
| FFT SQNR against a double-precision FFT, default build | 63.2 dB (N = 256), 58.4 dB (512), 59.7 dB (1024) | | `make test ONLY=unit.fft` |
| synthesis, default build, slow corner, 80 MHz | 468,381 cells, 10.85 mm2 (3.91 mm2 of SRAM macros), slack +0.51 ns by the layout estimate, -3.12 ns on the netlist before buffering with 816 failing endpoints | 80 MHz | `make synth` |
| synthesis, one antenna, N_MAX 256 (on a merge of 2026-12-20 before the last changes, not rerun) | 354,041 cells, 6.08 mm2, slack +0.06 ns by the estimate, -3.83 ns on the netlist | 80 MHz | `make synth-small` |
| formal proofs at N = 32 and 64 | AGC frozen window and output beat order proved in full, closing beat bounded to 12 clocks, good header bounded to 90 clocks | | `make formal` |
| mutants | 35 rows: 26 killed, 5 proved equivalent, 2 waived, 2 open (28 and 41, argued equivalent, not proved) | | `make mutants` |
| line and branch coverage of `rtl/` | 95.1% of lines (6,639 of 6,982), 96.8% of branches (1,504 of 1,553), over the unit testbenches and 23 top-level tests, every run passing | 90% | `make coverage` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by a test, a probe or a review, with its reason. The failing
tests are listed with their reasons in `dv/known_failures.txt`.

- Preamble detection misses the 99% target at N = 1024: 469 of 500 frames
  (93.8%) against 497 of 500 (99.4%) at N = 256 (`make detect`). This was the
  second attempt. Most misses at N = 1024 have a 20 dB level step near the
  middle of the preamble's useful part, which keeps the energy-normalized
  metric below the threshold on one side of the plateau and moves the coarse
  position beyond the allowed error of 127 samples (`top.acq_detect_1024`,
  39 of 40). A metric on the samples' signs reached 497 of 500 at N = 1024,
  but its review found noise detections at N = 256, a one-antenna build at
  69% and an antenna in a deep null halving the metric
  (`doc/design_review.rst`), so it was withdrawn.
- The iteration gain target is missed: +1.35 dB at N = 256 and +0.99 dB at
  N = 512 in `make mer`, and +1.21, +1.20 and +0.64 dB in the short runs of
  `make mer-ci`, against 1.5 dB. This was the second attempt. In the
  floating-point receiver an estimate from perfect decisions gains only
  +0.83, +0.70 and +0.73 dB over pilot-only estimation on the same frames
  (`make reest-study`), because noise and intercarrier interference at
  1.6 kHz bound a one-tap equalizer, so no re-estimation of this
  architecture reaches the figure. At N = 1024 `make mer` measured 18 of the
  22 frames it needs and gave no checked figure.
- Under 1.6 kHz fading the design is up to 5 dB below the floating-point
  receiver in single frames (`mer.mer_gain_ci_*` lines). The frequency
  tracking loop follows the fading's common phase, which bends the phase that
  time interpolation takes as linear, and at a frame's start the design holds
  the first pilot of each phase where the floating-point receiver
  extrapolates from pilots up to six symbols ahead. At N = 1024 two symbols a
  run are erased with a pilot SNR under the 6 dB threshold.
- After a 200-sample slip in a frame's last data symbol that removes most
  of the next preamble, loss of lock is flagged only by the missed-frame
  rule, at up to 4.34 symbol periods against the limit of 4 (N = 256,
  `make dropout`), because that rule counts input pairs and the lost samples
  add to its 3.5 periods.
- Known data corruption after a slip near a frame's end. A slip that starts
  within about 150 samples of the end leaves the last data symbol's mark
  good although its window holds samples of the next preamble, so that
  symbol is sent as data. The slip is flagged and the next frame, whose
  preamble the slip may have cut, is rejected, but the spoilt symbol is
  not erased (`top.dropout_1024_slip_tail_1ant_stall` leaves the symbols
  the slip touched out of its bit check). A dropout of zeros, which loses no
  samples, over the start of the next preamble can let that frame be
  acquired late with good marks; no run covers it. A slip of up to G + 16
  samples is not seen by the slipped-timeline rule. The fixes proposed by
  the review (holding the last symbol's final pass until the next detection
  is judged, and a check of the preamble's two halves) are not built
  (`doc/design_review.rst`, Early candidates after a slip).
- With a sampling-clock offset of 50 ppm at N = 1024 the MER of a
  255-symbol frame is 1.60 and 1.56 dB below the run without the offset,
  against 1.0 dB (`make lock-mer`, and `lockmer.sco_1024_*` in
  `make lock-mer-ci`). About 0.8 dB is the offset's own intercarrier
  interference; the rest sits in the first two symbols and the last quarter,
  where held pilots are turned for the common phase and not for the delay
  drift.
- A 64QAM frame of four data symbols after an injected coarse timing error
  of 53 samples, beyond the guard, on a 7-sample echo leaves 93 bit errors in
  7,356 (`top.acq_random_256`): its preamble seed is spoiled, so the first
  symbols' noise is overestimated and weak carriers' LLRs round to 0.
- The transaction model takes from the design the clocks of decisions that
  depend on stalls or on the order of internal requests: when a detection
  is taken, a job accepted, a pass or estimate request accepted, a pass
  done, a header result, a pilot report (also predicted and compared), an
  overrun report, a close request and a datapath clear, and the carrier at
  which a flush cuts a frame. These clocks come from the stage probes, not
  from the ports. The detections entering the queue and the integer CFO
  and cross-correlation results reach the sequencer model from the probes;
  the front-end model computes the same values and a difference fails the
  test, but the sequencer model is not fed from it. A detection that a test
  forces at the queue's output is taken as stimulus. LLR_SAT is predicted at
  the port transfer, not at the output FIFO's entry, so a read under
  backpressure could differ. SKEW is predicted but no test makes a skew
  error (`doc/verification.rst`, Values taken from the ports and Known
  issues of the model).
- `top.dropout_1024_slip_last_slot_1ant_stall` (a run of `make dropout`)
  fails on the sequencer model: a job accepted two clocks after a final
  pass freed slot 0 takes slot 2 in the design and slot 0 in the model. The
  sequencer document does not state how soon a freed slot can be taken
  again. Every output beat, lock state and register value agrees.
- The quality mark's SNR drop of 15 dB, its cap at SNR_LOW + 12 dB and the
  factor of 8 on the mean phase step are constants, not registers. Under
  fast fading at N = 1024 (median step 41 degrees a symbol) a 90 degree jump
  may go unflagged. The pilot estimator's unit testbench does not reach the
  slope-move and SNR-drop rules.
- A pilot report can take longer than a 256-point FFT block (533 clocks
  against 512). Its one-entry queue covered this in every test run, but a
  longer run of back-to-back blocks than any tested could overrun it.
- A bad symbol within the last three of a frame leaves the symbols after it
  holding the pilots of b-4 over five to seven symbols with a common-phase
  correction only, and they carry a few bit errors. At N = 1024 a fast fade
  and a phase jump cannot be told apart within one symbol.
- The missed-frame rule sees a pause between frames only on an antenna
  whose SNR is above about 10 dB; below that, a gap between frames or the end
  of a transmission costs one loss of lock. Clipping while the AGC settles
  after silence can set bad marks and a loss of lock on a clean one-antenna
  frame.
- Detections inside a failed frame can fail further headers, and in holdover
  a detection on a data symbol ends the frame early, as the specification
  allows.
- Re-estimation lets a carrier's own observation return through its
  neighbours from the second pass on, which puts the measured MER up to
  0.5 dB above the bound of perfect decisions and makes the final LLRs
  overconfident. The noise variances are not re-estimated.
- The netlist as written misses 80 MHz by up to 3.12 ns before buffering
  (816 endpoints, worst in the preamble detector's autocorrelation), although
  the layout estimate meets it with 0.51 ns (`make synth`). This was the
  second attempt at the clock; the units still failing are listed in
  `syn/README.rst`. The reduced build was not synthesized again. Hold, the
  fast corner, place and route, equivalence of the netlist and gate-level
  simulation were not run.
- The pilot estimator has about 14,400 registers and no array of it fits a
  macro. The demapper has 626 lines of logic, past the 600-line split
  guideline.
- After a loss of lock that ends in no release at the end of a
  transmission, the record of the last frame's end is kept, and after 2^31
  input samples (about 3.6 minutes at 10 Msps) its modular comparison
  would judge every new detection stale. This was found by reading the RTL;
  no test covers it.
- The FRAME_CUT counter misses a close request made in the same clock as a
  frame's first beat, and events raised during a datapath reset's two clear
  clocks (a skew error among them) are not logged. Both are written in the
  interface document.
- Formal proofs are partial: the output order is proved on the output unit
  with an abstract source, not on the pass scheduler; the closing beat is
  bounded to 12 clocks; the good-header check is bounded to 90 clocks on the
  short code only (`doc/formal.rst`). The output-order rule with erasures,
  holdover and resets runs as a concurrent assertion in every top-level
  simulation and is not proved.
- Mutants 28 and 41 (reset values argued unobservable) are not proved, and
  are left out of the CI run (`dv/mutants/open.txt`).
- The specification gives the CFO range and the delay spread that the
  receiver must take only through its waveform parameters; the tests use
  +-15.75 carrier spacings and echoes up to N/32 in the random acquisition
  runs.
