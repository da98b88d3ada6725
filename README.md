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
  pilot memory is seeded from that transform. A seeding transform that an
  AGC attack inside the preamble left out of range is followed by a half
  seed job, which transforms the second half of the seed window twice and
  seeds the pilot memory instead. At the cross-correlation's
  answer the detector compares how well the two halves of the preamble match
  at the refined position with the best window of the detection's own run,
  so a preamble that a slip or dropout cut is told from one that arrived
  whole. A run that begins at the first valid metric after the running
  sums restart (reset, clear or a size change) is placed back from its last
  sample by the distance that its plateau metric gives, taken from the
  run's best level or from the fall of its trailing edge, and no window
  reaches before the first buffered sample. An antenna whose seeding or
  signaling transform is out of range (clipped or clamped) is left out of
  its frame, which the other antenna carries; a frame is refused for its
  range only when every antenna is left out.
- NCO with a phase anchor and a CORDIC derotator, CPE tracking loop (reset
  gain 20, low enough not to follow a fading channel's common phase), and FFT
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
  bad symbols, held and interpolated pilots turned for the delay drift of a
  sampling-clock offset (from a drift rate taken only when three spans of
  the phase slope agree and it lies between about 7 and 70 ppm), and
  per-symbol reports whose noise comes from the residual across carriers or,
  where it is smaller, across time. The hold terms of the choice take a
  residual level without the common phase advance, with the pilots' noise
  and the preamble's curvature across carriers taken out, and the pilots of
  symbols at or past a cut of their frame stay out of time interpolation.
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
  event. A data job other than a frame's last is taken by the FFT while its
  slot still holds a symbol in its passes, and only the last beat of its
  first antenna waits until the slot frees, so back-to-back frames of 255
  symbols keep pace with the input at every N and guard. The output FIFO
  holds 48 beats.
- Quality mark per symbol from its own pilot report: low combined pilot SNR,
  an SNR drop below the frame's recent SNR, a common-phase step against the
  tracking loop's prediction, a phase-slope move that shows a slipped
  window, or missing samples in its FFT window on every antenna that
  carries signal (a gap check of each antenna block against the samples
  beside the run). A level step of every antenna between the seeding window
  and data symbol 1 keeps the signaling symbol's pilots out of time
  interpolation.
- Lock supervisor: loss of lock from quality-mark runs, phase jumps, header
  failures, input power drops, missed frames and slipped timelines, holdover
  that keeps the timeline, erasure of bad symbols by their own mark, relock,
  counters, a time-stamped event log and interrupt. A candidate whose refined
  position lies before the end of the last good frame is taken only when its
  preamble arrived whole and matches about as well as the last frame's, so a
  slip costs at most the frame it hits; a candidate whose preamble was cut is
  refused; and a good header is refused when an input power drop covered its
  acquisition span and the level then came back by 10 dB on every antenna (a
  dropout, which a level step is not). The last data symbol of a
  locked frame is held until the next candidate is judged or the missed-frame
  watch ends, and is erased when the next preamble reaches into its window,
  when every antenna falls below the floor within its period and then a
  level window lies below the floor by its mean while mostly inside the last
  FFT window, or by its peak, or when the input resumes inside its window
  after a stop; a symbol whose successor's report shows a slipped window is
  erased too. After an input stop near a frame's end a shorter missed-frame
  count applies, and a level dip during the watch keeps a complete good last
  symbol as data. The missed-frame count stands at 0 through a pause of the
  input level and allows 3 periods of the size in use after it, a drop that
  starts before a known frame end is declared while searching as well as
  while locked, and the return of the level after a drop is judged against
  the weakest level since the drop began (at most the previous block of 256
  pairs back).

## Building and testing

The test command, which CI runs through `.ci/run` after installing the Python
packages it needs, is:

```
make -j$(nproc) lint elab && make -j$(nproc) coverage test mutants-ci mer-ci lock-mer-ci formal
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on twelve shipped builds (antenna count, `N_MAX`, `IN_W`), and a check of the generated register files against `doc/registers.yaml` |
| `make elab` | the elaboration check on the same builds: no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench in `dv/unit/` and every top-level test in `dv/top/tests*.list`, in the simulator, with assertions on (`ONLY=name,...` runs a subset); the tests listed in `dv/known_failures.txt` are reported and not counted |
| `make formal` | the proofs of `formal/` at small sizes (`doc/formal.rst`); `make formal-twins` runs their concurrent twins in the simulator |
| `make mutants` | the deliberate test faults of `dv/mutants/mutants.csv`, each applied to a copy and run against its test; `make mutants-ci` leaves out the rows listed as open |
| `make coverage` | line and branch coverage of `rtl/` over the unit testbenches and the top-level tests of the coverage list, and the test plan's cover points (`doc/coverage.rst`) |
| `make mer` | post-equalizer MER against the floating-point receiver `dv/model/float_rx.py` on static channels, and the iteration gain under 1.6 kHz fading, at N = 256, 512 and 1024 (`dv/top/mer_runs.list`); `make mer-ci` runs the short fixed-seed versions |
| `make detect` | preamble detection over 500 frames at N = 256 and 1024, and 200,000 samples of noise with level steps at every N |
| `make dropout` | loss-of-lock delay and frames to the next good header over random dropout and slip placements |
| `make lock-mer` | MER of the sampling-clock runs (255 symbols) against the same runs without the offset, and of the neighbours of bad symbols; `make lock-mer-ci` runs them on their own shorter frames |
| `make pass-replay` | one MER run with the pass inputs of every symbol written out, and those passes replayed in the model and in the floating-point receiver side by side |
| `make reest-study` | re-estimation candidates and the bound of perfect decisions in the floating-point receiver, on the samples of the gain runs and on static channels, and the MER and hard-decision SNR of combining on flat static channels |
| `make combining` | the SNR that the hard decisions imply, and the MER, against ideal combining on static channels, and the deep-null runs |
| `make combining-study` | estimates averaged over symbols in the floating-point receiver, on static and faded channels, judged by the hard decisions |
| `make zeros-place` | the zeros placement test on more seeds (`RUNS` per configuration) at N = 256 and 1024, zeros and noise, printing every frame that sent a symbol over its limit |
| `make cut-runs` | where the detector model's runs cut by a restart of the running sums end, and the coarse error of their placement, at every size, guard and antenna count at 0 and 35 dB (`TRIALS` frames per case, 100 by default) |
| `make llr-cal` | the long LLR calibration runs under 1.6 kHz fading; `make mer-ci` runs their short versions |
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
versions seen, are kept in `tools/` (see `tools/README.rst`). The simulator
keeps compiled designs in `build/sim-cache`, shared by every run of one make
call. On the merged design (bb741a3) the second make call of the test
command took 48 minutes on 8 cores in a working tree, with `make dropout`
and other runs sharing the machine for most of it: test, formal,
mutants-ci, mer-ci and lock-mer-ci passed, and coverage failed on the
top-level testbench's build, which was mended afterwards. The whole command
through `.ci/run` on a clean clone took 35.7 minutes on an earlier design,
over the half hour that the requirements aim at.

## Measured results

All figures below were measured on 2026-12-20 and 2026-12-21. Each names the
make target that measured it and the commit where that matters. The final
design's figures were taken on 6c7e45f; the commits after it change no RTL
(known failures, documents, the README and one test's display format).

| figure | result | requirement | measured by |
| --- | --- | --- | --- |
| unit and top-level tests | every listed test on 4f98481 with 6 jobs: 280 passed, 3 failed (`top.detect_rate`, `top.frame_end_dropout_256`, `top.frame_end_dropout_256_flag`, where the design declared a recorded fall one clock before the specification and the model), 34 known failures failed as listed; after 509977c mended that clock, those three and 11 other affected tests passed, among them two listed draws whose lines were then removed | | `make test` |
| whole-receiver model against the design, 207 top-level runs | on the merged design every port-level and stage comparison was equal in the 247 passing tests, and `top.spoilt_step_down_256_2ant_held_30db` differs on a refused header (known issues); the counts that follow were taken on 6c7e45f: every port-level comparison equal in every run (output beats field by field, gain codes in every clock, front end, sequencer, lock supervisor, counters, event log, registers and `irq`); stage comparisons: 13,595,342 FFT input windows, 13,594,536 FFT output beats, 13,792 FFT completions, 12,283 pilot reports and their clocks, 16 window moves, 4,821,288 estimate beats, 13,731,880 symbol-buffer reads of the passes and 12,264 TIME_INTERP values, none differing but in `top.output_overrun` (256 FFT input values, one completion and one pilot report of a window read after it was overwritten, which the specification leaves open) | every value equal to the model | `make test` |
| preamble detection, 0 dB SNR per antenna, two-path channel, a 20 dB level step at a random sample of each frame | 498 of 500 frames (99.6%) at N = 256, 500 of 500 at N = 512 and 500 of 500 at N = 1024, every model comparison equal (on 8b5a9d7 and 3081bbf, before the halves check and the early data jobs, not run again since); one-antenna build 364 of 500 (72.8%) at N = 256 and 491 of 500 (98.2%) at N = 1024; antenna 1 30 dB down 178 of 500 (35.6%) at N = 1024 | at least 99% of 500 frames (two antennas) | `make detect` |
| detections in 200,000 samples of noise with level steps | none at N = 256, 512 and 1024 (on 8b5a9d7, not run again since) | none | `make detect` |
| post-equalizer MER against the floating-point receiver, static channels, every constellation, 1 and 2 antennas, 0 and 3 iterations, N = 256, 512 and 1024, frames of 1 to 255 symbols | the short CI runs within 0.25 dB on every frame on 6c7e45f; the 12 sweep runs of `make mer` (worst frame 0.38 dB below) and its 18 short-frame runs (worst 0.89 dB below) were measured on an earlier design and not run again | within 1.0 dB | `make mer-ci`, `make mer` |
| iteration gain over the better pilot-only setting, 16QAM, 20 dB, two paths faded at 1.6 kHz, soft symbols | short runs on 6c7e45f: +1.44, +1.46 and +0.85 dB at N = 256, 512 and 1024 (floating point +1.39, +1.48, +1.87 dB), and +3.89, +8.04 and +11.75 dB over the other pilot-only setting; ideal channel knowledge gains +1.42, +1.55 and +1.33 dB on the same frames, and +1.41, +1.22 and +1.40 dB on the 22-frame gain runs (floating point, on samples of an earlier design) | at least 1.5 dB | `make mer-ci`, `make reest-study` |
| iteration gain with one antenna, same runs and seeds as the short two-antenna runs | on the design of 56b3d76: +1.83, +2.57 and +1.19 dB at N = 256, 512 and 1024 over the better pilot-only setting (floating point +2.19, +3.33, +3.56 dB); ideal channel knowledge gains +1.75, +1.81 and +1.53 dB on the same frames, so at N = 256 and 512 the MER gain exceeds that of a perfect estimate; the hard decisions of the same runs gain only +0.41, +0.53 and +0.50 dB (their bit error rates read as 16QAM on a Gaussian channel); at N = 1024 the lock is lost 8 times and 23,208 carriers are erased in every setting; again on d6b0e53 at N = 256 and 512 the same MER figures, and at each time interpolation setting three passes leave fewer bit errors than pilots alone (N = 256: 3,638 against 4,345 without time interpolation, 4,239 against 5,508 with linear; N = 512: 13,746 against 16,251 and 24,277 against 33,087), so no setting of these draws loses by iterating; N = 1024 was not run again | at least 1.5 dB | `make mer ONLY=mer_gain_1ant_` |
| automatic time interpolation against the better forced setting, pilots only, 16QAM, 20 dB, 0, 0.5 and 1.6 kHz | on 6c7e45f: within 0.3 dB in 8 of 9 cases (N = 256, 512, 1024); N = 256 at 500 Hz 18.81 against 19.22 dB for forced linear; at 1.6 kHz 10.66 dB at N = 1024 and 14.90 dB at N = 512 where forced linear gives -1.38 and 7.03 dB | within 0.3 dB | `make mer-ci` |
| combining on static channels, branch SNRs 20/20 and 20/10 dB, 64QAM, judged by the hard decisions | on 4495969, three seeds of six frames: flat 21.66 to 22.01 dB against 23.01 dB (20/20) and 18.96 to 19.30 dB against 20.41 dB (20/10); two-path 19.32 to 19.98 dB against 20.88 dB and 16.50 to 16.82 dB against 17.98 dB for ideal combining; one antenna 18.66 to 18.93 dB against 20.00 dB; the MER of the same runs lies 0.02 dB above to 0.87 dB below its reference; four runs at 20/10 dB lose lock once (known issues) | within 0.5 dB of the sum of branch SNRs | `make combining` |
| one antenna 30 dB down or off while the other holds at 20 dB | 20.14 dB against 20.00 dB for the good antenna alone, every carrier delivered, no erasure (earlier design); on the final design a 500-sample gap between two frames costs one loss of lock (known issues) | within 0.5 dB of the good antenna | `make test ONLY=top.deep_null_` |
| loss of lock after a 200-sample dropout, 144 placements (signal lost and slip; random in a frame, over its last data symbol and over the next preamble; N = 256, 512 and 1024; 1 and 2 antennas; with and without the absorbed stall) | on the merged design (3d02b21): every run flagged, worst 3.81 symbol periods, a correct header within 2 frames in every run, 0 runs failed, no model difference, and the placement of seed 7702 now keeps its good last symbol; outside these placements a signal dropout into noise at 17 dB from 30 samples before the last data symbol's end, with the next frame 300 samples later, is not flagged at all (`top.frame_end_dropout_256_flag`, known issues) | within 4 symbol periods, a correct header within 2 frames | `make dropout` |
| MER with a 50 ppm sampling-clock offset | N = 256, 255 symbols: 0.13 and 0.09 dB below the run without the offset; N = 1024, 96 symbols: 1.21 and 1.13 dB below, on 6c7e45f; N = 1024, 255 symbols, +50 ppm: 1.13 dB below on the pilot estimator's branch (e8c88b0) | within 1.0 dB | `make lock-mer-ci`, `make lock-mer` |
| carrier offset drifting at 1.6 and 20 kHz per second, long frames, static two-path channel, 20 dB | every frame delivered, no loss of lock, MER of a frame's last quarter -0.12 to +0.10 dB against its first at N = 256 (255 symbols, 0 and 3 iterations) and N = 1024 (64 symbols), on 6c7e45f | | `make test ONLY=top.drift_` |
| worst share of the symbol period taken by a data symbol's FFT and four passes, 10 Msps, output always ready | N = 256: 81.0, 90.0, 95.3% at guard 1/4, 1/8, 1/16; N = 512: 75.5, 84.9, 89.9%; N = 1024: 73.2, 81.4, 86.1%, with the burst requests and the symbol buffer's accesses registered (80.9, 89.9, 95.1% at N = 256 and 81.3% at N = 1024 and guard 1/8 before, on 6c7e45f); the loop from the passes of a symbol through the transform and report of the symbol four ahead back to the next symbol's passes is 2,076 (slowest 2,115), 3,741 and 7,069 clocks at N = 256, 512 and 1024 against periods of 2,176, 4,352 and 8,704 (summed from its measured parts), and the budget runs check that every data job is accepted within a bound of its due clock, on 6c7e45f | no overrun | `make test ONLY=top.budget_` |
| back-to-back frames of 255 symbols, guard 1/16, three iterations, with and without the absorbed stall across a frame boundary and with 50% random output ready | every carrier delivered and nothing cut at N = 256, 512 and 1024; worst symbol 89.8% and 86.1% of its period at N = 512 and 1024; at N = 256 the warm-up frame's last data symbol takes 118.7% (`top.b2b_max_256`, known issues; 118.3% on 6c7e45f), the other figures on 6c7e45f | nothing cut | `make test ONLY=top.b2b_max` |
| four passes of one symbol with nothing stalled | 943 clocks at N = 256, 3,247 at N = 1024 | within the symbol period | `make test ONLY=unit.pass_pipeline` |
| header decoder: 0 to 8 bit errors corrected, 9 or more flagged, miscorrections passing the CRC | all corrected, all flagged, 0 miscorrections in 918 words | | `make test ONLY=unit.header_decoder` |
| FFT SQNR against a double-precision FFT, default build | 63.2 dB (N = 256), 58.4 dB (512), 59.7 dB (1024) | | `make test ONLY=unit.fft` |
| synthesis, default build, slow corner, 80 MHz | on this release: 639,861 cells (84,366 registers), slack +0.46 ns by the layout estimate, -3.44 ns on the netlist before buffering with 1,945 failing endpoints (the pilot estimator at -3.44 ns, the re-estimator at -3.04 ns, the preamble detector with 623 endpoints) | 80 MHz | `make synth` |
| synthesis, one antenna, N_MAX 256 | 373,687 cells, 6.37 mm2, slack +0.07 ns by the estimate, -3.94 ns on the netlist before buffering, on an earlier design, not run again | 80 MHz | `make synth-small` |
| layout of the reduced build (one antenna, N_MAX 256, 495,324 cells) unit by unit, slow and fast corners, 80 MHz, half of the period on each side of a unit port | on this release (1eef51a): every net routed, no router violation, every power grid connected and every routed netlist proved equal to its synthesized module in all 17 units; 16 units meet every slack, the sequencer misses (-3.15 ns of setup at the slow corner, -1.46 ns at the fast one, on paths from its inputs to its outputs, known issues); the synthesized netlist proved equal to the RTL unit by unit and the top with the units as boxes (18 proofs); the synthesized 1_256_10 netlist replays `builds_1_256_10` from unknown values with 85,140 clocks compared and none differing; the top module's own 416 cells are not laid out | no negative slack at either corner | `make pnr` |
| formal proofs at N = 32 and 64 | the four proof files passed again on the merged design (bb741a3); on 6c7e45f: AGC frozen window, output beat order (output FIFO at 12 beats in the proof) and the closing beat proved in full; a good header bounded to 90 clocks on the short code (N = 32) and 110 clocks on the long code (N = 512); the output order at the pass scheduler with the output unit checked to 26 clocks at N = 32 (one frame, no induction, no early data job in its environment), and a steered run of 40 clocks for the lost closing beat | | `make formal` |
| mutants | 40 rows (rows 31, 36, 37 and 49 left the table with their lines): on the merged design (bb741a3) `make mutants-ci` passed with 28 killed and 5 proved equivalent, 2 waived and 5 open (35, 42, 43, 44, 51), the rows following their moved lines; the rows of the new draw and rows 15, 18 and 45 after the merge were run on their own, and `make mutants-ci` takes the 35 rows that are not open (the two waived rows are reported, not run) | | `make mutants-ci` |
| line and branch coverage of `rtl/` | 95.8% of lines (7,926 of 8,271), 97.2% of branches (1,827 of 1,879), over the unit testbenches and the top-level tests of the coverage list, in the CI run on a clean clone of 3741507; 78 of the plan's 139 cover points and bins reached and the other 61 listed with their reasons in `doc/coverage.rst`, whose per-file table was taken on an earlier design | 90%, every cover point reached or listed | `make coverage` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by a test, a probe or a review, with its reason. The failing
tests are listed with their reasons in `dv/known_failures.txt`. A release
needs every feature and no known data corruption or hang, so this design is
not a release: the level-step and missing-sample runs below deliver
confident wrong bits under good marks.

- Preamble detection meets the 99% target with two antennas at every N
  (`make detect`, on a design before the halves check, which was not run
  through `make detect` again), but not in the corners that the target does
  not name: the one-antenna build detects 364 of 500 frames (72.8%) at
  N = 256 and 491 of 500 (98.2%) at N = 1024, and with antenna 1 in a 30 dB
  null 178 of 500 (35.6%) at N = 1024 (`detect.*` and
  `top.acq_detect_one_ant_256`, `top.acq_detect_null_256` in the known
  failures). Each antenna's AGC raises a null antenna's noise to its target,
  so the plateau of the combined metric falls from about 0.5 to 0.25 against
  the two-antenna threshold of 0.2. The one-antenna misses at N = 256 lie
  mostly in the detector and were not traced. The noise runs were made at one
  noise level only, while the review of the level table asked for several
  across its shift band.
- The iteration gain target is missed: the short runs of `make mer-ci` gain
  +1.44, +1.46 and +0.85 dB at N = 256, 512 and 1024 (floating point
  +1.39, +1.48 and +1.87 dB) over the better pilot-only setting, against 1.5 dB. This was
  the second attempt of the soft-symbol design, after two with sign
  decisions. Ideal channel knowledge, the radio's true channel averaged over
  each FFT window, gains only +1.41, +1.22 and +1.40 dB over the better
  pilot-only estimate on the 22-frame gain runs (`make reest-study`, floating
  point, on samples of an earlier design) and +1.42, +1.55 and +1.33 dB on
  the six frames of the short runs, so at every N the target lies above what
  a one-tap equalizer gains even with a perfect estimate on the long runs.
  At N = 1024 the gain fell when the tracking loop's gain was lowered,
  because the pilot-only MER rose more than the iterated one. `make mer`,
  `make reest-study` and `make lock-mer` were not run on the final design.
- Under 1.6 kHz fading single frames stay below the floating-point receiver
  by more than 1.0 dB in frame 5 of `mer.mer_gain_ci_512_it3_ti1` (1.86 dB,
  linear time interpolation forced) and one frame of
  `mer.mer_ti_ci_512_500hz_ti1` (1.11 dB, forced linear at 500 Hz); every
  N = 1024 gain run is within 0.71 dB since the tracking loop's reset gain
  was lowered. The floating-point receiver now holds
  the first pilot of a column backward as the design does (it extrapolated
  from pilots up to six symbols ahead before), which moved its figures by up
  to 0.47 dB. In the N = 512 frame the loss lies in the pilot-only estimates
  of the frame's first two symbols, whose backward holds are turned by the
  common phase of the advances, 2 to 3 dB worse than the floating-point
  receiver's phase from a symbol's own pilots (`make pass-replay`).
- With TRACK.GAIN at its reset of 20 the N = 1024 fading runs mark one more
  symbol bad and lose the lock once (relocked, no frame lost), as at gains 0
  and 10 and not at 40 or 80. The carrier drift runs (1.6 and 20 kHz per
  second) cannot tell gains 20 and 80 apart.
- A slip that hides the next preamble is flagged by the missed-frame count
  of 2.5 periods only after an input stop of 512 clocks or more; a source
  that stops that long without losing samples is taken as slipped, and a
  slip that leaves no gap in the stream is declared only by the 3.5-period
  count. A signal dropout from the start of the next guard can leave a
  candidate on what remains of the preamble, and loss of lock then comes
  with its failed header about four periods after the dropout (4.05 periods
  on one channel draw of `top.dropout_256_zeros_next_preamble`; its three
  draws today have no candidate and are declared by the missed-frame count
  at 3.78 periods).
- The lapse of the kept drop, a sample buffer's depth after its latest
  pair, keeps the candidate's drop test bounded past 2^31 pairs and has no
  test.
- An antenna whose block of the seeding or signaling transform is out of
  range (N/4 or more samples clipped at the converter or clamped by the gain
  compensation) is left out of the frame, which is then received on the
  other antenna alone, as when one antenna returns from a fade inside an
  acquisition (`top.antoff_return_*`). A seeding transform out of range is
  followed by a half seed job that reads the second half of the seed window
  twice, so a frame about 30 dB above the AGC target after a quiet spell,
  whose attack ends within about 30 samples of the preamble's useful part,
  is delivered (`top.quiet_attack_*`, `top.quiet_spell_*`). The seed's
  flatness, curvature and reference exponent leave out an antenna out of
  range in the seeding transform, but not one left out only for its
  signaling transform. The half seed job reseeds every antenna, also one
  whose first seeding block was in range, with 3 dB more noise on its even
  bins. A frame out of range on every
  antenna is refused with FALSE_ALARM detail 4, and its data are lost: a
  level step of 20 to 30 dB inside the preamble
  (`top.dropout_256_step_next_end`, `top.dropout_1024_g4_step_next_half`),
  or an attack that has not settled by N/2 after the seed window's start.
  The half seed job delays the header result by 2N + L clocks, which was
  not measured against the overwrite margin at a frame boundary. A level step that
  clips nothing is found by the level step rule (interface document,
  Spoilt acquisitions), which keeps the signaling pilots out of time
  interpolation, only when every antenna steps by more than 4 dB between
  the seeding window and data symbol 1's window; a step of one antenna
  alone is not seen. A step up of about 12 dB from the AGC target clips the
  converter over data symbols 1 and 2 while the gain is still frozen, and
  those symbols and their neighbours leave with bit errors at |LLR| below
  20 under good marks (frame 1 of `top.level_step_256_g16_up12_32004`:
  72, 47, 1 and 1 wrong bits in symbols 1 to 4). Under 1.6 kHz fading
  every antenna's level can move by more than the rule's 4 dB between the
  two windows, and such a clean frame then holds instead of interpolating
  (1 of the 7 acquisitions of `mer.mer_ti_ci_512_1600hz_ti2`, whose MER
  stays 14.90 dB; with a 3 dB limit 2 of them did, and the MER fell to
  14.62 dB).
- The level step rule leaves cases that still send confident wrong bits
  under good marks, so it is known data corruption. A step before the
  seeding block (7 and 10 dB down at u + 21 and u + 24) is not seen and
  the last data symbol leaves with 1 to 3 wrong bits at |LLR| of 20 or more
  (`top.acquisition_step_256_g4_31030`); a step of 12 dB up inside the
  signaling symbol at guard 1/16 sends symbols 1 to 3 with 18, 34 and 1
  wrong bits, 2 of them at |LLR| of 20 or more
  (`top.acquisition_step_256_g16_p12`). The review of the rule (Design
  review, Range per antenna, half seed job, gap check, cut-run placement
  and level step) found, not mended: a step of one antenna alone, or of
  the only antenna that a frame keeps, is not seen, which is the
  requirements' banking case; a step inside data symbol 1's window after
  the rule's data block is not seen (N = 1024, 12 dB down 400 samples in
  leaves symbols 2 and 3 reading their phase-0 pilots 8 and 4.8 dB high);
  the reference lies in the seeding window, a symbol before the signaling
  pilots that matter, so a dip inside the signaling window that comes back
  by data symbol 1 is not seen and fading trips the rule about twice as
  often as it would with the signaling window; with an AGC attack window of
  64 samples or more the rule never gives a result; clipped attack windows
  bias the seeding block; a step of 2 to 4 dB still spoils 64QAM. No test
  covers these.
  No rule watches the level after data symbol 1's window: a step of 10 dB
  on one antenna or both in the guard of a later data symbol (symbol 6 of
  12, 64QAM, 30 dB, N = 256 and 1024) sent the symbols around it with tens
  to about a thousand wrong bits at |LLR| of 20 or more under good marks in
  a verification run outside the test lists. This is known data corruption.
- The halves check and the refusal of spoilt acquisitions have stated
  limits (interface document, Loss of lock and holdover): a cut of the last
  eighth of the useful part or of its last G/2 samples is not seen; a level
  step down and back up by 10 dB or more inside the acquisition span is
  taken as a dropout and the frame's good header is refused; a dropout is not
  refused when the signal before it was under about 14 dB SNR or some
  antenna's level comes back by less than 10 dB; a check answered more than
  about 3.9N samples after its window cannot be judged, and the candidate is
  then handled as before the check. A slip that puts the next preamble more
  than N/8 before the end while the last mark is good still drops it as
  stale. A first-path change of more than 16 + G/8 samples between frames, a
  slip inside a guard and an end of transmission whose pause the input
  level does not show each erase one good symbol. A signal dropout into
  noise over the end of the last data symbol is seen by the tail check only
  while the noise lies below the floor (above about 14 dB SNR at the reset
  values), and zeros over its last 16 samples only when the level window's
  grid puts a whole window of them before the frame's end, but the gap
  check marks that symbol bad when either covers the last four samples of
  its window or more (eight for a dropout into noise 18 to 30 dB down). The last
  symbol of a locked frame leaves about two symbol periods after its window,
  and every data symbol waits for the next symbol's report.
- `top.spoilt_step_down_256_2ant_held_30db` fails: the model refuses the
  good header of the frame stepped down by 30 dB inside its preamble and the
  design takes it, and the divergence is not traced. No passing run covers a
  step down of more than 24 dB whose drop holds into a later frame's span.
- A fall of every antenna more than 5 dB below its running level within
  the last data symbol's period dates a power drop and erases the last
  symbol. A dropout that starts less than 32 samples before a frame's end
  may be taken for a pause, as the interface document states (Loss of lock
  and holdover). By the review's reckoning about 2.9% of clean frames whose last
  three samples are 10 dB down lose their last symbol, a dropout from
  E - 30 at N = 1024 and guard 1/4 erases a last symbol that it does not
  touch, an antenna in a deep null is never fallen, and a signal within
  5 dB of the power floor can fall by chance (estimated at about 0.5% of
  frames at N = 1024, not measured). None of these has a test.
- A detector run cut by the restart of its running sums is placed from its
  end by the distance that the run's own best metric gives. On the detector
  model at most 0.2% of such runs lie outside the allowed error in both
  builds at every N, at 0 and 35 dB (`make cut-runs`), but with antenna 1
  30 dB down at 0 dB 1.5% at N = 256 and 2.8% at N = 1024 still do. Such
  frames are seldom acquired at all: of three draws at N = 1024
  (`top.acq_cut_lead_null_1024_g16_0db_draw*`), two give no detection, and
  one is placed 3 samples from the middle of the cyclic prefix and then
  refused by the cross-correlation.
- A preamble whose useful part began before the restart of the detector's
  sums gives a cut run that starts on the trailing edge of its plateau,
  and the run is placed by the fall of that edge. On the detector model such
  runs still lie outside the allowed error in up to 15% of cases at N = 256
  and 0 dB, 11% with one antenna at N = 1024 and 0 dB, and 18% with a null
  antenna at N = 256 (`make cut-runs`). The top-level runs of this case
  (`top.acq_cut_early_*`, a size write inside the preamble) acquire their
  frames, except one draw with one antenna at 0 dB whose preamble no
  detection reaches (`top.acq_cut_early_1ant_1024_g8_0db_1`).
- Missing samples (zeros, or a dropout into noise far below the signal) in a
  data symbol's window are found by the gap check of each antenna block (FFT
  document, Gap check), and the symbol is erased when every antenna that
  carries signal has a gap (Pilot estimator document, Quality mark). With it
  the placements of `top.chest_zeros_window_end_256_g4`,
  `top.gap_middle_1024`, `top.gap_null_256`, `top.gap_signaling_256` and 8
  of the 10 listed runs of `top.zeros_place_*` send no wrong bit at |LLR| of
  20 or more, and no clean block of the measurements under FFT, Verification
  was flagged. What it leaves: a run of fewer than four zeros, or a dropout
  into noise less than 18 dB down (less than 30 dB down over four to seven
  samples), is not flagged, and at N = 128 and below some runs are not
  judged. A gap on one antenna while another carries signal erases nothing.
  That antenna is given a noise variance of 65535 in the symbol's combining,
  and the symbol's pilots are kept out of every estimate
  (`top.zeros_one_ant_*`, which before this rule sent up to 32 wrong bits at
  |LLR| of 20 or more in the neighbours of the gapped symbol). The gap check
  stops flagging runs of four to seven zeros on an input more than 21 dB
  below the AGC target, and every run more than 36 dB below it, which a low
  LOCK_POWER.FLOOR allows while lock is held. A run of four zeros in the
  signaling symbol's window erases data symbols 1 to 3, so with BAD_RUN of
  3 or less it declares loss of lock. An antenna more than 12 dB below the
  stronger one is taken as carrying no signal, so a gap on the stronger
  antenna alone then erases the symbol. The last data symbols of a frame next to an erased
  one still leave with wrong bits at |LLR| of 20 or more: in `make
  zeros-place` with 8 seeds of the four N = 256 configurations, 10 of 192
  frames (12 symbols, 21 such bits) fail, every one in data symbol 7 or 8 of
  its 8-symbol frame after a gap erased an earlier symbol, against 25 frames
  (52 symbols, 477 bits) before the gap check, some of the 10 with the same
  errors as before. Among the listed runs this leaves
  `top.zeros_place_256_g4_20008` (symbol 8, one bit at |LLR| 21, as before)
  and `top.zeros_place_256_g16_noise_24002` (symbol 8, one bit at 31). In
  `top.window_end_zeros_256_g4_64qam` the failing frame turns by about 0.19
  rad per symbol (`cpe` near -2,000), its last symbol extrapolates phases 0
  and 1 from their last two pilots, which are not turned for the common
  phase, and it skips phase 3, whose newest pilot is the seed. Holding the
  seed instead of skipping it lowered that symbol's wrong bits at |LLR| of
  20 or more from 4 to 2, so it is not the whole cause, and the rule was
  not changed. This is known data corruption. The transaction
  model does not yet keep the pilots of a symbol with a gap on one antenna
  out of the estimates, so the model comparisons of runs with such a gap
  differ (the known failures list them).
- Under fading, the soft output of zero or one re-estimation pass is
  overconfident: in a verification run outside the testbench (16QAM,
  20 dB, two paths faded at 1.6 kHz, N = 256), 58 of 23,192 bits with
  |LLR| of 20 or more were wrong with no pass and 14 of 8,528 with one,
  where calibrated LLRs give about one. The calibration runs show it at
  every setting (`mer.mer_llr_cal_ci_*`, 13 of 18 fail their bound, by up
  to 6,934 wrong bits against 0.31 at N = 1024 with linear time
  interpolation). A rule that let each pass's variance keep the error of
  the estimate before it was tried and not adopted, because it doubled the
  bit errors of a 64QAM frame on long echoes (`top.random_6`) and, by the
  review's reckoning, would leave the LLRs of a static channel about 2.4
  times too small (Design review, Variance of the re-estimation passes).
  A third rule, which took a first pass's error from the residual of the
  previous symbol's first pass against its own soft symbols, brought 9 of
  the 18 calibration runs within bound but left the runs without iteration
  as they were and raised the wrong bits of a `top.random_6` frame from
  1,887 to 2,114, and was not adopted either (Design review, Range, fall,
  cut-run and pass-variance rules).
- The residual level of the time interpolation choice takes the preamble's
  curvature across carriers out of R, so a curvature that drifts within a
  frame is not followed, and on the 3-sample echo at -7 dB faded at 200 Hz
  (`mer.mer_ti_curve_256_*`, `mer.mer_ti_curve_short_256_*`) single frames
  lie 1.1 to 5.2 dB below the floating-point receiver in every setting,
  with the error even across carriers; not traced.
- A holdover ending cuts at the symbol before the due one while an FFT job
  is outstanding, but an overrun that comes after the timeline has left its
  data symbols still cuts nothing, and a report whose window was overwritten
  still counts its own mark towards relock. No run has overwritten the held
  window after a holdover ending.
- The layout of the reduced build misses 80 MHz in one of its 17 units,
  the sequencer (setup -3.15 ns at the slow corner and -1.46 ns at the fast
  one, `make pnr`, `syn/README.rst`, Layout), so `make pnr` fails. Its
  outputs still depend on its inputs in the same clock, which the unit
  constraints of half a period on each side of a port leave no time for:
  the detection queue's ready and the AGC freeze from the detection, the
  descriptor write from the FFT's job ready, and the clear from the
  output's close. This is the third attempt at the sequencer's timing. A
  version that judged a detection from a registered copy in its second
  clock at the head of the queue, wrote the descriptor a clock later and
  formed the AGC freeze, the step enable and the clear's look-ahead in
  three gates of the top level met every figure (setup +0.25 ns at the slow
  corner, hold +0.18 ns at the fast one), but it froze the AGC for stale
  detections, which the specification leaves free, and
  `top.chest_overrun_256_64qam_it3` then differed from the model at the
  gain port, so it was not kept. The other units that missed (frequency
  recovery, burst arbiter, output unit, symbol buffer and AGC) now meet,
  with their handshakes and configuration registered as their documents
  state.
- The top module's own cells (416 in the reduced build: buffers, about 70
  gates and 3 registers), which join the units, are not laid out, and a
  path through them is timed only against the units' port budgets, which
  leave such a gate no time. The full-size build and the joined units were
  not laid out.
- The input pairing restarts its eight-clock spacing at a clear, so a pair
  formed in the clock before a clear is followed by the next pair after
  seven clocks, against the interface document's eight and the model.
  This was found by reading a traced run of a sequencer change that moved
  the clear by a clock; no test on this release forms a pair in that clock.
- Against the previous release (d84bdb6), `make port-compare` finds 24 of
  its 25 runs identical in content at the ports, with the output shifted
  by up to 2,169 clocks and the gain updates by up to 8. In
  `holdover_false_alarm` antenna 1 makes a gain update at clock 78,807 that
  the previous release did not make (39 updates against 36), so later gain
  tags, output beats and one register read differ. Both releases pass the
  run against the model, which follows each; the cause was not traced
  further than the registered handshakes that move the detector's and the
  FFT's timing by a few clocks.
- The transaction model reads AGC_LEVEL.CLIP_LEVEL and the AGC's target
  and step sizes in the clock of their use, where the design uses the
  values of the clock before. A register write in the clock before a clip
  test or an AGC decision would make the two differ; no test writes there.
- `top.acq_step_window_512_1ant` fails the acquisition runs' header check:
  with one antenna at 10 dB channel noise flips a header bit that the BCH
  code corrects, and these runs allow no corrected bit.
- The missed-frame rule sees a pause between frames only on an antenna
  whose SNR is above about 10 dB and only when every antenna's level falls;
  otherwise a gap between frames or the end of a transmission costs one loss
  of lock. With one antenna 30 dB down or off, a 500-sample gap between
  frames now costs one loss of lock (`top.deep_null_atten`,
  `top.deep_null_off`): the missed-frame count starts at the acceptance of
  the last data job, which early data jobs no longer delay behind the
  passes, and the next candidate passes 4.2 periods later against 3.5. The
  earlier passes of these runs rested on that delay. Clipping while the AGC
  settles after silence can set bad marks and a loss of lock on a clean
  one-antenna frame.
- With a sampling-clock offset of 50 ppm at N = 1024 the MER of the long
  frame is 1.21 and 1.14 dB below the run without the offset in
  `make lock-mer-ci` (96 symbols), and 1.13 dB over 255 symbols at +50 ppm
  (measured on the pilot estimator's branch before the merge), against
  1.0 dB. Held pilots are turned for the delay drift from the rate of span 8,
  so the signaling symbol, data symbols 1 to 4 and frames under 8 data
  symbols are never turned; most of the rest is the offset's own
  intercarrier interference, which grows towards the band edges. The drift
  rate follows any steady change of the channel's mean delay; on fading
  channels three agreeing spans and the 7 to 70 ppm window hold it off, but
  a wander that looks linear over spans 2, 4 and 8 is still taken.
- The transaction model takes from the design the clocks of decisions that
  depend on stalls or on the order of internal requests: when a detection
  is taken, a job accepted, a pass or estimate request accepted, a pass
  done, a header result, the integer CFO and cross-correlation results, an
  overrun report, a close request and the flush's open flag, a datapath
  clear, the FFT output beats and the output-FIFO entry, and the carrier at
  which a flush cuts a frame. These come from the stage probes, not from the
  ports. The values themselves are the model's own. ITERATIONS is checked
  only against the earliest clock at which it may be read, and the successor
  check reads LOCK_LEVEL at the pass where the design reads it two clocks
  after the next report, which no test exercises (`doc/verification.rst`).
  The model sees a pass only when the pipeline accepts it, so a head whose
  first pass is decided but not yet accepted is not counted as decided; no
  run has shown the difference. The FFT-input and FFT-completion
  comparisons of a data block wait for its symbol's pilot report, and are
  dropped with that report's own comparison when the symbol lies at or past
  a cut of its frame, because such a window may have been read after it was
  overwritten and its values are not specified. A data block whose report
  never comes is compared at the next reset or at the end of the run.
- The quality mark's SNR drop of 15 dB, its cap at SNR_LOW + 12 dB and the
  factor of 8 on the mean phase step are constants, not registers. Under
  fast fading at N = 1024 (median step 41 degrees a symbol) a 90 degree jump
  may go unflagged. The pilot estimator's unit testbench does not reach the
  slope-move and SNR-drop rules.
- A bad symbol within the last three of a frame leaves the symbols after it
  holding the pilots of b-4 over five to seven symbols with a common-phase
  correction only, and they carry a few bit errors. At N = 1024 a fast fade
  and a phase jump cannot be told apart within one symbol.
- Detections inside a failed frame can fail further headers, and in holdover
  a detection on a data symbol ends the frame early, as the specification
  allows.
- Target 3 is missed. The combining runs are judged by the SNR that their
  hard decisions imply, and on 4495969 every run of `make combining` lies
  0.90 to 1.56 dB below ideal combining, one antenna at 20 dB 1.07 to
  1.34 dB below its branch SNR, while the MER reads within 0.9 dB. The
  eight CI runs are known failures for it. The floating-point receiver
  misses in the same way (22.08 to 22.21 dB for 20/20 dB, 19.51 to 19.64 dB
  for 20/10 dB), because least-squares pilots are interpolated and never
  averaged and the passes win back only 0.2 to 0.35 dB of their 1.1 dB
  loss. In floating point the target is met when each symbol's final
  estimate is averaged with those of up to seven symbols before it, and the
  mean restarts when a new estimate lies off it by more than its noise
  allows (`make combining-study`; Verification, "Combining on static
  channels in floating point"). Keeping a carrier's own
  observation out of the prior of later passes brings the MER down to the
  hard decisions but does not raise them. Neither is in the design. This
  was the second attempt at target 3, and the miss stands with its best
  figure, 22.01 dB against the 22.51 dB needed for 20/20 dB (flat,
  N = 1024).
- Four of the six runs of `make combining` at 20/10 dB and N = 1024 lose
  lock once on a static channel (LOCK_LOSS 1), and so do the two CI runs of
  that kind. Every frame is still delivered.
- Re-estimation measures each later pass's estimate error on the
  neighbours' soft virtual pilots alone, which leaves out the error that a
  poor previous estimate still carries, so on held estimates the noise
  variance of a later pass covers less than half the true error in 20 of 144
  passes (`unit.pass_held`, known failure). The first pass sees only the
  pilot report's noise. The noise variances themselves are not
  re-estimated.
- Timing: the full-size netlist before buffering misses 80 MHz by up to
  3.44 ns at 1,945 endpoints (`make synth` on this release), with the
  pilot estimator at -3.44 ns and the re-estimator at -3.04 ns (its
  reciprocal, the error path's products and sums, and the combiner's sums
  of byte products), although the layout estimate meets the clock with
  0.46 ns, and every unit of the reduced build except the sequencer meets
  it after layout. This was the third attempt at the clock. The split of `lgn_reest_update.sv` into it and
  `lgn_reest_solve.sv` was not proved equal (`make equiv-refactor`, undecided
  after 900 s); the simulation against the model is equal. The reduced build
  was laid out unit by unit (`make pnr`, above), but the full-size build
  was not laid out, the units were never joined, paths between units are
  timed only against the constraints' port budgets, and KLayout's DRC and
  LVS were not run. Gate-level simulation replays one top-level test on the
  synthesized netlist of the 1_256_10 build from unknown values; routed
  netlists were not simulated.
- The pilot estimator synthesizes to about 20,300 registers with the drift
  turn (its unit alone), and no array of it fits a macro. The top level
  keeps about 720 lines of logic and `lgn_combiner.sv` 680 lines with its
  128-entry table, past the 600-line guideline. The register block types the
  register addresses and reset values again instead of taking them from the
  generated register package.
- Slots are taken in turn, so after a candidate's preamble slot is freed
  early a job can wait for a busy slot while another is free. No run showed
  it.
- Formal proofs are partial: the output order is proved in full on the
  output unit with an abstract source, its FIFO at 12 beats (at 48 the proof
  did not finish in 600 s); at the pass scheduler together with the output
  unit it is checked only to 26 clocks at N = 32 (`sched_order.sby`), one
  frame with no induction, with the pass pipeline replaced by a pipe of free
  latency, and its environment issues no early data job. A steered run of 40
  clocks checks the lost closing beat fixed earlier. The good-header check is
  bounded (90 clocks on the short code, 110 on the long code). The frame
  order rule with erasures, holdover and resets runs as a concurrent check in
  every top-level simulation. For the pilot report, the pilot interpolation
  and the cross-correlation splits the equivalence check ran out of time and
  is undecided (`make equiv-refactor`).
- Mutants: rows 35, 42, 43, 44 and 51 are open, so `make mutants` fails and
  `make mutants-ci` names and skips them. Row 35's proof did not finish on
  the larger re-estimation unit; rows 42, 43 and 44 change reset values of
  the lock supervisor and the sequencer boundary and survive every slip test
  including slips in the first frame after a hardware reset, and row 51
  changes the flatness level after a clear; each is argued as likely
  equivalent in `dv/mutants/open.txt` but not proved. Between cce7375 and
  this release the top-level mutant copies lacked the frame-order check's
  source and failed to build, which the runner counted as kills; the copies
  now hold it, a build failure is no kill, and the eight top-level rows were
  run again and killed by real failures.
- The automatic choice of time interpolation is within 0.3 dB of the better
  forced setting in 8 of 9 cases but 0.38 dB below forced linear
  interpolation at N = 256 and 500 Hz (18.84 against 19.22 dB,
  `mer.mer_ti_ci_256_500hz`). Its frequency level still
  lets through some echoes whose frequency-only error is 2 to 5 dB above
  linear's, misses echoes near N/6 and N/3 samples (possible only with the
  1/4 guard), and its constants were set on one seed per case.
- Under 1.6 kHz fading with a long echo the quality marks collapse: on a
  20 dB channel at N = 256 with an 8-sample echo at -8 dB the pilot reports
  mark many symbols bad and as phase jumps and the lock is lost several
  times (`mer.mer_gain_diag_256_it0_ti0_echo8`), and the automatic
  interpolation runs at N = 256 and 512 under 1.6 kHz and the two equal
  paths 50 samples apart at N = 512 lose frames after losses of lock
  (`mer.mer_ti_ci_*_1600hz_*`, `mer.mer_dr17_512_*`). Design and model agree
  in every one of them.
- The seed job was reviewed after it was built, and three findings are not
  fixed (`doc/design_review.rst`, Seed job, and Early data jobs): at a frame
  boundary the seed job waits for the slot of symbol L-2 of the frame before
  and reads a window N + G samples older than the signaling window, so an
  output stall there can drop a candidate with no event or counter; the
  first transform is still used for offsets of 0 to G, where an echo longer
  than G minus the offset reaches the seed; a seed job issued close to the
  overwrite margin can lose the first samples of antenna 1 at N = 1024, and
  the preamble margin does not cover the cross-correlation's later reads, so
  such a loss counts as a false alarm.
- Back-to-back frames of 255 symbols are no longer cut at any N
  (`top.b2b_max_*`), but `top.b2b_max_256` fails the occupancy limit on the
  warm-up frame's last data symbol (118.7% of 2,176 clocks), whose passes
  share the symbol buffer's port with the next frame's seed and signaling
  transforms. At N = 256, guard 1/16 and 50% random output ready the slot
  loop keeps about 37 clocks a symbol with the 48-beat output FIFO, and the
  slowest pass sets break even; a 128-beat FIFO on SRAM macros, which would
  restore about 100, was not built.
- The model's own self-test of the pilot estimator, run at the start of
  every top-level test, fails on the one-antenna 512-point build's noise
  draw (`top.build_traffic_1_512_12`): the signaling symbol's common phase
  is 197 against 209 within 8. The design takes no part in it and every
  model comparison of that run is equal; the cause in the model was not
  traced.
- The specification gives the CFO range and the delay spread that the
  receiver must take only through its waveform parameters; the tests use
  +-15.75 carrier spacings and echoes up to N/32 in the random acquisition
  runs.
