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
  antennas, with every tap first brought to a common level by a per-block
  level table (one shift for all antennas, with hysteresis), so a 20 dB level
  step inside the window neither skews the plateau nor ends its run;
  detection queue for frame boundaries, integer CFO search on the
  preamble spectrum, and first-path cross-correlation that scores each
  candidate by the larger of its linear ratio (against the energy of its own
  reference span) and its sign ratio, and takes a first path only where it
  passes the acceptance level itself (twice the margin for a path more than
  G/2 ahead of the peak). After a coarse position outside the cyclic prefix
  the preamble is transformed a second time at the refined position, and the
  pilot memory is seeded from that transform.
- NCO with a phase anchor and a CORDIC derotator, CPE tracking loop, and FFT
  window moves from the pilots' phase slope for sampling-clock offsets.
- One radix-2^2 single-delay-feedback FFT for 256 to 1024 points with block
  floating point, shared by both antennas, with guard removal and gain-tag
  compensation.
- Pilot estimator with least-squares pilots, two frame banks, preamble
  seeding, time and frequency interpolation chosen per data symbol (linear
  time interpolation or frequency only, from a time level of its reports,
  each symbol's common-phase step and the flatness of the preamble estimate,
  with frequency only refused for echoes that a symbol's own pilots alias;
  `TIME_INTERP` forces either setting), straight-line extrapolation of
  the last pilots at a frame's end, held pilots with phase correction around
  bad symbols, and per-symbol reports whose noise comes from the residual
  across carriers or, where it is smaller, across time.
- Pass pipeline with noise-weighted MRC, a divide-free reciprocal, a
  deep-fade floor, max-log demapping for BPSK to 64QAM, and up to three
  re-estimation passes per symbol at one carrier per clock, with the
  demapper's soft symbols as virtual pilots (each weighted by its own
  variance, merged over the neighbouring carriers) and each pass's noise
  variance raised by the error of the estimate it uses, measured at the
  pilots.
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
  watch ends, and is erased when the next preamble reaches into its window,
  when every antenna's level falls below the floor within it, or when the
  input resumes inside its window after a stop; a symbol whose successor's
  report shows a slipped window is erased too. After an input stop near a
  frame's end a shorter missed-frame count applies, and a level dip during
  the watch keeps a complete good last symbol as data.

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
command was last run through `.ci/run` on a clean clone on an 8-core machine
before the coverage build of the pilot estimator's testbench was changed:
every target but coverage had passed when the run was stopped after 35
minutes, with that one build still compiling. `make coverage` then passed
alone on a clean clone in 12.4 minutes; the whole command was not timed
again.

## Measured results

All figures below were measured on 2026-12-20 and 2026-12-21, on the merged
design unless a line says otherwise. Each names the make target that measured it.

