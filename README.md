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
- Sequencer with frame contexts carried by every job, symbol-buffer slots
  taken in turn, latched detections, cut frames closed by a closing beat, and
  a datapath reset that closes an open frame before it clears and loses no
  event.
- Quality mark per symbol from its own pilot report: low combined pilot SNR,
  an SNR drop below the frame's recent SNR, a common-phase step against the
  tracking loop's prediction, or a phase-slope move that shows a slipped
  window.
- Lock supervisor: loss of lock from quality-mark runs, phase jumps, header
  failures, input power drops, missed frames and slipped timelines, holdover
  that keeps the timeline, erasure of bad symbols by their own mark, relock,
  counters, a time-stamped event log and interrupt. A candidate whose refined
  position lies before the end of the last good frame is rejected, so a frame
  whose preamble a slip has cut is not delivered. The last data symbol of a
  locked frame is held until the next candidate is judged or the missed-frame
  watch ends, and is erased when the next preamble reaches into its window; a
  symbol whose successor's report shows a slipped window is erased too.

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
| `make pnr` | synthesis of the reduced build (one antenna, `N_MAX` 256) with its units kept apart, layout of each unit at the slow and fast corners, equivalence of every routed netlist with its RTL, and a top-level test replayed on the synthesized netlist from unknown values (`syn/README.rst`, Layout) |
| `make equiv-refactor` | equivalence of each module split for size with the module before the split (`doc/formal.rst`) |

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
channel estimate and lock state change. A difference fails the test, and
the measurement targets (`make mer`, `make lock-mer`, `make detect`,
`make dropout`, `make combining`) fail a run on any model difference too.
The detections, integer CFO and cross-correlation results reach the
sequencer model from the front-end model. What the model still takes from
the design (the clocks of decisions that depend on stalls or on the order of
internal requests) is listed in the known issues below and in
`doc/verification.rst`.

The commands of the simulator, the elaboration check and synthesis, and the
versions seen, are kept in `tools/` (see `tools/README.rst`). The whole test
command took 21.1 minutes through `.ci/run` on a clean clone on an 8-core
machine.

## Measured results

All figures below were measured on 2026-12-20 and 2026-12-21, on the merged
design unless a line says otherwise. Each names the make target that measured it.

