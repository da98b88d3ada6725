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
  preamble spectrum, and first-path cross-correlation that judges each
  candidate against the energy of its own reference span.
- NCO with a phase anchor and a CORDIC derotator, CPE tracking loop, and FFT
  window moves from the pilots' phase slope for sampling-clock offsets.
- One radix-2^2 single-delay-feedback FFT for 256 to 1024 points with block
  floating point, shared by both antennas, with guard removal and gain-tag
  compensation.
- Pilot estimator with least-squares pilots, two frame banks, preamble
  seeding, time and frequency interpolation, held pilots with phase
  correction at a frame's end and around bad symbols, per-symbol quality
  marks and reports.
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
- Lock supervisor: loss of lock from quality-mark runs, phase jumps, header
  failures, input power drops and missed frames, holdover that keeps the
  timeline, erasure of bad symbols by their own mark, relock, counters, event
  log and interrupt.

## Building and testing

The test command, which CI runs through `.ci/run` after installing the Python
packages it needs, is:

```
make -j$(nproc) lint elab && make -j3 test formal mutants-ci coverage mer-ci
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
| `make lock-mer` | MER of the sampling-clock runs against the same runs without the offset, and of the neighbours of bad symbols |
| `make combining` | combined MER against the sum of branch SNRs on static channels, and the deep-null runs |
| `make random` | the constrained-random top-level test on more seeds (`SEEDS`, `FIRST_SEED`) |
| `make synth`, `make synth-small`, `make synth-speed` | synthesis of the full-size and a reduced build at the slow corner, and a depth ranking (see `syn/README.rst`) |

The commands of the simulator, the elaboration check and synthesis, and the
versions seen, are kept in `tools/` (see `tools/README.rst`). The whole test
command took 24.5 minutes through `.ci/run` on a clean clone on an 8-core
machine.

## Measured results

All figures below were measured on 2026-12-20, on the merged design unless a
line says otherwise. Each names the make target that measured it.

| figure | result | requirement | measured by |
| --- | --- | --- | --- |
| unit and top-level tests | 143 passed, 0 failed, 3 known failures (`acq_detect_1024`, `dropout_1024_slip_data`, `acq_random_256`) | | `make test` |
| preamble detection, 0 dB SNR per antenna, two-path channel, a 20 dB level step at a random sample of each frame | 96.8% of 500 frames at N = 256 and 92.0% at N = 1024, measured before a stop of the estimate stream was fixed; the short CI runs give 100 of 100 (N = 256) and 39 of 40 (N = 1024) on the final design | at least 99% of 500 frames | `make detect`, `make test ONLY=top.acq_detect_` |
| detections in 200,000 samples of noise with level steps | none at N = 256, 512 and 1024 (DETECT and FALSE_ALARM read 0, no header event) | none | `make detect` |
| post-equalizer MER against the floating-point receiver, static channels, every constellation, 1 and 2 antennas, 0 and 3 iterations, N = 256, 512 and 1024, frames of 1 to 255 symbols | all 12 runs within the margin, worst frame 0.38 dB below; the short CI runs are within 0.24 dB | within 1.0 dB | `make mer`, `make mer-ci` |
| iteration gain over pilot-only estimation, 16QAM, 20 dB, two paths faded at 1.6 kHz | +0.45 dB at N = 256 (floating point +1.35 dB), not measured at 512 and 1024 because frames were lost; short CI runs +1.21, +1.15 and +0.18 dB at N = 256, 512 and 1024 (floating point +1.27, +1.23 and +0.80 dB) | at least 1.5 dB | `make mer`, `make mer-ci` |
| combined MER on static channels, branch SNRs 20/20 and 20/10 dB | flat: 22.96 to 23.19 dB against 23.01 dB, 20.46 to 20.67 dB against 20.41 dB; two-path at N = 1024: 21.73 to 21.88 against 21.66 dB, 18.07 to 18.14 against 18.04 dB; two-path at N = 256 and 20/20 dB: 20.51 to 20.85 against 21.67 dB in the longer run, 0.42 dB below in the CI run | within 0.5 dB of the sum of branch SNRs | `make combining` |
| one antenna 30 dB down or off while the other holds at 20 dB | 20.14 dB against 20.00 dB for the good antenna alone, every carrier delivered, no erasure, no loss of lock | within 0.5 dB of the good antenna | `make test ONLY=top.deep_null_` |
| loss of lock after a 200-sample dropout, 48 random placements | within 0.47 symbol periods when the signal is lost, within 4.73 periods after a slip; a correct header within 2 frames in 47 runs, the 48th stopped on a fault since fixed | within 4 symbol periods, a correct header within 2 frames | `make dropout RUNS=3` |
| MER with a 50 ppm sampling-clock offset, 255 symbols at N = 256 | 0.18 and 0.13 dB below the run without the offset; at N = 1024 the CI runs (96 symbols) pass, the 255-symbol figure was not measured | within 1.0 dB | `make lock-mer` |
| worst share of the symbol period taken by a data symbol's FFT and four passes, 10 Msps, output always ready | N = 256: 80.2, 87.2, 95.1% at guard 1/4, 1/8, 1/16; N = 512: 75.1, 83.4, 88.3%; N = 1024: 72.5, 80.6, 85.3% | no overrun | `make test ONLY=top.budget_` |
| back-to-back frames of 255 symbols, N = 1024, guard 1/16, three iterations, with and without the absorbed stall across a frame boundary | every carrier delivered, nothing cut | nothing cut | `make test ONLY=top.b2b_max` |
| four passes of one symbol with nothing stalled | 916 clocks at N = 256, 3,220 at N = 1024 | within the symbol period | `make test ONLY=unit.pass_pipeline` |
| header decoder: 0 to 8 bit errors corrected, 9 or more flagged, miscorrections passing the CRC | all corrected, all flagged, 0 miscorrections in 918 words | | `make test ONLY=unit.header_decoder` |
| FFT SQNR against a double-precision FFT, default build | 63.2 dB (N = 256), 58.4 dB (512), 59.7 dB (1024) | | `make test ONLY=unit.fft` |
| synthesis, default build, slow corner, 80 MHz (on a merge of the branches before the last fixes, see `syn/README.rst`) | 448,269 cells, 10.49 mm2 (3.91 mm2 of SRAM macros), slack +0.18 ns by the layout estimate, -3.45 ns on the netlist before buffering with 1,332 failing endpoints | 80 MHz | `make synth` |
| synthesis, one antenna, N_MAX 256 | 354,041 cells, 6.08 mm2, slack +0.06 ns by the estimate, -3.83 ns on the netlist | 80 MHz | `make synth-small` |
| formal proofs at N = 32 and 64 | AGC frozen window and output beat order proved in full, closing beat bounded to 12 clocks, good header bounded to 90 clocks | | `make formal` |
| mutants | 35 rows: 26 killed, 5 proved equivalent, 2 waived, 2 open (28 and 41, argued equivalent, not proved) | | `make mutants` |
| line and branch coverage of `rtl/` | 95.0% of lines (6,446 of 6,783), 96.9% of branches (1,454 of 1,501), over the unit testbenches and 23 top-level tests | 90% | `make coverage` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by a test, a probe or a review, with its reason. The failing
tests are listed with their reasons in `dv/known_failures.txt`.

- Preamble detection misses the 99% target. The remaining misses come from
  level steps inside the preamble, which move the coarse position beyond the
  allowed error, spread the spectrum that the integer CFO search judges, or
  fall inside the cross-correlation's reference span (`top.acq_detect_1024`,
  39 of 40). The 500-frame figures were measured before the stop of the
  estimate stream was fixed and were not rerun on the final design.
- The iteration gain target is missed: +0.45 dB at N = 256 in `make mer`, and
  +1.21, +1.15 and +0.18 dB in the short CI runs (`mer.mer_gain_ci_*`). The
  floating-point receiver of the same algorithm gains only 0.8 to 1.35 dB, so
  frequency-only smoothing of the virtual pilots cannot reach 1.5 dB at
  1.6 kHz Doppler. Under fading the design is also 1.3 to 6.1 dB below the
  floating-point receiver in single frames, with symbols erased after losses
  of lock, and at N = 512 and 1024 `make mer` lost frames.
- A slip in a frame's last data symbol is flagged only through the
  missed-frame rule, at up to 4.73 symbol periods with the absorbed stall,
  against the limit of 4. A slip in the last three symbols also leaves the
  next frame stale, so the correct header comes two frames later.
- After a slip, the first misplaced symbols can keep a good quality mark and
  leave with bit errors instead of as erasures (`top.dropout_1024_slip_data`,
  29 bit errors, and sweep seeds 8200, 8201, 8203 and 8300). A symbol 78%
  blanked can also keep a good mark.
- A 64QAM frame of three data symbols on an 8-sample echo at -10 dB leaves
  73 bit errors in 3,150 (`top.acq_random_256`), which points at the channel
  estimate of short frames.
- A bad symbol within the last three of a frame leaves the symbols after it
  holding the pilots of b-4 over five to seven symbols with a common-phase
  correction only, and they carry a few bit errors. Held pilots correct the
  common phase, not the delay drift (up to about 0.4 rad at the band edges
  at 50 ppm and N = 1024). At N = 1024 a fast fade and a phase jump cannot be
  told apart within one symbol.
- The missed-frame rule sees a pause between frames only on an antenna
  whose SNR is above about 10 dB; below that, a gap between frames or the end
  of a transmission costs one loss of lock. Clipping while the AGC settles
  after silence can set bad marks and a loss of lock on a clean one-antenna
  frame.
- Detections on data symbols are frequent and are rejected as false alarms.
  In holdover such a detection ends the frame early, as the specification
  allows, and detections inside a failed frame can fail further headers.
- Re-estimation lets a carrier's own observation return through its
  neighbours from the second pass on at about an eighth of the weight, which
  puts the measured MER 0.15 to 0.35 dB above ideal channel knowledge. The
  noise variances are not re-estimated.
- The whole-receiver bit-accurate transaction model is not built. The
  top-level scoreboard checks the exact beat sequence (erasures and closing
  beats included), the header fields, the hard decisions and the MER, and
  compares LLRs and estimates bit for bit against a model only in the pass
  pipeline's own testbench. The scoreboard picks a frame by the hard bits of
  its first beats, which a slip can spoil.
- The netlist as written misses 80 MHz by up to 3.45 ns before buffering
  (1,332 endpoints), although the layout estimate meets it. This is the
  second attempt at the clock; the units still failing are listed in
  `syn/README.rst` (frequency recovery, sample buffer, autocorrelation,
  combiner products, demapper, re-estimator, AGC, sequencer, pilot
  estimator, FFT adders). The figures were taken before the last fixes of
  the lock supervisor, input ready and pilot stream. Hold, the fast corner,
  place and route, equivalence of the netlist and gate-level simulation were
  not run.
- The pilot estimator grew to 14,448 registers with the new functions; no
  array of it fits a macro. The demapper has 626 lines of logic, past the
  600-line split guideline. `lgn_ram_sp`, `lgn_ram_macro`, `lgn_fft_delay`
  and `lgn_fft_rotator` carry no concurrent assertions.
- Counters show an event one clock later than before; the interface document
  does not state this latency.
- Formal proofs are partial: the output order is proved on the output unit
  with an abstract source, not on the pass scheduler; the closing beat is
  bounded to 12 clocks; the good-header check is bounded to 90 clocks on the
  short code only (`doc/formal.rst`). The output-order rule with erasures,
  holdover and resets runs as a concurrent assertion in every top-level
  simulation and is not yet proved.
- Mutant 28 (the AGC's reset value of `pending`) is argued equivalent but not
  proved, and is left out of the CI run (`dv/mutants/open.txt`).
- The specification gives the CFO range and the delay spread that the
  receiver must take only through its waveform parameters; the tests use
  +-15.75 carrier spacings and echoes up to N/32 in the random acquisition
  runs.