| figure | result | requirement | measured by |
| --- | --- | --- | --- |
| unit and top-level tests | 184 passed, 0 failed, 5 known failures (`unit.pass_held`, `top.acq_detect_one_ant_256`, `top.acq_detect_null_256`, `top.build_traffic_1_512_12`, `top.b2b_max_256`), on the merged design before `top.b2b_max_256` was added (which was run alone); `unit.header_decoder` was rerun alone after its Python package was installed | | `make test` |
| whole-receiver model against the design, 168 top-level runs | every port-level comparison equal in every run that passed and in `top.build_traffic_1_512_12` (output beats field by field, gain codes in every clock, front end, sequencer, lock supervisor, counters, event log, registers and `irq`); stage comparisons with none differing: 9,218,483 FFT input values, 9,217,903 FFT output beats, 8,086 FFT completions, 6,769 pilot reports and their clocks, 16 window moves, 3,158,623 estimate beats, 8,190,353 symbol-buffer reads of the passes and 6,751 TIME_INTERP values at estimate requests; `top.b2b_max_256` differs from the model after its first overrun (known issues) | every value equal to the model | `make test` |
| preamble detection, 0 dB SNR per antenna, two-path channel, a 20 dB level step at a random sample of each frame | 498 of 500 frames (99.6%) at N = 256, 500 of 500 at N = 512 and 500 of 500 at N = 1024, every model comparison equal (on 8b5a9d7; the full run with the one-antenna and null runs on 3081bbf, the same RTL); one-antenna build 364 of 500 (72.8%) at N = 256 and 491 of 500 (98.2%) at N = 1024; antenna 1 30 dB down 178 of 500 (35.6%) at N = 1024 | at least 99% of 500 frames (two antennas) | `make detect` |
| detections in 200,000 samples of noise with level steps | none at N = 256, 512 and 1024 (on 8b5a9d7) | none | `make detect` |
| post-equalizer MER against the floating-point receiver, static channels, every constellation, 1 and 2 antennas, 0 and 3 iterations, N = 256, 512 and 1024, frames of 1 to 255 symbols | all 12 sweep runs within the margin, worst frame 0.38 dB below, on the design at the start of this work; the 18 short-frame runs (1 to 8 data symbols, flat and echo channels) worst 0.89 dB below; the short CI runs within 0.25 dB (worst frame) on the final design | within 1.0 dB | `make mer`, `make mer-ci` |
| iteration gain over the better pilot-only setting, 16QAM, 20 dB, two paths faded at 1.6 kHz, soft symbols | short runs: +1.44, +1.45 and +0.92 dB at N = 256, 512 and 1024 (floating point +1.39, +1.48, +1.87 dB), and +3.69, +8.28, +10.80 dB over the other pilot-only setting; ideal channel knowledge gains +1.42, +1.55 and +1.33 dB on the same frames, and +1.41, +1.22 and +1.40 dB on the 22-frame gain runs (floating point, on samples of the design before this work's changes) | at least 1.5 dB | `make mer-ci`, `make reest-study` |
| automatic time interpolation against the better forced setting, pilots only, 16QAM, 20 dB, 0, 0.5 and 1.6 kHz | within 0.3 dB in 8 of 9 cases (N = 256, 512, 1024); N = 256 at 500 Hz 18.83 against 19.24 dB for forced linear; at 1.6 kHz 9.83 dB at N = 1024 and 15.08 dB at N = 512 where forced linear gives -0.41 and 7.54 dB; two equal paths 50 samples apart never choose frequency only; the last symbol of 5-symbol frames at N = 1024 and 276 Hz 17.88 dB against 17.86 dB for the others | within 0.3 dB | `make mer-ci` |
| combined MER on static channels, branch SNRs 20/20 and 20/10 dB | flat: 22.96 to 23.19 dB against 23.01 dB, 20.46 to 20.67 dB against 20.41 dB; two-path at N = 1024: 21.73 to 21.88 against 21.66 dB, 18.07 to 18.14 against 18.04 dB; two-path at N = 256 and 20/20 dB: 20.51 to 20.85 against 21.67 dB in the longer run, 0.42 dB below in the CI run | within 0.5 dB of the sum of branch SNRs | `make combining` |
| one antenna 30 dB down or off while the other holds at 20 dB | 20.14 dB against 20.00 dB for the good antenna alone, every carrier delivered, no erasure, no loss of lock | within 0.5 dB of the good antenna | `make test ONLY=top.deep_null_` |
| loss of lock after a 200-sample dropout, 144 placements (signal lost and slip; random in a frame, over its last data symbol and over the next preamble; N = 256, 512 and 1024; 1 and 2 antennas; with and without the absorbed stall) | every run flagged, worst 3.60 symbol periods (N = 256, a signal dropout over the next preamble), a correct header within 2 frames in every run, no model difference in any run; 2 runs fail on bit errors: a signal dropout that spoils the end of the next preamble leaves that frame with 9 and 21 bit errors under good marks (`dropout.256_signal_end_1ant.7600`, `dropout.512_signal_end_2ant_stall.9102`) | within 4 symbol periods, a correct header within 2 frames | `make dropout` |
| MER with a 50 ppm sampling-clock offset, 255 symbols | N = 256: 0.17 and 0.13 dB below the run without the offset; N = 1024: 1.60 and 1.56 dB below; measured on the front end's and the lock supervisor's branches before the merge | within 1.0 dB | `make lock-mer` |
| worst share of the symbol period taken by a data symbol's FFT and four passes, 10 Msps, output always ready | N = 256: 80.7, 89.7, 95.1% at guard 1/4, 1/8, 1/16; N = 512: 75.6, 84.8, 89.8%; N = 1024: 73.2, 81.3, 86.1% (the loop through a symbol's slot and the report three symbols ahead is not measured here, and it does not fit at N = 256 and guard 1/16, see the known issues) | no overrun | `make test ONLY=top.budget_` |
| back-to-back frames of 255 symbols, N = 1024, guard 1/16, three iterations, with and without the absorbed stall across a frame boundary | every carrier delivered, nothing cut | nothing cut | `make test ONLY=top.b2b_max` |
| four passes of one symbol with nothing stalled | 940 clocks at N = 256, 3,244 at N = 1024 | within the symbol period | `make test ONLY=unit.pass_pipeline` |
| header decoder: 0 to 8 bit errors corrected, 9 or more flagged, miscorrections passing the CRC | all corrected, all flagged, 0 miscorrections in 918 words | | `make test ONLY=unit.header_decoder` |
| FFT SQNR against a double-precision FFT, default build | 63.2 dB (N = 256), 58.4 dB (512), 59.7 dB (1024) | | `make test ONLY=unit.fft` |
| synthesis, default build, slow corner, 80 MHz, merged design (6175576) | 560,931 cells (70,089 registers), slack +0.53 ns by the layout estimate, -3.61 ns on the netlist before buffering with 2,211 failing endpoints, 1,178 of them in the re-estimator's soft update; the run was stopped during its report of failing path groups, after the cell count, the estimate and the slack of every unit were written (on 0a183df, before this work: 472,577 cells, +0.53 ns and -2.89 ns) | 80 MHz | `make synth` |
| synthesis, one antenna, N_MAX 256, final design | 373,687 cells, 6.37 mm2, slack +0.07 ns by the estimate, -3.94 ns on the netlist before buffering | 80 MHz | `make synth-small` |
| layout of the reduced build (one antenna, N_MAX 256, 377,401 cells) unit by unit, slow and fast corners, 80 MHz (on db0d714) | 16 units laid out one at a time, every net routed, no router violation, no negative setup or hold slack (worst setup +0.32 ns in the sequencer at the slow corner, worst hold +0.16 ns in the pilot estimator at the fast corner), every routed netlist proved equal to its synthesized module and the synthesized build to its RTL; the synthesized 1_256_10 netlist replays `builds_1_256_10` from unknown values with 83,320 clocks compared and none differing, every control output known from the release of reset | no negative slack at either corner | `make pnr` |
| formal proofs at N = 32 and 64 | AGC frozen window, output beat order and the closing beat proved in full; a good header bounded to 90 clocks on the short code (N = 32) and 110 clocks on the long code (N = 512), against a first result at clock 61 and 79 | ; the output order at the pass scheduler with the output unit, the pass pipeline replaced by a pipe of free latency, checked to 26 clocks at N = 32 (one frame, no induction), and a steered run of 40 clocks that found a lost closing beat, fixed and kept as a check | | `make formal`, `make formal-first` |
| mutants | 31 rows (rows 31, 36 and 37 left the table with their lines): 24 killed, 4 proved equivalent, 2 waived, 1 open (row 35, whose equivalence proof passed before the soft symbols and did not finish within 2,400 s on the larger re-estimation unit) | | `make mutants-ci` |
| line and branch coverage of `rtl/` | 95.5% of lines (7,201 of 7,541), 97.0% of branches (1,629 of 1,679), over the unit testbenches and the top-level tests of the coverage list, on a clean clone of 1ca81ab (12.4 minutes alone) | 90% | `make coverage` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by a test, a probe or a review, with its reason. The failing
tests are listed with their reasons in `dv/known_failures.txt`.