| figure | result | requirement | measured by |
| --- | --- | --- | --- |
| unit and top-level tests | 171 passed, 0 failed, 3 known failures (`acq_detect_1024`, `acq_random_256`, `dropout_256_slip_tail_erase`) | | `make test` |
| whole-receiver model against the design, 159 top-level runs | none differing among 2,441,979 output beats compared field by field and as many output-FIFO entries for LLR_SAT, 4,967,134 re-estimates, 109.5 million gain codes (14,948 updates, each also against the model's AGC gate), 140.8 million front-end values (samples, detector metrics, detections, integer CFO and cross-correlation results, frequency words, burst phases, derotated samples), 47.9 million FFT and pilot-estimator values, 7,229 FFT jobs and slot descriptors, 14,507 pass requests, 6,349 estimate requests, 1,020 detections entering the sequencer's queue, 1,559 sequencer strobes, 837 header results, 2,412 lock-state changes, 360 losses, relocks and releases, 4,435 counter reads, 21,183 event-log reads with 2,510 time stamps, 389 LOCK_STATE, 722 EVENT_STATUS and 364 IRQ_STATUS reads, 639 header-register reads, and `irq` in every clock | every value equal to the model | `make test` |
| preamble detection, 0 dB SNR per antenna, two-path channel, a 20 dB level step at a random sample of each frame | 497 of 500 frames (99.4%) at N = 256 and 469 of 500 (93.8%) at N = 1024, with 10 and 31 false alarms and every model comparison equal, on the design before this work's slip, slot and tracking-gain changes (the detector is unchanged since); on the final design the short CI runs give 100 of 100 (N = 256) and 39 of 40 (N = 1024), and a 20-frame run on a merge made before the last changes gave 20 of 20 and 17 of 20 | at least 99% of 500 frames | `make detect`, `make test ONLY=top.acq_detect_` |
| detections in 200,000 samples of noise with level steps | none at N = 256, 512 and 1024 (DETECT and FALSE_ALARM read 0, no header event), also in that 20-frame run | none | `make detect` |
| post-equalizer MER against the floating-point receiver, static channels, every constellation, 1 and 2 antennas, 0 and 3 iterations, N = 256, 512 and 1024, frames of 1 to 255 symbols | all 12 sweep runs within the margin, worst frame 0.38 dB below, on the design at the start of this work; the 18 short-frame runs (1 to 8 data symbols, flat and echo channels) worst 0.89 dB below; the short CI runs within 0.25 dB (worst frame) on the final design | within 1.0 dB | `make mer`, `make mer-ci` |
| iteration gain over pilot-only estimation, 16QAM, 20 dB, two paths faded at 1.6 kHz | +1.35 dB at N = 256 and +0.99 dB at N = 512 (floating point +1.36 and +1.00 dB) on the design of 2026-12-20, N = 1024 not checked (18 of 22 frames measured); short CI runs on the final design, with the tracking gain's reset value of 80: +1.21, +1.21 and +0.61 dB at N = 256, 512 and 1024 (floating point +1.27, +1.23 and +0.80 dB); the bound of perfect decisions in the floating-point receiver is +0.83, +0.70 and +0.73 dB | at least 1.5 dB | `make mer`, `make mer-ci`, `make reest-study` |
| combined MER on static channels, branch SNRs 20/20 and 20/10 dB | flat: 22.96 to 23.19 dB against 23.01 dB, 20.46 to 20.67 dB against 20.41 dB; two-path at N = 1024: 21.73 to 21.88 against 21.66 dB, 18.07 to 18.14 against 18.04 dB; two-path at N = 256 and 20/20 dB: 20.51 to 20.85 against 21.67 dB in the longer run, 0.42 dB below in the CI run | within 0.5 dB of the sum of branch SNRs | `make combining` |
| one antenna 30 dB down or off while the other holds at 20 dB | 20.14 dB against 20.00 dB for the good antenna alone, every carrier delivered, no erasure, no loss of lock | within 0.5 dB of the good antenna | `make test ONLY=top.deep_null_` |
| loss of lock after a 200-sample dropout, 144 random placements (signal lost and slip, N = 256 and 1024, 1 and 2 antennas, with and without the absorbed stall) | worst 4.34 symbol periods (N = 256, a slip in the last data symbol that removes the next preamble, flagged by the missed-frame rule), every run flagged, a correct header within 2 frames in every run; 4 runs fail: the late flags of 4.34 and 4.25 periods, and two runs (256_signal_1ant_stall seed 7304, 1024_signal_2ant_stall seed 7902) in which a signal dropout over the next preamble ends the missed-frame watch with no candidate, so the tail check erases the good last symbol of the frame before it (the scoreboard expects it as data; every model comparison agrees) | within 4 symbol periods, a correct header within 2 frames | `make dropout` |
| MER with a 50 ppm sampling-clock offset, 255 symbols | N = 256: 0.17 and 0.13 dB below the run without the offset; N = 1024: 1.60 and 1.56 dB below; measured on the front end's and the lock supervisor's branches before the merge | within 1.0 dB | `make lock-mer` |
| worst share of the symbol period taken by a data symbol's FFT and four passes, 10 Msps, output always ready | N = 256: 80.1, 89.0, 94.3% at guard 1/4, 1/8, 1/16; N = 512: 75.5, 84.2, 89.2%; N = 1024: 72.9, 81.0, 85.8% | no overrun | `make test ONLY=top.budget_` |
| back-to-back frames of 255 symbols, N = 1024, guard 1/16, three iterations, with and without the absorbed stall across a frame boundary | every carrier delivered, nothing cut | nothing cut | `make test ONLY=top.b2b_max` |
| four passes of one symbol with nothing stalled | 916 clocks at N = 256, 3,220 at N = 1024 | within the symbol period | `make test ONLY=unit.pass_pipeline` |
| header decoder: 0 to 8 bit errors corrected, 9 or more flagged, miscorrections passing the CRC | all corrected, all flagged, 0 miscorrections in 918 words | | `make test ONLY=unit.header_decoder` |
| FFT SQNR against a double-precision FFT, default build | 63.2 dB (N = 256), 58.4 dB (512), 59.7 dB (1024) | | `make test ONLY=unit.fft` |
| synthesis, default build, slow corner, 80 MHz (on d4776e0, before this work's changes, not rerun) | 468,381 cells, 10.85 mm2 (3.91 mm2 of SRAM macros), slack +0.51 ns by the layout estimate, -3.12 ns on the netlist before buffering with 816 failing endpoints | 80 MHz | `make synth` |
| synthesis, one antenna, N_MAX 256, final design | 373,687 cells, 6.37 mm2, slack +0.07 ns by the estimate, -3.94 ns on the netlist before buffering | 80 MHz | `make synth-small` |
| layout of the reduced build (one antenna, N_MAX 256, 377,401 cells) unit by unit, slow and fast corners, 80 MHz (on db0d714) | 16 units laid out one at a time, every net routed, no router violation, no negative setup or hold slack (worst setup +0.32 ns in the sequencer at the slow corner, worst hold +0.16 ns in the pilot estimator at the fast corner), every routed netlist proved equal to its synthesized module and the synthesized build to its RTL; the synthesized 1_256_10 netlist replays `builds_1_256_10` from unknown values with 83,320 clocks compared and none differing, every control output known from the release of reset | no negative slack at either corner | `make pnr` |
| formal proofs at N = 32 and 64 | AGC frozen window, output beat order and the closing beat proved in full; a good header bounded to 90 clocks on the short code (N = 32) and 110 clocks on the long code (N = 512), against a first result at clock 61 and 79 | | `make formal`, `make formal-first` |
| mutants | 34 rows (row 4 left the table with its line): 25 killed, 7 proved equivalent (28 and 41 among them), 2 waived, none open | | `make mutants` |
| line and branch coverage of `rtl/` | 95.2% of lines (6,691 of 7,031), 97.1% of branches (1,515 of 1,561), over the unit testbenches and 23 top-level tests, every run passing | 90% | `make coverage` |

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
  N = 512 in `make mer` (design of 2026-12-20), and +1.21, +1.21 and +0.61 dB
  in the short runs of `make mer-ci` on the final design, against 1.5 dB.
  This was the second attempt. In the floating-point receiver an estimate
  from perfect decisions gains only +0.83, +0.70 and +0.73 dB over
  pilot-only estimation on the same frames (`make reest-study`), because
  noise and intercarrier interference at 1.6 kHz bound a one-tap equalizer,
  so no re-estimation of this architecture reaches the figure. At N = 1024
  `make mer` measured 18 of the 22 frames it needs and gave no checked
  figure.
- Under 1.6 kHz fading single frames are up to 2.61 dB below the
  floating-point receiver (`mer.mer_gain_ci_*` lines: frame 5 of the N = 512
  run with three iterations and time interpolation; 1.0 to 1.5 dB in four
  more runs), against 1.0 dB. The tracking loop's reset gain was lowered from
  320 to 80, which took the worst frame from 5.03 dB below to 2.61 dB and
  four runs within the margin; the loop still follows part of the fading's
  common phase, which bends the phase that time interpolation takes as
  linear, and the N = 512 frame stays 2.6 dB below with the loop off, for a
  cause not traced. At a frame's start the design holds the first pilot of
  each phase where the floating-point receiver extrapolates (0 to 0.5 dB a
  frame). At N = 1024 two symbols a run are erased with a pilot SNR under the
  6 dB threshold. No test has a carrier offset that drifts, so the slower
  loop is not tested against drift.
- After a 200-sample slip from 60 samples before the end of the last data
  symbol at N = 256, which removes most of the next preamble, loss of lock is
  flagged only by the missed-frame rule, at 4.46 symbol periods against the
  limit of 4 (`top.dropout_256_slip_tail_erase`, known failure), because that
  rule counts input pairs and the lost samples add to its 3.5 periods. A
  shorter limit of 2.5 periods was built and withdrawn, because it declared
  false losses of lock for ordinary gaps between frames under fading and in
  the deep-null runs. The random placements of `make dropout` do not reach
  this case.
- Slips near a frame's end. The last data symbol of a locked frame is held
  and erased when the next preamble reaches into its window, and a symbol
  whose successor's report shows a slipped window is erased (sequencer
  document, Tail check). What is left: a slip of at most 16 + G/8 samples at
  a frame's end is not seen (18 samples at N = 256, 24 at N = 1024, guard
  1/16), so the last symbol can carry that many samples of the next guard
  with a good mark; an early next frame whose preamble arrived whole is
  rejected, since the check of the preamble's two halves was not built (the
  next good header still comes within two frames); a first-path change of
  more than 16 + G/8 samples between frames, a slip inside a guard and an end
  of transmission whose pause the input level does not show each erase one
  good symbol, and so does a signal dropout over the next preamble (two runs
  of `make dropout` fail on it); the last symbol of a locked frame leaves about two symbol
  periods later, and every data symbol now waits for the next symbol's
  report, which raised the worst budget share at N = 256 and guard 1/16 from
  93.3 to 94.3%. The hold's bound with the input stopped, a guard change
  between frames, a register write and a datapath reset during the hold
  have no directed run. The review's findings and their state are in
  `doc/design_review.rst`, Tail check and end record. Zeros over 14 of the
  256 samples of a frame's last window (32 to 64 of 1,024) leave that
  symbol's mark good and it carries bit errors above the test's limit
  (`zeros_preamble_*_early` runs, which do not judge that symbol).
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
  done, a header result, the integer CFO and cross-correlation results, an
  overrun report, a close request and the flush's open flag, a datapath
  clear, the FFT output beats and the output-FIFO entry, and the carrier at
  which a flush cuts a frame. These come from the stage probes, not from the
  ports. The values themselves (detections, integer CFO and
  cross-correlation outcomes, pilot reports, the saturation of each beat)
  are the model's own. ITERATIONS is checked only against the earliest clock
  at which it may be read, and the successor check reads LOCK_LEVEL at the
  pass where the design reads it two clocks after the next report, which no
  test exercises because none writes LOCK_LEVEL (`doc/verification.rst`,
  Values taken from the ports and Known issues of the model).
