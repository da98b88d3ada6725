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
  registers and an interrupt.
- Build parameters in one configuration struct: 1 or 2 antennas, maximum FFT
  size 256, 512 or 1024 (32 and 64 for formal builds), input width 10 to 16.
- AGC per antenna with fast attack, slow decay, detector blanking and gain tags
  that the FFT compensates sample by sample.
- Preamble detection by power-normalized delayed autocorrelation over both
  antennas, detection queue for frame boundaries, integer CFO search on the
  preamble spectrum and first-path cross-correlation.
- NCO with a phase anchor and a CORDIC derotator, CPE tracking loop.
- One radix-2^2 single-delay-feedback FFT for 256 to 1024 points with block
  floating point, shared by both antennas, with guard removal and gain-tag
  compensation.
- Pilot estimator with least-squares pilots, two frame banks, preamble
  seeding, time and frequency interpolation, and per-symbol reports.
- Pass pipeline with noise-weighted MRC, a divide-free reciprocal, a
  deep-fade floor, max-log demapping for BPSK to 64QAM, and the two-bank
  channel-estimate memory for re-estimation passes.
- BCH (t = 8, GF(2^10)) and CRC-16 header decoder: syndromes by minimal
  polynomials at 8 bits per clock, simplified inversionless Berlekamp-Massey,
  Chien search shared by both header lengths.
- Sequencer with frame contexts carried by every job, latched detections,
  cut frames closed by a closing beat, and a datapath reset that closes an
  open frame before it clears.

## Building and testing

The test command, which CI runs through `.ci/run` after installing the Python
packages it needs, is:

```
make -j$(nproc) lint elab && make test formal mutants-ci coverage
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on twelve shipped builds (antenna count, `N_MAX`, `IN_W`), and a check of the generated register files against `doc/registers.yaml` |
| `make elab` | the elaboration check on the same builds: no latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench in `dv/unit/` and every top-level test in `dv/top/tests*.list`, in the simulator, with assertions on (`ONLY=name,...` runs a subset) |
| `make formal` | the proofs of `formal/` at small sizes (`doc/formal.rst`); `make formal-twins` runs their concurrent twins in the simulator |
| `make mutants` | the deliberate test faults of `dv/mutants/mutants.csv`, each applied to a copy and run against its test; `make mutants-ci` leaves out the rows listed as open |
| `make mer` | the post-equalizer MER of five end-to-end runs against the floating-point receiver `dv/model/float_rx.py` |
| `make coverage` | line and branch coverage of `rtl/` in Verilator (`doc/coverage.rst`) |
| `make synth`, `make synth-small` | synthesis of the full-size and a reduced build at the slow corner (see `syn/README.rst`) |

The commands of the simulator, the elaboration check and synthesis, and the
versions seen, are kept in `tools/` (see `tools/README.rst`). The whole test
command took 13.5 minutes on an 8-core machine, of which coverage took about
seven.

## Measured results

All figures below were measured on 2026-12-20. Each names the make target
that measured it.

| figure | result | target |
| --- | --- | --- |
| unit and top-level tests | 51 passed, 0 failed, 1 known failure (`detect_rate`, below) | `make test` |
| post-equalizer MER against the floating-point receiver, five end-to-end runs at N = 256, 25 dB | within 0.2 dB on average per run (26.1 against 26.3 dB for 64QAM with two antennas, 22.2 against 22.1 dB with one) | `make mer` |
| preamble detection at 0 dB SNR per antenna, two-path channel, a 20 dB signal step at a random place in each frame | 36 to 38 of 40 frames (required: 99%) | `make test ONLY=top.detect_rate` |
| header decoder: 0 to 8 bit errors corrected, 9 or more flagged, miscorrections passing the CRC | all corrected, all flagged, 0 miscorrections in 918 words | `make test ONLY=unit.header_decoder` |
| header decoder latency, last soft value to result | 59 clocks (n = 176), 77 clocks (n = 248) | `make test ONLY=unit.header_decoder` |
| FFT SQNR against a double-precision FFT, default build | 63.2 dB (N = 256), 58.4 dB (512), 59.7 dB (1024) | `make test ONLY=unit.fft` |
| four passes of one symbol with nothing stalled | 847 clocks at N = 256, 3,151 at N = 1024 (symbol period 2,176 and 8,704 clocks at guard 1/16) | `make test ONLY=unit.pass_pipeline` |
| noise-weighted MRC with branch SNRs of 20 and 10 dB | 20.2 to 20.5 dB against 20.41 dB for the sum of branch SNRs | `make test ONLY=unit.pass_pipeline` |
| synthesis, default build, slow corner, 80 MHz | 367,235 cells, 9.18 mm2 (3.90 mm2 of SRAM macros), slack +0.34 ns by the layout estimate, -3.22 ns on the netlist before buffering | `make synth` |
| synthesis, one antenna, N_MAX 256 | 355,547 cells, 6.02 mm2, slack +0.15 ns by the estimate | `make synth-small` |
| formal proofs at N = 32 and 64 | AGC frozen window and output beat order proved in full, closing beat bounded to 12 clocks, good header bounded to 90 clocks | `make formal` |
| mutants | 25 killed, 2 proved equivalent, 2 waived, 1 open (28) | `make mutants` |
| line and branch coverage of `rtl/`, 15 unit testbenches and 19 top-level tests | 94.2% of lines, 96.8% of branches | `make coverage` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by a test or a review, with its reason.

- Preamble detection misses the 99% target: 36 to 38 of 40 frames at 0 dB with
  a 20 dB signal step (`top.detect_rate`, listed in `dv/known_failures.txt`).
  The cross-correlation judges its peak against the energy of its whole
  256-sample burst, so a louder stretch of the previous frame inside the burst
  rejects a correct detection. The 500-frame figure was not run. The 200,000
  samples of noise with gain steps gave no detection in the detector's own
  testbench only, not at the top level.
- Iterative decision-directed re-estimation is not built. Passes before the
  final one write the estimate back unchanged, so the iteration gain target
  (1.5 dB for 16QAM at 1.6 kHz Doppler and 20 dB) is not met and was not
  measured.
- Loss of lock from pilot SNR and phase jumps, holdover with erasures, and the
  per-symbol quality mark of the slot descriptor (`bad` is always 0) are not
  built. The dropout target (loss of lock within 4 symbols, a good header
  within 2 frames) was not measured, and the lock-loss and erased counters
  stay at 0.
- The FFT window is never moved from the pilots' phase slope, so a sampling
  clock offset is not tracked.
- No test yet checks that a data symbol's FFT and passes fit the symbol
  period at every size and guard at 10 Msps, and no run of back-to-back
  maximum-length frames with three iterations was made. Only the pass timing
  of the pass pipeline's testbench and end-to-end runs at N = 256 and 1024
  without overrun exist.
- The bit-accurate transaction model covers the pass pipeline and the header
  decoder only. The top-level scoreboard checks the exact beat sequence, the
  header fields and the hard decisions, not every LLR against a model.
- The combining target (within 0.5 dB of the sum of branch SNRs on static
  channels) is measured in the pass pipeline testbench only, not end to end.
- Short frames of 2 to 6 symbols come out up to 1.9 dB below the
  floating-point receiver per frame, because the pilot estimator holds the
  last pilots at a frame's end and applies no per-symbol phase correction.
- The detector's plateau minimum resets to 16 while N/16 is recommended, so
  software must raise it at N = 512 and 1024 to avoid extra false alarms.
- The cross-correlation window does not reach coarse positions more than
  about 55 samples late at N = 512, and at N = 1024 with a 1/4 guard it is
  clamped by its 8-bit offset.
- The netlist as written misses 80 MHz by up to 3.22 ns before buffering,
  although the layout estimate meets it. The paths to pipeline are listed in
  `syn/README.rst` (combinational gain outputs, the APB read path, ready
  signals decoded from the synchronized reset, demapper stages, the pilot
  memory mask fan-out, the sequencer's frame arithmetic, the detector's coarse
  position). Hold, the fast corner, place and route, equivalence of the
  netlist and gate-level simulation were not run.
- The elaboration check reports warnings of unknown values passing operators
  and of reads past an array's end (`lgn_ram_sp.sv`, `lgn_regs.sv`) that were
  not cleared.
- Formal proofs are partial: the output order is proved on the output unit
  with an abstract source, not on the pass scheduler; the closing beat is
  bounded to 12 clocks; the good-header check is bounded to 90 clocks on the
  short code only (`doc/formal.rst`).
- Mutant 28 (the AGC's reset value of `pending`) is argued equivalent but not
  proved, and is left out of the CI run (`dv/mutants/open.txt`).
- `top.hw_reset_traffic` fails under Verilator from a random start state,
  because the synchronized reset can start low and gets no falling edge in
  simulation; coverage runs therefore start from zeros.