- Preamble detection meets the 99% target with two antennas at every N
  (`make detect`), but not in the corners that the target does not name: the
  one-antenna build detects 364 of 500 frames (72.8%) at N = 256 and 491 of
  500 (98.2%) at N = 1024, and with antenna 1 in a 30 dB null 178 of 500
  (35.6%) at N = 1024 (`detect.*` and `top.acq_detect_one_ant_256`,
  `top.acq_detect_null_256` in the known failures). Each antenna's AGC
  raises a null antenna's noise to its target, so the plateau of the
  combined metric falls from about 0.5 to 0.25 against the two-antenna
  threshold of 0.2. The one-antenna misses at N = 256 lie mostly in the
  detector and were not traced. The noise runs were made at one noise level
  only, while the review of the level table asked for several across its
  shift band.
- The iteration gain target is missed: with soft symbols the short runs
  of `make mer-ci` gain +1.44, +1.45 and +0.92 dB at N = 256, 512 and 1024
  over the better pilot-only setting (floating point +1.39, +1.48 and
  +1.87 dB), against 1.5 dB. This was the first design with soft symbols
  and its first attempt, after two attempts with sign decisions. Ideal
  channel knowledge, the radio's true channel averaged over each FFT window,
  gains only +1.41, +1.22 and +1.40 dB over the better pilot-only estimate
  on the 22-frame gain runs (`make reest-study`, floating point, on samples
  of the design before this change) and +1.42, +1.55 and +1.33 dB on the
  six frames of the short runs, so at every N the target lies above what a
  one-tap equalizer gains even with a perfect estimate on the long runs. MER
  is not strictly bounded by that figure: an estimate that leans towards
  its own decisions can pass it (floating point at N = 1024, 11.33 against
  10.79 dB). `make mer` was not run on the merged design. At N = 1024 the
  design's three passes recover less than the floating-point receiver
  (10.42 against 11.33 dB) while every bit-exact comparison with the model
  is equal, for a cause not traced.