- The quality mark's SNR drop of 15 dB, its cap at SNR_LOW + 12 dB and the
  factor of 8 on the mean phase step are constants, not registers. Under
  fast fading at N = 1024 (median step 41 degrees a symbol) a 90 degree jump
  may go unflagged. The pilot estimator's unit testbench does not reach the
  slope-move and SNR-drop rules.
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
- The netlist of the full-size build as written misses 80 MHz by up to
  3.12 ns before buffering (816 endpoints, worst in the preamble detector's
  autocorrelation), although the layout estimate meets it with 0.51 ns
  (`make synth` on d4776e0, not rerun). This was the second attempt at the
  clock; the units still failing are listed in `syn/README.rst`. The
  reduced build was laid out unit by unit (`make pnr`): every unit meets
  80 MHz at both corners with no negative setup or hold slack, every net
  routed and no router violation, on db0d714. The full-size build was not
  laid out, the units were never joined into one layout, paths between units
  are timed only against the constraints' port budgets, KLayout's DRC and LVS
  were not run, and the RTL changed after db0d714 (the tail check, the
  shared index-order function) was not laid out again. Hold repair adds
  11,640 delay cells to the pilot estimator (about 15% of its cells),
  because the clock uncertainty and the minimum port delays of 0 ns also
  apply to hold. Gate-level simulation replays one top-level test on the
  synthesized netlist of the 1_256_10 build from unknown values against the
  RTL's port trace; routed netlists and delays from layout were not
  simulated.