- Under 1.6 kHz fading single frames are up to 2.44 dB below the
  floating-point receiver (`mer.mer_gain_ci_*` lines: frame 5 of the N = 512
  run with three iterations and linear time interpolation forced, which
  starts from a pilot-only estimate already 6 dB below; 1.0 to 1.6 dB in four
  more runs), against 1.0 dB. The automatic choice of time interpolation,
  the default, avoids the forced linear setting, but the gain runs force
  each setting. The tracking loop still follows part of the fading's common
  phase. No test has a carrier offset that drifts, so the tracking loop's
  reset gain of 80 is not tested against drift.
- A slip that hides the next preamble is flagged by the missed-frame count
  of 2.5 periods only after an input stop of 512 clocks or more; a source
  that stops that long without losing samples is taken as slipped, and a
  slip that leaves no gap in the stream is declared only by the 3.5-period
  count (4.46 periods in the N = 256 case of `top.dropout_256_slip_hidden`,
  which is flagged at 3.28 periods through its stop). A signal dropout from
  the start of the next guard can leave a candidate on what remains of the
  preamble, and loss of lock then comes with its failed header about four
  periods after the dropout (4.05 periods on one channel draw of
  `top.dropout_256_zeros_next_preamble`, 3.57 on the draw it runs today).
- Frame ends and dropouts over the next preamble. A frame taken from a
  preamble that a signal dropout spoilt can be delivered with bit errors
  under good marks (9 and 21 bit errors in two `make dropout` runs). An early
  next frame whose preamble arrived whole is still rejected, because the
  check of the preamble's two halves was not built, so a slip can cost the
  frame after the one it hits (the next good header still comes within two
  frames). A first-path change of more than 16 + G/8 samples between frames,
  a slip inside a guard and an end of transmission whose pause the input
  level does not show each erase one good symbol. The last symbol of a
  locked frame leaves about two symbol periods after its window (2,612 clocks
  after an input stop at N = 256, against a period of 2,176), and every data
  symbol waits for the next symbol's report. The review's findings and their
  state are in `doc/design_review.rst`, Tail check and end record, and
  Missed frames after a slip and the dip.
- With a sampling-clock offset of 50 ppm at N = 1024 the MER of a
  255-symbol frame is 1.60 and 1.56 dB below the run without the offset,
  against 1.0 dB (`make lock-mer`, and `lockmer.sco_1024_*` in
  `make lock-mer-ci`). About 0.8 dB is the offset's own intercarrier
  interference; the rest sits in the first two symbols and the last quarter,
  where held pilots are turned for the common phase and not for the delay
  drift. Turning them for the drift too was not built.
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
- Re-estimation measures each later pass's estimate error on the
  neighbours' soft virtual pilots alone, which leaves out the error that a
  poor previous estimate still carries, so on held estimates the noise
  variance of a later pass covers less than half the true error in 20 of 144
  passes (`unit.pass_held`, known failure). The first pass sees only the
  pilot report's noise. The noise variances themselves are not
  re-estimated.
- The netlist of the full-size build as written misses 80 MHz by up to
  3.61 ns before buffering (2,211 endpoints, worst in the re-estimator's
  soft update, which this work added), although the layout estimate meets
  it with 0.53 ns (`make synth` on the merged design). This was the second attempt at the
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
- The pilot estimator had about 14,400 registers before the automatic
  choice of time interpolation, which adds about 900 more (estimated from
  the RTL, not synthesized), and no array of it fits a macro. The top level keeps 717 lines of logic and
  `lgn_reest_update.sv` about 640 lines with its declarations, past the
  600-line guideline. The register block types the register addresses and
  reset values again instead of taking them from the generated register
  package.
- Slots are taken in turn, so after a candidate's preamble slot is freed
  early a job can wait for a busy slot while another is free. No run showed
  it, and the budget and back-to-back runs pass.
- Formal proofs are partial: the output order is proved in full on the
  output unit with an abstract source; at the pass scheduler together with
  the output unit it is checked only to 26 clocks at N = 32 (`make formal`,
  `sched_order.sby`), which reaches one frame's first symbols and closes but
  no second frame, with the pass pipeline replaced by a pipe that finishes a
  pass only after every earlier symbol has left it, frames of at most three
  symbols and one FFT size; no induction was closed. A steered run of 40
  clocks found a lost closing beat in the scheduler, now fixed and kept in
  `make formal`. The good-header check is bounded (90 clocks on the short
  code, 110 on the long code), and that a good result is reachable within
  the bound is not shown formally (`doc/formal.rst`). The frame order rule
  with erasures, holdover and resets runs as a concurrent check in every
  top-level simulation. For the pilot report, the pilot interpolation and the
  cross-correlation splits the equivalence check ran out of time and is
  undecided (`make equiv-refactor`). Mutant row 35 is open: its equivalence
  proof passed before the soft symbols and did not finish within 2,400 s on
  the larger re-estimation unit.
- The automatic choice of time interpolation is within 0.3 dB of the better
  forced setting in 8 of 9 cases but 0.41 dB below forced linear
  interpolation at N = 256 and 500 Hz (18.83 against 19.24 dB,
  `mer.mer_ti_ci_256_500hz`). Its frequency level still lets through some
  echoes whose frequency-only error is 2 to 5 dB above linear's, misses
  echoes near N/6 and N/3 samples (possible only with the 1/4 guard), and its
  constants were set on one seed per case.
- Under 1.6 kHz fading with a long echo the quality marks collapse: on a
  20 dB channel at N = 256 with an 8-sample echo at -8 dB the pilot reports
  mark 69 symbols bad and 14 as phase jumps and the lock is lost 8 times
  (`mer.mer_gain_diag_256_it0_ti0_echo8`, which collapses the design before
  this work's changes too), and the automatic-interpolation runs at N = 256
  and 512 under 1.6 kHz and the two equal paths 50 samples apart at N = 512
  lose frames after losses of lock (`mer.mer_ti_ci_*_1600hz_*`,
  `mer.mer_dr17_512_*`). Design and model agree in every one of them.
- The seed job (the second preamble transform at the refined position) was
  written and built before a fresh review of it; its review was made after
  the RTL, and its findings are in `doc/design_review.rst`.
- Long frames at N = 256 and guard 1/16 with three iterations do not fit
  the symbol period at the top rate: two back-to-back frames of 255 data
  symbols are both cut by overrun (`top.b2b_max_256`, known failure, also
  on the design before this work). Symbol s+1's passes wait for the report
  of s+4, whose transform waits for the slot that s frees after its final
  pass, and that loop is longer than the 2,176-clock period, so the jobs fall
  behind until a window is overwritten. The budget runs measure only a
  symbol's own transform and passes and do not see it. After the first cut
  the run also differs from the receiver model, which was not traced.
- The seed job was reviewed after it was built, and the review's findings
  are not fixed (`doc/design_review.rst`, Seed job): at a frame boundary the
  seed job waits for the slot of symbol L-2 of the frame before and reads a
  window N + G samples older than the signaling window, so an output stall
  there can drop a candidate that would decode without the seed job, with no
  event or counter; the first transform is still used for offsets of 0 to G,
  where an echo longer than G minus the offset reaches the seed; and a seed
  job issued close to the overwrite margin can lose the first samples of
  antenna 1 at N = 1024.
- The model's own self-test of the pilot estimator, run at the start of
  every top-level test, fails on the one-antenna 512-point build's noise
  draw (`top.build_traffic_1_512_12`): the signaling symbol's common phase
  is 197 against 209 within 8, while every later symbol stays within 3. The
  design takes no part in it and every model comparison of that run is
  equal; the cause in the model was not traced.
- The specification gives the CFO range and the delay spread that the
  receiver must take only through its waveform parameters; the tests use
  +-15.75 carrier spacings and echoes up to N/32 in the random acquisition
  runs.