- The pilot estimator has about 14,400 registers and no array of it fits a
  macro. `lgn_sequencer.sv` keeps 640 lines of logic after its split (about
  130 of them connections to its parts) and the top level 717, past the
  600-line guideline. The register block types the register addresses and
  reset values again instead of taking them from the generated register
  package.
- Slots are taken in turn, so after a candidate's preamble slot is freed
  early a job can wait for a busy slot while another is free. No run showed
  it, and the budget and back-to-back runs pass.
- Formal proofs are partial: the output order is proved on the output unit
  with an abstract source, not on the pass scheduler; the good-header check
  is bounded (90 clocks on the short code, 110 on the long code), and that a
  good result is reachable within the bound is not shown formally
  (`doc/formal.rst`). The output-order rule with erasures, holdover and
  resets runs as a concurrent assertion in every top-level simulation and is
  not proved. Of the modules split for size this time, the sequencer and the
  demapper are proved equal to the modules before the split; for the pilot
  report, the pilot interpolation and the cross-correlation the equivalence
  check ran out of time and is undecided (`make equiv-refactor`); their unit
  and top-level tests compare every value with the model.
- The specification gives the CFO range and the delay spread that the
  receiver must take only through its waveform parameters; the tests use
  +-15.75 carrier spacings and echoes up to N/32 in the random acquisition
  runs.

